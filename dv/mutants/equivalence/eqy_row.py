"""Prove one mutant row equivalent to the original RTL with eqy.

The row's line is found by its text, so a line that moved to another file is
followed. Only a proof in which every partition passes returns 0.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.dirname(HERE))
import run_mutants  # noqa: E402  (the mutation runner's line finder)
FILELIST = "rtl/gbl_small.f"
EQY = os.environ.get("EQY", "eqy")
FREE_RAM = os.path.join(HERE, "gbl_sram_sp_free.sv")


def load_row(row_id):
    with open(os.path.join(REPO, "dv/mutants/mutants.tsv")) as handle:
        lines = (line for line in handle if not line.startswith("#"))
        for row in csv.DictReader(lines, delimiter="\t"):
            if row["id"] == row_id:
                return row
    raise LookupError(f"row {row_id} is not in mutants.tsv")


def expand_filelist(path):
    files = []
    for line in open(os.path.join(REPO, path)):
        fields = line.split("//", 1)[0].split()
        if not fields:
            continue
        if fields[0] == "-f":
            files += expand_filelist(fields[1])
        else:
            files.append(fields[0])
    return files


def locate(row):
    """File, line index and module that hold the row's text."""
    path, lines, index = run_mutants.find_line(row, REPO)
    if path is None:
        raise LookupError(f"the text of row {row['id']} is in no file under rtl/")
    name = os.path.relpath(path, REPO)
    module = None
    for text in lines[:index + 1]:
        found = re.match(r"\s*module\s+(\w+)", text)
        if found:
            module = found.group(1)
    if module is None:
        raise LookupError(f"no module above line {index + 1} of {name}")
    return name, lines, index, module


def packages_for(source, files):
    """Configuration package first, then every imported package in build order."""
    defines = {}
    for name in files:
        found = re.search(r"^\s*package\s+(\w+)", open(os.path.join(REPO, name)).read(), re.M)
        if found:
            defines[found.group(1)] = name
    needed = set()
    pending = [source]
    while pending:
        text = open(os.path.join(REPO, pending.pop())).read()
        for package in re.findall(r"\bimport\s+(\w+)::", text):
            if package not in needed:
                if package not in defines:
                    raise LookupError(f"package {package} is not in {FILELIST}")
                needed.add(package)
                pending.append(defines[package])
    return [name for name in files if name in {defines[package] for package in needed}]


def module_files(top, files):
    """Files of the top module and every module below it, in build order."""
    defines = {}
    for name in files:
        for module in re.findall(r"^\s*module\s+(\w+)", open(os.path.join(REPO, name)).read(), re.M):
            defines[module] = name
    if top not in defines:
        raise LookupError(f"module {top} is not in {FILELIST}")
    needed = set()
    pending = [top]
    while pending:
        module = pending.pop()
        needed.add(defines[module])
        text = open(os.path.join(REPO, defines[module])).read()
        for child in re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.M):
            if child in defines and defines[child] not in needed:
                pending.append(child)
    return [name for name in files if name in needed]


def parent_of(module, files):
    for name in files:
        text = open(os.path.join(REPO, name)).read()
        if re.search(rf"^\s*{module}\s*(?:#\s*\(|\w+\s*\()", text, re.M):
            found = re.search(r"^\s*module\s+(\w+)", text, re.M)
            if found:
                return found.group(1)
    raise LookupError(f"no module in {FILELIST} instantiates {module}")


def write_config(path, module, gold, gate, options):
    # From the reset state: every reset register starts at its reset value
    reset = "sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w\n" if options.get("reset_state") else ""
    # The free RAM's read data becomes an input, which both designs share
    expose = "expose -input w:*.free_rdata\n" if options.get("free_ram") else ""
    read = ("read_slang {files} --top {top}\n" + expose
            + "prep -flatten -top {top}\nmemory_map\nopt_clean\n" + reset)
    lines = ["[gold]", read.format(files=" ".join(gold), top=module),
             "[gate]", read.format(files=" ".join(gate), top=module)]
    if options.get("nomatch"):
        lines += ["[match *]"] + [f"gold-nomatch {net}" for net in options["nomatch"]]
        lines += [f"gate-nomatch {net}" for net in options["nomatch"]] + [""]
    if options.get("partition"):
        lines += ["[partition *]"] + options["partition"] + [""]
    for name, body in options["strategies"]:
        lines += [f"[strategy {name}]"] + body + [""]
    open(path, "w").write("\n".join(lines))


def prove_by_equiv(label, work, top, gold, gate, timeout, start):
    """Match both designs signal by signal and prove every pair with Yosys's equiv passes.

    equiv_induct assumes every pair equal in the previous clock, so the proof is
    unbounded, and equiv_status -assert fails unless every pair is proved.
    """
    read = "read_slang {files} --top {top}\nprep -flatten -top {top}\nmemory_map\nopt -full\n"
    script = os.path.join(work, "equiv.ys")
    with open(script, "w") as handle:
        for side, files in (("gold", gold), ("gate", gate)):
            handle.write(read.format(files=" ".join(files), top=top))
            handle.write(f"rename {top} {side}\ndesign -stash {side}\n")
        handle.write("design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
                     "async2sync\nequiv_make gold gate equiv\nhierarchy -top equiv\n"
                     "equiv_simple\nequiv_induct\nequiv_status -assert\n")
    try:
        result = subprocess.run(["yosys", "-s", script], capture_output=True, text=True,
                                timeout=timeout, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        print(f"ERROR {label}: equiv time-out after {timeout} s")
        return 1
    log = result.stdout + result.stderr
    open(os.path.join(work, "equiv.log"), "w").write(log)
    elapsed = time.time() - start
    found = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", log)
    if result.returncode == 0 and found and found.group(2) == "0" \
            and "Equivalence successfully proven!" in log:
        print(f"PROVED {label}: unbounded, {found.group(1)} matched bits, {elapsed:.0f} s")
        return 0
    detail = (f"{found.group(2)} of {int(found.group(1)) + int(found.group(2))} bits unproved"
              if found else f"yosys exit {result.returncode}")
    print(f"FAILED {label}: {detail}, see {work}/equiv.log, {elapsed:.0f} s")
    return 1


def main(row_id, options):
    parser = argparse.ArgumentParser(description=f"eqy proof of mutant row {row_id}")
    parser.add_argument("--out", default=os.path.join(REPO, "build/mutants/equivalence"))
    parser.add_argument("--timeout", type=int, default=options.get("timeout", 900))
    args = parser.parse_args()

    start = time.time()
    label = f"row {row_id}"
    try:
        if shutil.which(EQY) is None:
            raise LookupError(f"{EQY} is not on PATH")
        row = load_row(row_id)
        name, lines, index, module = locate(row)
        files = expand_filelist(FILELIST)
        top = parent_of(module, files) if options.get("context") else module
        label = f"row {row_id} {module} {name}:{index + 1}"
        sources = module_files(top, files)
        imported = set()
        for source in sources:
            imported.update(packages_for(source, files))
        packages = [path for path in files if path in imported]
        sources = [path for path in sources if path not in imported]
        if top != module:
            label += f" inside {top}"
    except (LookupError, OSError) as error:
        print(f"ERROR {label}: {error}")
        return 1

    work = os.path.join(os.path.abspath(args.out), f"m{row_id}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gate_source = os.path.join(work, os.path.basename(name))
    mutated = list(lines)
    mutated[index] = mutated[index].replace(row["old"], row["new"], 1)
    open(gate_source, "w").write("\n".join(mutated))
    gold = [os.path.join(REPO, path) for path in packages + sources]
    if options.get("free_ram"):
        gold = [FREE_RAM if os.path.basename(path) == "gbl_sram_sp.sv" else path
                for path in gold]
    gate = [gate_source if path == os.path.join(REPO, name) else path for path in gold]
    if options.get("method") == "equiv":
        return prove_by_equiv(label, work, top, gold, gate, args.timeout, start)

    config = os.path.join(work, f"m{row_id}.eqy")
    write_config(config, top, gold, gate, options)

    cmd = [EQY, "-f", "-j", str(options.get("jobs", 2)), "-d", os.path.join(work, "eqy"), config]
    try:
        result = subprocess.run(cmd, capture_output=True, text=True, timeout=args.timeout,
                                env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        print(f"ERROR {label}: eqy time-out after {args.timeout} s")
        return 1
    log = result.stdout + result.stderr
    open(os.path.join(work, "eqy.log"), "w").write(log)
    elapsed = time.time() - start

    partitions = re.findall(r"Successfully proved equivalence of partition (\S+)", log)
    unproved = re.findall(r"Failed to prove equivalence of partition (\S+)", log)
    if result.returncode == 0 and "Successfully proved designs equivalent" in log and not unproved:
        print(f"PROVED {label}: unbounded, {len(partitions)} partitions, {elapsed:.0f} s")
        return 0
    reasons = sorted(set(re.findall(r"Could not prove equivalence of partition \S+ using "
                                    r"strategy \S+: ([^\n]+)", log)))
    detail = "; ".join(reasons) or f"eqy exit {result.returncode}, see {work}/eqy.log"
    print(f"FAILED {label}: {len(unproved)} partitions not proved ({', '.join(unproved[:4])}) "
          f"{detail}, {elapsed:.0f} s")
    return 1

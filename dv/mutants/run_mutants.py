#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run its test.

A mutant is killed when its test fails, including by the testbench's cycle
watchdog. A build error or a wall-clock time-out is not a kill and is reported
as an error. Waived survivors are listed in waivers.tsv with their reasons.

A row listed in equivalent.tsv is not simulated: its eqy proof in
equivalence/m<id>.py runs instead, and the row counts as passed only when that
proof closes in this run. A missing script or tool, a failure, a time-out or an
undecided proof is an error.

The rows of a unit listed in waiting.tsv are drawn but not run, and are
reported as not run, until the unit's own tests all pass; --all runs them too.
"""
import argparse
import concurrent.futures
import csv
import glob
import os
import shutil
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))


def load(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


def find_line(row, root):
    """Path and line index of the row's text; a line moved to another file is followed."""
    drawn = int(row["line"]) - 1
    names = [row["file"]] + sorted(os.path.relpath(path, root) for path in
                                   glob.glob(os.path.join(root, "rtl", "*.sv")))
    for name in dict.fromkeys(names):
        path = os.path.join(root, name)
        if not os.path.exists(path):
            continue
        lines = open(path).read().split("\n")
        matches = [number for number, text in enumerate(lines) if row["old"] in text]
        if matches:
            return path, lines, min(matches, key=lambda number: abs(number - drawn))
    return None, None, None


def prove_one(row, out_dir, proof_timeout):
    script = os.path.join(HERE, "equivalence", f"m{row['id']}.py")
    if not os.path.exists(script):
        return row, "error", f"no proof script {os.path.relpath(script, REPO)}"
    cmd = [sys.executable, script, "--out", os.path.join(out_dir, "equivalence")]
    try:
        result = subprocess.run(cmd, capture_output=True, text=True, timeout=proof_timeout)
    except subprocess.TimeoutExpired:
        return row, "error", f"proof time-out after {proof_timeout} s"
    lines = result.stdout.strip().splitlines()
    last = lines[-1] if lines else (result.stderr.strip().splitlines() or ["no output"])[-1]
    if result.returncode == 0 and last.startswith("PROVED "):
        return row, "proved", last
    return row, "error", f"proof did not close: {last}"


def run_one(row, out_dir, timeout):
    tree = os.path.join(out_dir, f"m{row['id']}")
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    shutil.copytree(os.path.join(REPO, "rtl"), os.path.join(tree, "rtl"))
    os.symlink(os.path.join(REPO, "dv"), os.path.join(tree, "dv"))

    # Edits above a line move it; the nearest line with the same text is taken
    path, lines, index = find_line(row, tree)
    if path is None:
        return row, "error", "line is gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    open(path, "w").write("\n".join(lines))

    cmd = [sys.executable, os.path.join(REPO, "dv/run_tests.py"), "--root", tree,
           "--out", os.path.join(tree, "sim"), "--jobs", "4", "--timeout", str(timeout)]
    # A unit bench is built as the test stage builds it, with coverage and at
    # its own level, so that the compiler cache gives every object that the
    # mutation leaves unchanged. A top-level row's build holds only its tests,
    # at -O0, because a change to a class of the design changes the shared
    # precompiled header, and then every object of a whole top-level build
    # would be compiled again.
    benches = {test.split(":")[0] for test in row["test"].split(",")}
    if "top" in benches:
        cmd += ["--subset", "--cxx-opt=-O0"]
    else:
        cmd += ["--coverage"]
    for test in row["test"].split(","):
        cmd += ["--only", test]
    # wait4 gives the CPU seconds of the build and runs, printed with the verdict
    with tempfile.TemporaryFile(mode="w+") as output:
        process = subprocess.Popen(cmd, stdout=output, stderr=subprocess.STDOUT, text=True)
        _, _, usage = os.wait4(process.pid, 0)
        output.seek(0)
        text = output.read()
    cpu = f"{usage.ru_utime + usage.ru_stime:.0f} CPU-s"
    row = dict(row, cpu=cpu)
    if "PREPARE FAILED" in text:
        return row, "error", "test inputs could not be generated"
    if "BUILD FAILED" in text:
        return row, "error", "mutant does not build"
    if "exit timeout" in text:
        return row, "error", "wall-clock time-out"
    counts = [line.split() for line in text.splitlines()
              if line.endswith(" failed") and " passed, " in line]
    if not counts:
        return row, "error", "no result line"
    passed, failed = int(counts[-1][0]), int(counts[-1][2])
    if failed:
        failing = [line.split()[1:4] for line in text.splitlines() if line.startswith("FAIL ")]
        return row, "killed", ", ".join(":".join(item) for item in failing)
    if passed:
        return row, "survived", ""
    return row, "error", "no test ran"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--proof-timeout", type=int, default=3600)
    parser.add_argument("--out", default=os.path.join(REPO, "build/mutants"))
    parser.add_argument("--only", action="append", default=[], help="row id; may be repeated")
    parser.add_argument("--all", action="store_true",
                        help="also run the rows of units that have not joined CI")
    options = parser.parse_args()

    rows = load(os.path.join(HERE, "mutants.tsv"))
    waived = {row["id"]: row["reason"] for row in load(os.path.join(HERE, "waivers.tsv"))}
    equivalent = {row["id"]: row["reason"] for row in load(os.path.join(HERE, "equivalent.tsv"))}
    # A unit's rows join the run once its own tests all pass
    waiting = {row["unit"]: row["reason"] for row in load(os.path.join(HERE, "waiting.tsv"))}
    if options.only:
        rows = [row for row in rows if row["id"] in options.only]
    elif not options.all:
        for row in rows:
            if row["unit"] in waiting:
                print(f"NOT RUN mutant {row['id']} {row['unit']}: the unit has not joined "
                      f"the mutation run, because {waiting[row['unit']]}")
        rows = [row for row in rows if row["unit"] not in waiting]
    if not rows:
        print("no mutants in the table")
        print("0 passed, 1 failed")
        return 1
    os.makedirs(options.out, exist_ok=True)

    killed = survived = errors = 0
    with concurrent.futures.ThreadPoolExecutor(max(1, options.jobs // 2)) as pool:
        def check(row):
            if row["id"] in equivalent:
                return prove_one(row, options.out, options.proof_timeout)
            return run_one(row, options.out, options.timeout)

        for row, verdict, why in pool.map(check, rows):
            label = f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}"
            if "cpu" in row:
                label += f" ({row['cpu']})"
            if verdict == "proved":
                killed += 1
                print(f"PROVED {label}: {equivalent[row['id']]} ({why})")
            elif verdict == "killed":
                killed += 1
                print(f"KILLED {label} by {why or row['test']}")
            elif verdict == "survived" and row["id"] in waived:
                killed += 1
                print(f"WAIVED {label}: {waived[row['id']]}")
            elif verdict == "survived":
                survived += 1
                print(f"SURVIVED {label}: {row['old']} -> {row['new']}")
            else:
                errors += 1
                print(f"ERROR {label}: {why}")
    print(f"{killed} passed, {survived + errors} failed")
    return 0 if survived + errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

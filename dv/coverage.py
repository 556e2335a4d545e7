#!/usr/bin/env python3
"""Merge the simulations' coverage data and check it against the 90 % target."""
import argparse
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
WAIVERS = os.path.join(REPO, "dv/coverage_waivers.tsv")
TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)")


def fail(message):
    print(f"coverage check failed: {message}")
    sys.exit(1)


def source_path(name):
    path = os.path.relpath(os.path.normpath(os.path.join(REPO, name)), REPO)
    return path.replace(os.sep, "/")


def read_points(path):
    """Return (fields, count) for every record of a merged data file."""
    points = []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path} line {number} cannot be parsed: {text[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if not all(key in fields for key in ("t", "f", "l")):
                fail(f"{path} line {number} has no type, file or line")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no coverage point")
    return points


def check_data(path):
    """Fail on a data file that is empty, cut short or holds a line that is no record."""
    with open(path, errors="replace") as handle:
        if not handle.readline().startswith("# SystemC::Coverage"):
            fail(f"{path} does not start with a coverage data header")
        records = 0
        for number, text in enumerate(handle, 2):
            text = text.rstrip("\n")
            if RECORD.match(text):
                records += 1
            elif text and not text.startswith("#"):
                fail(f"{path} line {number} cannot be parsed: {text[:80]!r}")
    if not records:
        fail(f"{path} holds no coverage point")


def tool_summary(merged):
    """Line and branch totals as the simulator's coverage tool counts them."""
    status = subprocess.run(["verilator_coverage", "--report", "summary", merged],
                            capture_output=True, text=True)
    if status.returncode != 0:
        fail(f"verilator_coverage --report summary exited {status.returncode}")
    totals = {}
    for text in status.stdout.splitlines():
        match = SUMMARY.match(text)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if set(totals) != {"line", "branch"}:
        fail("verilator_coverage summary has no line or branch total")
    return totals


def read_waivers(path):
    """Return each waiver row as (file pattern, scope kind, scope name, reason)."""
    if not os.path.exists(path):
        fail(f"waiver file {path} is missing")
    rows = []
    with open(path) as handle:
        lines = [text.rstrip("\n") for text in handle if text.strip() and not text.startswith("#")]
    if not lines or lines[0].split("\t") != ["file", "scope", "reason"]:
        fail(f"{path} does not start with the header file, scope, reason")
    for text in lines[1:]:
        fields = text.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            fail(f"{path}: row without a file, scope or reason: {text!r}")
        kind, _, name = fields[1].partition(" ")
        if kind not in ("file", "function", "line") or (kind != "file") != bool(name):
            fail(f"{path}: scope is not file, function NAME or line TEXT: {fields[1]!r}")
        rows.append((fields[0], kind, name.strip(), fields[2]))
    return rows


def waived_lines(row, path):
    """Source lines of path that a waiver row covers, or None for the whole file."""
    pattern, kind, name, _ = row
    if not fnmatch.fnmatchcase(path, pattern):
        return set()
    if kind == "file":
        return None
    source = [text.strip() for text in open(os.path.join(REPO, path), errors="replace")]
    if kind == "line":
        found = {number for number, text in enumerate(source, 1) if text == name}
        if len(found) > 1:
            fail(f"waiver line {name!r} matches {len(found)} lines of {path}")
        return found
    header = re.compile(r"^function\b.*\b" + re.escape(name) + r"\s*\(")
    for start, text in enumerate(source, 1):
        if header.match(text):
            for end in range(start, len(source) + 1):
                if source[end - 1].startswith("endfunction"):
                    return set(range(start, end + 1))
    return set()


def declared_covers():
    """Labelled cover properties of the bound checkers, as (file, label)."""
    found = set()
    for path in sorted(glob.glob(os.path.join(REPO, "rtl/chk/*.sv"))):
        for label in re.findall(r"(\w+)\s*:\s*cover\s+property", open(path).read()):
            found.add((source_path(path), label))
    if not found:
        fail("no labelled cover property in rtl/chk")
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", nargs="?", default="build/sim",
                        help="output folder of a coverage run of dv/run_tests.py")
    parser.add_argument("--lowest", type=int, default=10,
                        help="how many files of lowest branch coverage to list")
    parser.add_argument("--waivers", default=WAIVERS, help="points left out, with reasons")
    options = parser.parse_args()
    waivers = read_waivers(options.waivers)
    if not shutil.which("verilator_coverage"):
        fail("verilator_coverage is not on the path")

    data = sorted(glob.glob(os.path.join(options.out, "coverage", "*.dat")))
    if not data:
        fail(f"no coverage data in {options.out}/coverage")

    # Every run that passed must have written its data
    logs = sorted(glob.glob(os.path.join(options.out, "logs", "*.log")))
    stems = {os.path.basename(path)[:-len(".dat")] for path in data}
    missing, unpassed = [], 0
    for log in logs:
        stem = os.path.basename(log)[:-len(".log")]
        if stem in stems:
            continue
        if "TEST PASSED" in open(log, errors="replace").read():
            missing.append(stem)
        else:
            unpassed += 1
    if missing:
        fail(f"{len(missing)} passed runs wrote no coverage data: {' '.join(missing[:10])}")

    # The merge skips lines that it cannot read, so each file is read here first
    for path in data:
        check_data(path)

    merged = os.path.join(options.out, "coverage_merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    status = subprocess.run(["verilator_coverage", "--write", merged, *data])
    if status.returncode != 0 or not os.path.exists(merged):
        fail(f"verilator_coverage --write exited {status.returncode}")
    points = read_points(merged)
    print(f"{len(data)} coverage data files merged; {unpassed} runs that did not pass "
          f"wrote none")

    # Per-instance totals must agree with the tool before they are regrouped
    instance = {"line": [0, 0], "branch": [0, 0]}
    for fields, count in points:
        if fields["t"] in instance:
            instance[fields["t"]][0] += count > 0
            instance[fields["t"]][1] += 1
    summary = tool_summary(merged)
    for kind in ("line", "branch"):
        if tuple(instance[kind]) != summary[kind]:
            fail(f"{kind} points read here {instance[kind][0]}/{instance[kind][1]} differ from "
                 f"verilator_coverage's {summary[kind][0]}/{summary[kind][1]}")

    # One entry per source point, hit when any instance hit it
    sources, covers, waived = {}, {}, {}
    waived_by_file = {}
    for fields, count in points:
        path = source_path(fields["f"])
        kind = fields["t"]
        key = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
               fields.get("bin", ""))
        if kind in ("line", "branch"):
            if not path.startswith("rtl/"):
                continue
            if path not in waived_by_file:
                waived_by_file[path] = [waived_lines(row, path) for row in waivers]
            matches = [index for index, lines in enumerate(waived_by_file[path])
                       if lines is None or key[1] in lines]
            if matches:
                waived.setdefault(matches[0], set()).add((kind,) + key)
                continue
            table = sources.setdefault(path, {"line": {}, "branch": {}})[kind]
        elif kind in ("user", "covergroup"):
            name = fields.get("o", "") if kind == "user" else fields.get("h", "")
            key = (path, int(fields["l"]), name)
            table = covers
        else:
            continue
        table[key] = table.get(key, 0) + count
    if not sources:
        fail("coverage data holds no line or branch point of rtl/")

    rows = []
    sums = {"line": [0, 0], "branch": [0, 0]}
    for path, kinds in sorted(sources.items()):
        row = [path]
        for kind in ("line", "branch"):
            hit = sum(1 for count in kinds[kind].values() if count)
            total = len(kinds[kind])
            sums[kind][0] += hit
            sums[kind][1] += total
            row += [hit, total]
        rows.append(row)

    print(f"{'file':44} {'lines':>17} {'branches':>17}")
    for path, lines_hit, lines, branches_hit, branches in rows:
        print(f"{path:44} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):5.1f}% "
              f"{branches_hit:5}/{branches:<5} {percent(branches_hit, branches):5.1f}%")
    line_pct = percent(*sums["line"])
    branch_pct = percent(*sums["branch"])
    print(f"{'total':44} {sums['line'][0]:5}/{sums['line'][1]:<5} {line_pct:5.1f}% "
          f"{sums['branch'][0]:5}/{sums['branch'][1]:<5} {branch_pct:5.1f}%")

    lowest = sorted((row for row in rows if row[4]),
                    key=lambda row: (percent(row[3], row[4]), row[0]))[:options.lowest]
    print("lowest branch coverage:")
    for path, _, _, branches_hit, branches in lowest:
        print(f"  {path:42} {percent(branches_hit, branches):5.1f}% "
              f"({branches - branches_hit} of {branches} branch points not hit)")

    print(f"points left out by {os.path.relpath(options.waivers, REPO)}, by row:")
    for index, (pattern, kind, name, reason) in enumerate(waivers):
        count = len(waived.get(index, ()))
        print(f"  {count:4}  {pattern} {kind} {name}".rstrip())
    stale = [waivers[index] for index in range(len(waivers)) if index not in waived]

    unhit = sorted(key for key, count in covers.items() if not count)
    print(f"cover points: {len(covers) - len(unhit)} of {len(covers)} hit")
    for path, line, name in unhit:
        print(f"  not hit: {path}:{line} {name}")
    # A checker that no build binds leaves its points out of the data altogether
    absent = sorted(declared_covers() - {(path, name) for path, _, name in covers})
    for path, name in absent:
        print(f"  not hit: {path} {name}, which no run recorded")

    problems = []
    for kind, figure in (("line", line_pct), ("branch", branch_pct)):
        verdict = "met" if figure >= TARGET else "missed"
        print(f"{kind} coverage {figure:.1f} % against the {TARGET:.0f} % target: {verdict}")
        if figure < TARGET:
            problems.append(f"{kind} coverage under the target")
    if unhit:
        problems.append(f"{len(unhit)} of {len(covers)} cover points not hit")
    if absent:
        problems.append(f"{len(absent)} cover points of rtl/chk recorded by no run")
    for pattern, kind, name, _ in stale:
        print(f"waiver matches no point: {pattern} {kind} {name}".rstrip())
    if stale:
        problems.append(f"{len(stale)} waivers match no point")
    if problems:
        print(f"coverage check failed: {'; '.join(problems)}")
        return 1
    print("coverage check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())

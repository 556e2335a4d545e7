#!/usr/bin/env python3
"""Results table of make pnr: laypnr's sign-off lines, the router's rule check,
eqcheck's verdict per unit, and the gate-level run of the top. Any missing
report or line it can't read fails the run."""

import argparse
import json
import re
import sys
from pathlib import Path

SIGNOFF_LINE = re.compile(r"^(setup|hold) (WC|BC) (-?[\d.]+)$|^(opens|antennas) (\d+)$")
RESULT_CELLS = re.compile(r"^cells (\d+)$", re.M)
EQ_VERDICT = re.compile(r"Verdict: (\S+) \(exit (\d+)\)")
MARK_BEGIN = "<!-- pnr results begin -->"
MARK_END = "<!-- pnr results end -->"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def cells(syn_dir):
    match = RESULT_CELLS.search(read_text(syn_dir / "results.rpt"))
    if not match:
        raise ReportError(f"{syn_dir}/results.rpt has no cell count")
    return int(match.group(1))


def signoff(report):
    figures = {}
    for line in read_text(report).splitlines():
        match = SIGNOFF_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{report}: unread line '{line}'")
        if match.group(1):
            figures[f"{match.group(1)} {match.group(2)}"] = float(match.group(3))
        else:
            figures[match.group(4)] = int(match.group(5))
    for key in ("setup WC", "hold WC", "setup BC", "hold BC", "opens", "antennas"):
        if key not in figures:
            raise ReportError(f"{report} has no '{key}' line")
    return figures


def route_violations(flow_dir, unit):
    metrics = json.loads(read_text(flow_dir / f"logs/asap7/{unit}/base/5_2_route.json"))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"5_2_route.json has no {key}")
    drc_report = read_text(flow_dir / f"reports/asap7/{unit}/base/5_route_drc.rpt")
    return int(metrics[key]), len([line for line in drc_report.splitlines() if line.strip()])


def electrical(flow_dir, unit):
    metrics = json.loads(read_text(flow_dir / f"logs/asap7/{unit}/base/6_report.json"))
    counts = []
    for key in ("finish__timing__drv__max_slew", "finish__timing__drv__max_cap"):
        if key not in metrics:
            raise ReportError(f"6_report.json has no {key}")
        counts.append(int(metrics[key]))
    return counts


def verdict(unit_dir):
    match = EQ_VERDICT.search(read_text(unit_dir / "eq.log"))
    if not match:
        raise ReportError(f"{unit_dir}/eq.log has no verdict")
    return match.group(1), int(match.group(2))


def unit_row(root, unit, build):
    unit_dir = root / build / unit
    failed = unit_dir / "failed"
    if failed.is_file():
        raise ReportError(f"step {failed.read_text().strip()} failed")
    flow_dir = unit_dir / "flow"
    figures = signoff(flow_dir / f"reports/asap7/{unit}/base/6_signoff.rpt")
    drc, drc_lines = route_violations(flow_dir, unit)
    slew, cap = electrical(flow_dir, unit)
    eq_word, eq_exit = verdict(unit_dir)
    met = (
        min(figures["setup WC"], figures["setup BC"], figures["hold WC"], figures["hold BC"]) >= 0
        and drc == 0 and drc_lines == 0 and figures["opens"] == 0 and figures["antennas"] == 0
        and slew == 0 and cap == 0
        and eq_exit == 0
    )
    row = (
        f"| `{unit}` | {build} | {cells(unit_dir / 'syn'):,} "
        f"| {figures['setup WC']:.0f} | {figures['hold WC']:.0f} "
        f"| {figures['setup BC']:.0f} | {figures['hold BC']:.0f} "
        f"| {drc} | {figures['opens']} | {figures['antennas']} | {slew} / {cap} "
        f"| {eq_word.lower()} |"
    )
    return row, met


def gate_row(gate_dir, test):
    log = read_text(gate_dir / "sim.log")
    if f"test {test} seed" not in log:
        raise ReportError(f"{gate_dir}/sim.log is not a run of {test}")
    if "TEST PASSED" not in log:
        raise ReportError(f"{gate_dir}/sim.log has no pass line")
    return f"| `gbl_top` netlist, small build, from X | {cells(gate_dir / 'syn'):,} cells | `{test}` passed |"


def row_key(line):
    cells_of_row = [cell.strip() for cell in line.strip("|").split("|")]
    return tuple(cells_of_row[:2])


def merge_rows(old_lines, new_rows, gate_lines=None):
    """The README's table with each new row in place of the old row of the
    same unit and build, and rows it lacked added at the end of the unit
    table, before the gate-level table. New gate-level lines replace the old
    gate-level table whole."""
    if len(old_lines) < 2 or not old_lines[0].startswith("| unit |"):
        raise SystemExit("the README's layout table has no unit header")
    end = old_lines.index("") if "" in old_lines else len(old_lines)
    unit_lines = old_lines[:end]
    for row in new_rows:
        keys = [row_key(line) for line in unit_lines]
        if row_key(row) in keys:
            unit_lines[keys.index(row_key(row))] = row
        else:
            unit_lines.append(row)
    rest = old_lines[end:] if gate_lines is None else gate_lines
    return "\n".join(unit_lines + rest)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", type=Path)
    parser.add_argument("units", nargs="+", help="UNIT or UNIT:BUILD")
    parser.add_argument("--build", default="large")
    parser.add_argument("--gate", type=Path)
    parser.add_argument("--gate-test", default="lookup_one_group")
    parser.add_argument("--readme", type=Path, help="rewrite the table between the markers")
    parser.add_argument(
        "--rows-only",
        action="store_true",
        help="rewrite only the named units' rows of the README's table, adding any it lacks, "
        "and with --gate the gate-level table",
    )
    args = parser.parse_args()

    columns = ["unit", "build", "synthesized cells", "setup WC ps", "hold WC ps", "setup BC ps",
               "hold BC ps", "router DRC", "opens", "antennas", "slew / load limits", "equivalence"]
    lines = [
        "| " + " | ".join(columns) + " |",
        "| --- | --- | " + "---: | " * (len(columns) - 3) + "--- |",
    ]
    failures = []
    for entry in args.units:
        unit, _, build = entry.partition(":")
        build = build or args.build
        try:
            row, met = unit_row(args.root, unit, build)
            lines.append(row)
            if not met:
                failures.append(f"{unit}: a figure is missed")
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            # A failed unit keeps every column of the table
            lines.append(f"| `{unit}` | {build} | failed: {error} |" + " |" * (len(columns) - 3))
            failures.append(f"{unit}: {error}")
    if args.gate:
        lines.append("")
        lines.append("| gate-level run | size | test |")
        lines.append("| --- | ---: | --- |")
        try:
            lines.append(gate_row(args.gate, args.gate_test))
        except (ReportError, ValueError) as error:
            lines.append(f"| `gbl_top` netlist | failed: {error} | |")
            failures.append(f"gate-level run: {error}")

    table = "\n".join(lines)
    print(table)
    if args.readme:
        text = read_text(args.readme)
        if MARK_BEGIN not in text or MARK_END not in text:
            failures.append(f"{args.readme} has no table markers")
        else:
            head, rest = text.split(MARK_BEGIN, 1)
            old_table, tail = rest.split(MARK_END, 1)
            if args.rows_only:
                unit_count = len(args.units)
                gate_lines = lines[2 + unit_count:] if args.gate else None
                table = merge_rows(
                    old_table.strip("\n").split("\n"), lines[2:2 + unit_count], gate_lines
                )
            args.readme.write_text(f"{head}{MARK_BEGIN}\n{table}\n{MARK_END}{tail}")
    for failure in failures:
        print(failure, file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Summary table of gatesyn runs made by tools/syn.tcl, one line a top."""

import argparse
import json
import re
import sys
from pathlib import Path

ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$"
)
NOTE_SLACK = re.compile(r"the clock of ([\d.]+) ps is (met with|missed by) (-?\d+) ps")
RESULT_LINE = re.compile(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$")
CHECK_ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
CHECK_STARTPOINT = re.compile(r"^Startpoint (\S+), ")
CHECK_STAGE = re.compile(r"^\s+-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s.* -> ")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty {path}")
    return text


def parse_run_record(unit_dir):
    record = json.loads(read_text(unit_dir / "run.json"))
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        raise ReportError(
            f"run ended {record.get('end')} with exit code {record.get('exit_code')}"
        )
    match = NOTE_SLACK.search(record.get("native", ""))
    if not match:
        raise ReportError("no slack in the closing note of the run record")
    slack = float(match.group(3))
    if match.group(2) == "missed by":
        slack = -slack
    return {"period": float(match.group(1)), "note_slack": slack}


def parse_results(unit_dir):
    fields = {}
    for line in read_text(unit_dir / "results.rpt").splitlines():
        match = RESULT_LINE.match(line.strip())
        if match:
            fields[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in fields:
            raise ReportError(f"results.rpt has no '{key}' line")
    if fields["worst slack"] == "none":
        raise ReportError("results.rpt: no timed path")
    try:
        return {
            "cells": int(fields["cells"]),
            "registers": int(fields["registers"]),
            "area": float(fields["area"]),
            "sta_slack": float(fields["worst slack"]),
        }
    except ValueError as error:
        raise ReportError(f"results.rpt: {error}") from error


def parse_estimate(unit_dir):
    worst = None
    lines = read_text(unit_dir / "estimate.rpt").splitlines()
    for index, line in enumerate(lines):
        match = ESTIMATE_PATH.match(line)
        if not match:
            continue
        # The first row is the launching register or the port's driver
        rows = 0
        for row in lines[index + 2:]:
            if not row.strip():
                break
            rows += 1
        path = {
            "start": match.group(1),
            "end": match.group(2),
            "slack": float(match.group(6)),
            "levels": max(rows - 1, 0),
        }
        if worst is None or path["slack"] < worst["slack"]:
            worst = path
    if worst is None:
        raise ReportError("estimate.rpt lists no path")
    return worst


def parse_checks(unit_dir):
    lines = read_text(unit_dir / "checks.rpt").splitlines()
    endpoint = CHECK_ENDPOINT.match(lines[0]) if lines else None
    startpoint = CHECK_STARTPOINT.match(lines[1]) if len(lines) > 1 else None
    if not endpoint or not startpoint:
        raise ReportError("checks.rpt does not open with an endpoint and a startpoint")
    # A path from a register opens with the register's own clock-to-output stage
    start = startpoint.group(1)
    levels = 0
    for line in lines[2:]:
        if CHECK_ENDPOINT.match(line):
            break
        if CHECK_STAGE.match(line) and start not in line:
            levels += 1
    if levels == 0:
        raise ReportError("checks.rpt: the worst path has no cell stage")
    return {
        "start": startpoint.group(1),
        "end": endpoint.group(1),
        "slack": float(endpoint.group(2)),
        "levels": levels,
    }


def group_name(pin):
    """A register bus or port: the endpoint with its cell suffix and last bit indexes cut."""
    name = pin.split("$")[0]
    head, _, leaf = name.rpartition(".")
    leaf = re.sub(r"(\[\d+\])+$", "", leaf.split("/")[0])
    return f"{head}.{leaf}" if head else leaf


def parse_groups(unit_dir, count):
    """The worst endpoint of each of the count worst path groups, by ideal-clock timing."""
    text = read_text(unit_dir / "endpoints.rpt")
    groups = {}
    for line in text.splitlines():
        if not line.startswith("Endpoint "):
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"endpoints.rpt: unread line: {line}")
        group = group_name(match.group(1))
        slack = float(match.group(2))
        if group not in groups or slack < groups[group][0]:
            groups[group] = (slack, match.group(3))
    if not groups:
        raise ReportError("endpoints.rpt lists no endpoint")
    # The report lists the worst endpoints first, so its groups are the worst
    # only if it holds as many as asked for
    if len(groups) < count:
        raise ReportError(f"endpoints.rpt holds {len(groups)} path groups, fewer than {count}")
    return sorted(groups.items(), key=lambda item: item[1][0])[:count]


def summarize(unit_dir):
    summary = parse_run_record(unit_dir)
    summary.update(parse_results(unit_dir))
    summary["estimate"] = parse_estimate(unit_dir)
    summary["checks"] = parse_checks(unit_dir)
    if abs(summary["estimate"]["slack"] - summary["note_slack"]) > 1.0:
        raise ReportError(
            f"estimate.rpt worst slack {summary['estimate']['slack']:.1f} ps does not match "
            f"the closing note ({summary['note_slack']:.0f} ps)"
        )
    if abs(summary["checks"]["slack"] - summary["sta_slack"]) > 0.01:
        raise ReportError("checks.rpt and results.rpt disagree on the worst slack")
    return summary


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build_dir", type=Path)
    parser.add_argument("tops", nargs="+")
    parser.add_argument("--groups", type=int, default=0,
                        help="also list the worst path groups of each top, by ideal-clock timing")
    args = parser.parse_args()

    header = (
        f"{'unit':<18} {'cells':>8} {'area um2':>12} {'est ps':>8} {'sta ps':>8} "
        f"{'levels':>6}  worst path (by the lower slack)"
    )
    print(header)
    print("-" * len(header))

    failed = []
    missed = []
    periods = set()
    for top in args.tops:
        unit_dir = args.build_dir / top
        try:
            summary = summarize(unit_dir)
        except (ReportError, json.JSONDecodeError) as error:
            failed.append(top)
            print(f"{top:<18} FAILED: {error}")
            continue

        estimate = summary["estimate"]
        checks = summary["checks"]
        path = estimate if estimate["slack"] <= checks["slack"] else checks
        worst = min(estimate["slack"], checks["slack"])
        periods.add(summary["period"])
        if worst < 0:
            missed.append(top)
        print(
            f"{top:<18} {summary['cells']:>8} {summary['area']:>12.1f} "
            f"{estimate['slack']:>8.0f} {checks['slack']:>8.0f} {path['levels']:>6}  "
            f"{path['start']} -> {path['end']}"
        )

        (unit_dir / "summary.json").write_text(json.dumps(summary, indent=2) + "\n")

        if args.groups:
            try:
                groups = parse_groups(unit_dir, args.groups)
            except ReportError as error:
                failed.append(top)
                print(f"{top:<18} FAILED: {error}")
                continue
            for group, (slack, start) in groups:
                print(f"  {slack:>8.0f}  {group}  from {start}")

    periods = sorted({f"{period:.0f}" for period in periods})
    print()
    print(
        "est: slack by the estimate of the layout. sta: the netlist timed with ideal "
        f"clocks and wires by fan-out. Slow corner, clock {'/'.join(periods) or '?'} ps."
    )
    if missed:
        print(f"Clock missed in {len(missed)} of {len(args.tops)}: {' '.join(missed)}")
    elif not failed:
        print(f"Clock met by both timings in {len(args.tops)} of {len(args.tops)}.")
    if failed:
        print(f"No result for {len(failed)}: {' '.join(failed)}", file=sys.stderr)
        return 1
    if missed:
        print(f"Clock missed: {' '.join(missed)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

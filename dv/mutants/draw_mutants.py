#!/usr/bin/env python3
"""Draw mutation lines for one unit with shuf and add them to the table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from data logic, and each gets the first fault of the fixed
operator list that applies to it. Rows are only ever added. A unit is drawn
once, except that --fill tops the table up to a number of rows from a unit
that lost rows, with lines not in the table yet and with the kind that brings
the table closest to half control logic.
"""
import argparse
import csv
import glob
import os
import re
import subprocess
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Files of each unit of the plan
UNIT_FILES = {
    "key_hash": ["rtl/gbl_key_hash*.sv"],
    "trie_walk": ["rtl/gbl_trie_*.sv"],
    "long_prefix": ["rtl/gbl_long_prefix*.sv"],
    "result_merge": ["rtl/gbl_result_merge*.sv"],
    "ecmp_select": ["rtl/gbl_ecmp_select*.sv"],
    "nexthop": ["rtl/gbl_nexthop*.sv"],
    "port_arbiter": ["rtl/gbl_port_arbiter.sv", "rtl/gbl_admit.sv"],
    "node_alloc": ["rtl/gbl_node_alloc*.sv"],
    "route_engine": ["rtl/gbl_route_*.sv"],
    "group_engine": ["rtl/gbl_group_*.sv"],
    "protection": ["rtl/gbl_scrubber.sv", "rtl/gbl_mem_init.sv", "rtl/gbl_regs.sv"],
    "cmd_dispatch": ["rtl/gbl_cmd_*.sv"],
}

# Fixed operator list, tried in this order
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r"if \(!", "if ("),
    (r"if \((?!!)", "if (!"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
    (r"'0", "'1"),
]

CONTROL = re.compile(r"(\bif \(|\bcase \(|valid|ready|_q\b.*<=|gnt|grant|_req|done|busy|"
                     r"full|empty|credit|_en\b|last|first|start|state_)")
SKIP = re.compile(r"^\s*(if \(!rst_ni\)|for \(|//|import|module|endmodule|input|output|logic|localparam|parameter|"
                  r"typedef|assert|assume|cover|end\b|begin\b|\)|\.)")


def candidates(unit):
    lines = []
    for pattern in UNIT_FILES[unit]:
        for path in sorted(glob.glob(os.path.join(REPO, pattern))):
            rel = os.path.relpath(path, REPO)
            for number, text in enumerate(open(path), start=1):
                code = text.split("//", 1)[0].rstrip()
                if not code.strip() or SKIP.match(code) or "<= " not in code and "= " not in code \
                        and "if (" not in code:
                    continue
                fault = first_fault(code)
                if fault:
                    kind = "control" if CONTROL.search(code) else "data"
                    lines.append((rel, number, kind, code.strip(), fault))
    return lines


def first_fault(code):
    # The row keeps the stripped text, so the operator must apply to that text
    text = code.strip()
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile("wb") as source:
        source.write((seed * 4096).encode()[:1 << 20])
        source.flush()
        text = "\n".join(str(index) for index in range(len(items))) + "\n"
        drawn = subprocess.run(["shuf", "-n", str(count), "--random-source", source.name],
                               input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(index)] for index in drawn.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", choices=sorted(UNIT_FILES))
    parser.add_argument("count", type=int)
    parser.add_argument("test", help="bench:build:test that each mutant runs against")
    parser.add_argument("--seed", default="gable-ecmp")
    parser.add_argument("--fill", type=int,
                        help="draw until the table holds this many rows; count is then the most to add")
    options = parser.parse_args()

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = [row for row in csv.DictReader(
                (line for line in handle if not line.startswith("#")), delimiter="\t")]
    drawn_before = any(row["unit"] == options.unit for row in rows)
    if drawn_before and options.fill is None:
        raise SystemExit(f"{options.unit} was drawn already; later draws only add new units")

    lines = candidates(options.unit)
    count = options.count
    control_count = (count + 1) // 2
    seed = options.seed + options.unit
    if options.fill is not None:
        count = min(count, options.fill - len(rows))
        if count <= 0:
            raise SystemExit(f"the table holds {len(rows)} rows already")
        taken = {(row["file"], row["old"]) for row in rows}
        lines = [line for line in lines if (line[0], line[3]) not in taken]
        control_rows = sum(row["kind"] == "control" for row in rows)
        control_count = min(count, max(0, options.fill // 2 - control_rows))
        seed += f"fill{len(rows)}"
    control = [line for line in lines if line[2] == "control"]
    data = [line for line in lines if line[2] == "data"]
    drawn = shuf(control, control_count, seed)
    drawn += shuf(data, count - len(drawn), seed + "data")
    if len(drawn) < count:
        raise SystemExit(f"only {len(drawn)} candidate lines in {options.unit}")

    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for rel, number, kind, old, new in drawn:
        rows.append({"id": next_id, "unit": options.unit, "file": rel, "line": number,
                     "kind": kind, "old": old, "new": new, "test": options.test})
        next_id += 1

    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault that the mutation run\n"
                     "# applies to a copy of rtl/, never to the product. Rows are drawn by\n"
                     "# dv/mutants/draw_mutants.py and only ever added.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)
    print(f"added {len(drawn)} mutants for {options.unit}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Compare include/gbl_regs.h with the tables of the interface specification."""

import os
import re
import subprocess
import sys

ROOT = os.path.realpath(os.path.join(os.path.dirname(os.path.realpath(__file__)), "..", "..", ".."))
SPEC = os.path.join(ROOT, "doc", "interface.rst")
HEADER = os.path.join(ROOT, "include", "gbl_regs.h")
BUILD = os.path.join(os.getcwd(), "build", "regs")


def macro_name(text):
    return re.sub(r"[^A-Z0-9]+", "_", text.upper()).strip("_")


def sections(lines):
    """Map each section title to its lines."""
    result = {}
    title = None
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.fullmatch(r"[-~=]{3,}", lines[index + 1].strip()):
            if line.strip():
                title = line.strip()
                result[title] = []
                continue
        if title is not None:
            result[title].append(line)
    return result


def main():
    with open(SPEC, encoding="utf-8") as handle:
        spec = sections(handle.read().splitlines())
    checks = []  # (C expression, expected value, label)

    # Registers
    offsets = {}
    for line in spec["Registers"]:
        match = re.match(r"^0x([0-9A-Fa-f]{3})\s+(\S+)\s+(RO|RW|W1C)\s+(\S+)", line)
        if not match:
            continue
        offset, name, _, reset = match.groups()
        offsets[name] = int(offset, 16)
        if name == "REASON_COUNT[r]":
            for reason in range(8):
                checks.append((f"GBL_REG_REASON_COUNT({reason})", int(offset, 16) + 4 * reason,
                               f"REASON_COUNT[{reason}] offset"))
            checks.append(("GBL_COUNT_RESET", int(reset, 0), "counter reset"))
            continue
        if name.endswith("[p]"):
            base = name[:-3]
            for pool in range(3):
                checks.append((f"GBL_REG_{base}({pool})", int(offset, 16) + 16 * pool,
                               f"{name} offset, pool {pool}"))
            checks.append(("GBL_POOL_STAT_RESET", int(reset, 0), f"{name} reset"))
            offsets[base] = int(offset, 16)
            continue
        checks.append((f"GBL_REG_{name}", int(offset, 16), f"{name} offset"))
        if reset != "build":
            if name.endswith("_COUNT"):
                checks.append(("GBL_COUNT_RESET", int(reset, 0), f"{name} reset"))
            else:
                checks.append((f"GBL_{name}_RESET", int(reset, 0), f"{name} reset"))
    if len(offsets) < 28:
        print(f"FAIL: only {len(offsets)} register rows parsed from the specification")
        return 1

    # Result actions and reasons
    for line in spec["Result"]:
        match = re.match(r"^action\s+\d+\s+(.*)$", line)
        if match:
            for value, name in re.findall(r"(\d+) (\w+)", match.group(1)):
                checks.append((f"GBL_ACTION_{macro_name(name)}", int(value), f"action {name}"))
        match = re.match(r"^(\d)\s{2,}(\S.*?)\s{2,}\S", line)
        if match:
            value, name = match.groups()
            checks.append((f"GBL_REASON_{macro_name(name)}", int(value), f"reason {name}"))

    # Table ids, cut at the column starts of the table's border
    columns = []
    for line in spec["Tables"]:
        if re.fullmatch(r"=+( +=+)+", line.strip()):
            columns = [match.start() for match in re.finditer(r"=+", line)]
            continue
        if len(columns) < 3 or not re.match(r"^\d", line):
            continue
        ids = line[columns[0]:columns[1]].strip()
        name = line[columns[1]:columns[2]].strip()
        first, _, last = ids.partition("-")
        first = int(first)
        last = int(last) if last else first
        if name.startswith("node level"):
            for level in range(last - first + 1):
                checks.append((f"GBL_TABLE_NODE({level})", first + level, f"node level {level}"))
        elif name.startswith("host bank"):
            for table in range(first, last + 1):
                bank, way = divmod(table - first, 4)
                checks.append((f"GBL_TABLE_HOST({bank}, {way})", table, f"host {bank} {way}"))
        elif name == "member tables":
            checks.append(("GBL_TABLE_OVERLAY_MEMBER", first, "overlay member"))
            checks.append(("GBL_TABLE_UNDERLAY_MEMBER", last, "underlay member"))
        else:
            checks.append((f"GBL_TABLE_{macro_name(name)}", first, f"table {name}"))

    # Opcodes
    for line in spec["Commands"]:
        match = re.match(r"^0x([0-9A-Fa-f]{2})\s{2,}(\S.*?)\s{2,}\d+\s", line)
        if match:
            value, name = match.groups()
            checks.append((f"GBL_OP_{macro_name(name)}", int(value, 16), f"opcode {name}"))

    # Completion status codes
    for line in spec["Completions"]:
        match = re.match(r"^0x([0-9A-Fa-f]{2})\s{2,}(\S.*?)\s{2,}\S", line)
        if match:
            value, name = match.groups()
            checks.append((f"GBL_CPL_STATUS_{macro_name(name)}", int(value, 16),
                           f"status {name}"))

    # Header bit fields: (macro prefix, lowest bit, width)
    fields = [
        ("GBL_CTRL_MISS_TRAP", 0, 1), ("GBL_CTRL_MISS_CODE", 8, 8), ("GBL_CTRL_CLEAR", 31, 1),
        ("GBL_STATUS_INIT_DONE", 0, 1), ("GBL_INT_TRAP", 0, 1), ("GBL_INT_CMD_ERROR", 1, 1),
        ("GBL_INT_PARITY", 2, 1), ("GBL_PERR_LOG_TABLE", 0, 5), ("GBL_PERR_LOG_VALID", 31, 1),
        ("GBL_CMD_OPCODE", 56, 8), ("GBL_CMD_TAG", 48, 8), ("GBL_CMD_FENCE", 47, 1),
        ("GBL_CMD_ARG", 0, 40), ("GBL_ARG_TABLE", 32, 5), ("GBL_ARG_PARITY_MODE", 24, 2),
        ("GBL_ARG_ROW", 0, 20), ("GBL_CPL_OPCODE", 56, 8), ("GBL_CPL_TAG", 48, 8),
        ("GBL_CPL_STATUS", 40, 8), ("GBL_CPL_INFO", 0, 32),
    ]
    for prefix, low, width in fields:
        checks.append((f"{prefix}_SHIFT", low, f"{prefix} shift"))
        checks.append((f"{prefix}_MASK", ((1 << width) - 1) << low, f"{prefix} mask"))
    checks.append(("GBL_TIME_MASK", (1 << 15) - 1, "TIME width"))

    # Every register offset in the header must be in the specification
    with open(HEADER, encoding="utf-8") as handle:
        header_regs = re.findall(r"#define GBL_REG_([A-Z0-9_]+)\s", handle.read())
    extra = [name for name in header_regs if name not in offsets]

    os.makedirs(BUILD, exist_ok=True)
    source = os.path.join(BUILD, "check_header.c")
    binary = os.path.join(BUILD, "check_header")
    with open(source, "w", encoding="utf-8") as handle:
        handle.write('#include <stdio.h>\n#include "gbl_regs.h"\n')
        handle.write("int main(void) {\n  int failed = 0;\n")
        for expression, value, label in checks:
            handle.write(f"  if ((unsigned long long)({expression}) != {value}ull) {{\n")
            handle.write(f'    printf("FAIL: {label}: %llx, spec {value:#x}\\n", '
                         f"(unsigned long long)({expression}));\n    failed++;\n  }}\n")
        handle.write(f'  printf("register header: %d of the values match, %d differ\\n", {len(checks)} - failed, failed);\n')
        handle.write("  return failed != 0;\n}\n")

    subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-fsyntax-only", "-x", "c", HEADER],
                   check=True)
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-I", os.path.join(ROOT, "include"),
                    "-o", binary, source], check=True)
    status = subprocess.run([binary], check=False).returncode
    if extra:
        print("FAIL: offsets not in the specification: " + ", ".join(extra))
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

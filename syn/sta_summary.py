#!/usr/bin/env python3
# =============================================================================
# sta_summary.py : synthesis and timing results table
# =============================================================================

import re
import sys
from collections import defaultdict

SECTIONS = [
    "check_setup",
    "summary",
    "endpoints_by_unit",
    "worst_paths",
    "worst_by_unit_pair",
    "path_detail",
    "cells_by_unit",
    "macros",
    "end",
]

# Flop groups of at least this many bits are listed as large flop arrays
FLOP_ARRAY_BITS = 512

# Rows of the worst path table, as set in sta.tcl
WORST_PATHS = 20


def fail(message):
    print(f"sta_summary: {message}", file=sys.stderr)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Timing report
# -----------------------------------------------------------------------------
def split_sections(text):
    sections = {}
    order = []
    current = None
    for line in text.splitlines():
        match = re.match(r"^PDM_SECTION (\w+)$", line)
        if match:
            current = match.group(1)
            order.append(current)
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
    if order != SECTIONS:
        fail(f"report sections {order} differ from {SECTIONS}")
    return sections


def single_value(lines, key, kind=float):
    values = [line.split()[1] for line in lines if line.startswith(key + " ")]
    if len(values) != 1:
        fail(f"{key} found {len(values)} times")
    return kind(values[0])


def parse_table(lines, header, columns):
    rows = []
    seen_header = False
    for line in lines:
        if not line.strip():
            continue
        if not seen_header:
            if line.split()[: len(header)] != header:
                fail(f"unparsed line ahead of table header {header}: {line}")
            seen_header = True
            continue
        if line.startswith("PDM_"):
            continue
        fields = line.split(None, columns - 1)
        if len(fields) != columns:
            fail(f"unparsed table line: {line}")
        rows.append(fields)
    if not seen_header:
        fail(f"table header {header} missing")
    return rows


# -----------------------------------------------------------------------------
# Netlist flop groups
# -----------------------------------------------------------------------------
def flop_groups(netlist):
    # Count flops by module and register name, with bit and entry indices
    # folded so one array is one group.
    counts = defaultdict(int)
    module = None
    cell = re.compile(r"^\s*(DFF\w+|SDF\w+)\s+(\S+)\s*\(")
    for line in netlist.splitlines():
        start = re.match(r"^module\s+(\S+)", line)
        if start:
            module = start.group(1).strip("\\")
            continue
        match = cell.match(line)
        if match and module:
            name = match.group(2).lstrip("\\")
            name = re.sub(r"\$.*$", "", name)
            name = re.sub(r"\[\d+\]", "[]", name)
            name = re.sub(r"\.g_(\w+)\[\]", r".g_\1[]", name)
            counts[(module, name)] += 1
    return counts


def main():
    if len(sys.argv) != 4:
        fail("usage: sta_summary.py STA_REPORT MEMORY_REPORT NETLIST")
    report = open(sys.argv[1]).read()
    memories = open(sys.argv[2]).read()
    netlist = open(sys.argv[3]).read()

    errors = [line for line in report.splitlines() if re.match(r"^\s*Error", line)]
    if errors:
        fail("timing errors: " + "; ".join(errors[:5]))
    sections = split_sections(report)
    setup_issues = [line for line in sections["check_setup"] if line.strip()]
    if setup_issues:
        fail("timing setup issues: " + "; ".join(setup_issues[:5]))

    if "Status: OK" not in memories:
        fail("memory size check of the flow did not pass")

    inferred = [
        line for line in memories.splitlines() if re.match(r"^\s*\d+\s*\|\s*\d+\s*\|", line)
    ]
    wns = single_value(sections["summary"], "PDM_WNS_PS")
    tns = single_value(sections["summary"], "PDM_TNS_PS")
    failing = single_value(sections["summary"], "PDM_FAILING_ENDPOINTS", int)
    by_unit = parse_table(sections["endpoints_by_unit"], ["unit", "group"], 5)
    paths = parse_table(sections["worst_paths"], ["rank", "slack_ps"], 6)
    cells = parse_table(sections["cells_by_unit"], ["unit", "cells"], 2)
    total = single_value(sections["cells_by_unit"], "PDM_CELLS_TOTAL", int)
    macros = [line.split()[1:] for line in sections["macros"] if line.startswith("PDM_MACRO ")]
    if len(paths) != WORST_PATHS:
        fail(f"{len(paths)} worst paths reported, {WORST_PATHS} expected")
    if not macros:
        fail("no RAM macro found in the netlist")
    if sum(int(row[1]) for row in cells) != total:
        fail("unit cell counts do not add up to the total")

    print("| Figure | Value |")
    print("| --- | --- |")
    print(f"| Worst slack, all path groups (ps) | {wns:.1f} |")
    print(f"| Total negative slack (ps) | {tns:.1f} |")
    print(f"| Failing endpoints | {failing} |")
    print(f"| Standard cells and macros | {total} |")
    print()
    print("| Endpoint unit | Path group | Endpoints | Failing | Worst slack (ps) |")
    print("| --- | --- | ---: | ---: | ---: |")
    for unit, group, count, failing_count, worst in by_unit:
        print(f"| {unit} | {group} | {count} | {failing_count} | {worst} |")
    print()
    print("| Rank | Slack (ps) | Depth | Start unit | End unit | Startpoint -> endpoint |")
    print("| ---: | ---: | ---: | --- | --- | --- |")
    for rank, slack, depth, start, end, points in paths:
        print(f"| {rank} | {slack} | {depth} | {start} | {end} | `{points}` |")
    print()
    print("| Unit | Cells |")
    print("| --- | ---: |")
    for unit, count in cells:
        print(f"| {unit} | {count} |")
    print()
    print("| RAM macro | Instances |")
    print("| --- | ---: |")
    for ref, count in macros:
        print(f"| {ref} | {count} |")
    print()
    print("| Inferred memory (rows, width, bits, module) |")
    print("| --- |")
    for line in inferred:
        print("| " + " ".join(line.split("|")[:4]).strip() + " |")
    print()
    print(f"| Flop group (at least {FLOP_ARRAY_BITS} bits) | Module | Bits |")
    print("| --- | --- | ---: |")
    groups = flop_groups(netlist)
    for (module, name), bits in sorted(groups.items(), key=lambda item: -item[1]):
        if bits >= FLOP_ARRAY_BITS:
            print(f"| `{name}` | `{module}` | {bits} |")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# pnr_summary.py : layout results table of each unit
# =============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold", "recovery", "removal"]
SECTIONS = ["routing", "timing", "end"]


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Flow files of one unit
# -----------------------------------------------------------------------------
def unit_files(work):
    unit = work.name
    base = ("asap7", unit, "base")
    return {
        "route_json": work.joinpath("logs", *base, "5_2_route.json"),
        "finish_json": work.joinpath("logs", *base, "6_report.json"),
        "drc": work.joinpath("reports", *base, "5_route_drc.rpt"),
        "corners": work.joinpath("reports", *base, "7_corners.rpt"),
    }


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def metric(path, key):
    try:
        data = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} cannot be parsed: {error}") from None
    if key not in data:
        raise ReportError(f"{path} has no {key}")
    return data[key]


# Every entry of the router's DRC report opens with its violation type.
def drc_count(path):
    count = 0
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        if line.startswith("violation type:"):
            count += 1
        elif not re.match(r"^\s+(srcs|bbox|layer|comment)\b", line):
            raise ReportError(f"{path}: unparsed line: {line}")
    return count


def split_sections(path):
    sections = {}
    order = []
    current = None
    for line in read_text(path).splitlines():
        match = re.match(r"^PDM_SECTION (\w+)$", line)
        if match:
            current = match.group(1)
            order.append(current)
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
        elif not re.match(r"^PDM_PARASITICS (spef|global_route)$", line):
            raise ReportError(f"{path}: unparsed line: {line}")
    if order != SECTIONS:
        raise ReportError(f"{path}: sections {order}, expected {SECTIONS}")
    return sections


def corner_timing(path):
    sections = split_sections(path)
    routing = {}
    for line in sections["routing"]:
        match = re.match(r"^PDM_(SIGNAL_NETS|UNROUTED_NETS) (\d+)$", line)
        if not match:
            raise ReportError(f"{path}: unparsed routing line: {line}")
        routing[match.group(1)] = int(match.group(2))
    if set(routing) != {"SIGNAL_NETS", "UNROUTED_NETS"}:
        raise ReportError(f"{path}: routing section incomplete")

    lines = sections["timing"]
    header = ["corner", "check", "endpoints", "worst_ps", "tns_ps", "failing"]
    if not lines or lines[0].split() != header:
        raise ReportError(f"{path}: timing table header missing")
    timing = {}
    for line in lines[1:]:
        fields = line.split()
        if len(fields) != 6 or fields[0] not in CORNERS or fields[1] not in CHECKS:
            raise ReportError(f"{path}: unparsed timing line: {line}")
        try:
            timing[(fields[0], fields[1])] = (int(fields[2]), float(fields[3]),
                                              float(fields[4]), int(fields[5]))
        except ValueError:
            raise ReportError(f"{path}: unparsed timing line: {line}") from None
    missing = [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in timing]
    if missing:
        raise ReportError(f"{path}: no timing row for {', '.join(missing)}")
    return routing, timing


# A check with no endpoint reports an infinite slack, which fails the unit,
# because every port carries a delay and every unit has asynchronous clears.
def unconstrained(value):
    return abs(value) > 1e20


def slack_text(value):
    return "none" if unconstrained(value) else f"{value:+.1f}"


def unit_row(work):
    files = unit_files(work)
    cells = metric(files["finish_json"], "finish__design__instance__count__stdcell")
    macros = metric(files["finish_json"], "finish__design__instance__count__macros")
    die_area = metric(files["finish_json"], "finish__design__die__area")
    utilization = metric(files["finish_json"], "finish__design__instance__utilization")
    drc_metric = metric(files["route_json"], "detailedroute__route__drc_errors")
    drc = drc_count(files["drc"])
    if drc != drc_metric:
        raise ReportError(f"{work.name}: DRC report lists {drc}, route metric {drc_metric}")
    routing, timing = corner_timing(files["corners"])

    passed = drc == 0 and routing["UNROUTED_NETS"] == 0
    cols = []
    for corner in CORNERS:
        for check in CHECKS:
            endpoints, worst, tns, failing = timing[(corner, check)]
            passed = (passed and endpoints > 0 and worst >= 0 and failing == 0
                      and not unconstrained(worst))
            cols.append(f"{slack_text(worst)} / {tns:.1f}")
    return passed, (f"| {work.name} | {float(die_area):,.0f} | {100 * float(utilization):.0f} % | "
                    f"{cells:,} | {macros} | {routing['UNROUTED_NETS']} | {drc} | "
                    + " | ".join(cols) + f" | {'pass' if passed else 'FAIL'} |")


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_summary.py UNIT_WORK_DIR...", file=sys.stderr)
        return 2
    print("| Unit | Die area (um2) | Utilization | Cells | Macros | Unrouted nets | DRC | "
          + " | ".join(f"{corner} {check} WS / TNS (ps)" for corner in CORNERS
                       for check in CHECKS)
          + " | Result |")
    print("|---" * (8 + len(CORNERS) * len(CHECKS)) + "|")
    status = 0
    for arg in sys.argv[1:]:
        work = Path(arg)
        try:
            passed, row = unit_row(work)
        except ReportError as error:
            print(f"| {work.name} | error: {error} " + "|" * (7 + len(CORNERS) * len(CHECKS)))
            status = 1
            continue
        print(row)
        if not passed:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

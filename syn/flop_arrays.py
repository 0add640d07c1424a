#!/usr/bin/env python3
# =============================================================================
# flop_arrays.py : flop arrays of a synthesized hierarchical netlist
# =============================================================================

import re
import sys
from collections import defaultdict

# Arrays of at least this many bits per instance are listed
MIN_BITS = 256

FLOP_CELL = re.compile(r"^(DFF|SDF|ASYNC_DFF)\w*_ASAP7_75t_[RLS]$")
MACRO_CELL = re.compile(r"^fakeregfile_\w+$")
MODULE = re.compile(r"^module\s+(\S+)\s*\(")
INSTANCE = re.compile(r"^\s+(\S+)\s+(\S+)\s+\($")
BIT_INDEX = re.compile(r"(\[\d+\])+$")
GENERATE_INDEX = re.compile(r"\[\d+\]")


def fail(message):
    print(f"flop_arrays: {message}", file=sys.stderr)
    sys.exit(1)


def unescape(name):
    return name[1:] if name.startswith("\\") else name


# Register name of a flop instance, without bit index or cell suffix, and
# with generate indices folded so that the entries of one array form a group
def register_of(instance):
    name = unescape(instance)
    name = name.split("$_", 1)[0]
    name = BIT_INDEX.sub("", name)
    return GENERATE_INDEX.sub("[]", name)


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
def read_netlist(path):
    modules = {}
    current = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                current = unescape(match.group(1))
                modules[current] = {"flops": defaultdict(int), "children": [],
                                    "cells": 0, "macros": 0}
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is None:
                continue
            match = INSTANCE.match(line)
            if not match:
                continue
            cell, instance = unescape(match.group(1)), unescape(match.group(2))
            modules[current]["children"].append((cell, instance))
    if not modules:
        fail(f"no module in {path}")
    for module in modules.values():
        children = []
        for cell, instance in module["children"]:
            if cell in modules:
                children.append((cell, instance))
            else:
                module["cells"] += 1
                if FLOP_CELL.match(cell):
                    module["flops"][register_of(instance)] += 1
                elif MACRO_CELL.match(cell):
                    module["macros"] += 1
        module["children"] = children
    return modules


# Every instance path below the top with its module
def instance_paths(modules, top):
    paths = []
    stack = [(top, top)]
    while stack:
        path, module = stack.pop()
        paths.append((path, module))
        for cell, instance in modules[module]["children"]:
            stack.append((f"{path}/{instance}", cell))
    return paths


# Module name without the parameter and path decoration of Yosys
def plain_name(module):
    name = module.split("$", 1)[0]
    if name.startswith("paramod"):
        name = module.split("\\")[1].split("$")[0] if "\\" in module else module
    return name


def main():
    if len(sys.argv) != 3:
        fail("usage: flop_arrays.py NETLIST TOP")
    modules = read_netlist(sys.argv[1])
    top = sys.argv[2]
    if top not in modules:
        fail(f"top module {top} not in the netlist")

    arrays = defaultdict(lambda: [0, 0, set()])
    total_flops = 0
    for path, module in instance_paths(modules, top):
        for register, bits in modules[module]["flops"].items():
            total_flops += bits
            if bits < MIN_BITS:
                continue
            key = (plain_name(module), register, bits)
            arrays[key][0] += 1
            arrays[key][1] += bits
            arrays[key][2].add(path)

    print(f"Flops in {top}: {total_flops}")
    print()
    print("| Module | Instances | Register | Bits per instance | Count | Bits in all |")
    print("|---|---|---|---|---|---|")
    for (module, register, bits), (count, total, paths) in sorted(
            arrays.items(), key=lambda item: -item[1][1]):
        where = ", ".join(sorted({GENERATE_INDEX.sub("[]", path) for path in paths}))
        print(f"| {module} | `{where}` | `{register}` | {bits:,} | {count} | {total:,} |")


if __name__ == "__main__":
    main()

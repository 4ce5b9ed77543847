#!/usr/bin/env python3
"""Cells and registers per unit, from the synthesis tool's cell usage report by module."""
import argparse
import collections
import re
import sys

HEADER = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+[\d.]+ cells$")
CELL = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s{3}(\S+)$")
AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\?(\S+)': ([\d.]+)$")
REGISTER = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF)")


def base_name(module):
    return re.sub(r"(__[0-9a-f]+)?(\$\w+)*$", "", module)


def parse(path):
    modules = {}
    current = None
    for line in open(path):
        line = line.rstrip("\n")
        match = HEADER.match(line)
        if match:
            current = match.group(1)
            if current == "design hierarchy":
                current = None
                continue
            modules[current] = {"cells": 0, "registers": 0, "area": 0.0, "children": collections.Counter()}
            continue
        if current is None:
            continue
        entry = modules[current]
        match = SUBMODULE.match(line)
        if match:
            entry["children"][match.group(2)] += int(match.group(1))
            continue
        match = CELL.match(line)
        if match:
            count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
            if cell == "cells" or cell in modules or cell.startswith("fb_"):
                continue
            entry["cells"] += count
            entry["area"] += area
            if REGISTER.match(cell):
                entry["registers"] += count
    return modules


def totals(modules, name, memo):
    if name in memo:
        return memo[name]
    entry = modules[name]
    cells, registers, area = entry["cells"], entry["registers"], entry["area"]
    for child, count in entry["children"].items():
        if child not in modules:
            sys.exit(f"unit_area: submodule {child} of {name} has no section in the report")
        child_cells, child_registers, child_area = totals(modules, child, memo)
        cells += count * child_cells
        registers += count * child_registers
        area += count * child_area
    memo[name] = (cells, registers, area)
    return memo[name]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report")
    parser.add_argument("--top", required=True)
    args = parser.parse_args()
    modules = parse(args.report)
    if args.top not in modules:
        sys.exit(f"unit_area: no section for the top {args.top}")
    memo = {}
    instances = collections.Counter()
    stack = [(args.top, 1)]
    while stack:
        name, count = stack.pop()
        instances[name] += count
        for child, number in modules[name]["children"].items():
            stack.append((child, count * number))
    units = collections.defaultdict(lambda: [0, 0, 0, 0.0])
    for name, count in instances.items():
        cells, registers, area = totals(modules, name, memo)
        unit = units[base_name(name)]
        unit[0] += count
        unit[1] += count * cells
        unit[2] += count * registers
        unit[3] += count * area
    top_cells, top_registers, top_area = totals(modules, args.top, memo)
    print(f"{'unit':<28} {'copies':>6} {'cells':>10} {'registers':>10} {'area um2':>11} {'cells/copy':>10} {'regs/copy':>10} {'% cells':>7}")
    for name, (copies, cells, registers, area) in sorted(units.items(), key=lambda item: -item[1][1]):
        print(f"{name:<28} {copies:>6} {cells:>10} {registers:>10} {area:>11.1f} {cells // copies:>10} {registers // copies:>10} {100.0 * cells / top_cells:>7.1f}")
    print("cells and registers of each unit include the units inside it")
    print(f"total {top_cells} cells, {top_registers} registers, area {top_area:.1f} um2")


if __name__ == "__main__":
    main()

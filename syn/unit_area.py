#!/usr/bin/env python3
"""Cells, area and macros per unit from a hierarchical Yosys stat report."""

import argparse
import re
import sys
from collections import Counter

MODULE_HEADER = re.compile(r"^=== (.+) ===$")
CELLS_LINE = re.compile(r"^\s*(\d+)\s+(\S+)\s+cells$")
CELL_TYPE_LINE = re.compile(r"^\s*(\d+)\s+(\S+)\s{3}(\S+)$")
SUBMODULES_LINE = re.compile(r"^\s*(\d+)\s+(\S+)\s+submodules$")
AREA_LINE = re.compile(r"^\s*Chip area for (?:top )?module '\\?(.+)': ([0-9.]+)$")
MACRO_PREFIX = "fake"


class Module:
    def __init__(self, name):
        self.name = name
        self.cells = None
        self.area = None
        self.macros = 0
        self.children = Counter()


def parse(path):
    modules = {}
    current = None
    section = None
    with open(path) as report:
        for line in report:
            line = line.rstrip("\n")
            header = MODULE_HEADER.match(line)
            if header:
                name = header.group(1).lstrip("\\")
                if name == "design hierarchy":
                    current = None
                else:
                    current = modules.setdefault(name, Module(name))
                section = None
                continue
            if current is None:
                continue
            match = CELLS_LINE.match(line)
            if match:
                current.cells = int(match.group(1))
                section = "cells"
                continue
            match = SUBMODULES_LINE.match(line)
            if match:
                section = "submodules"
                continue
            match = CELL_TYPE_LINE.match(line)
            if match and section is not None:
                count, kind = int(match.group(1)), match.group(3).lstrip("\\")
                if section == "cells" and kind.startswith(MACRO_PREFIX):
                    current.macros += count
                elif section == "submodules":
                    current.children[kind] += count
                continue
            match = AREA_LINE.match(line)
            if match and match.group(1) == current.name:
                current.area = float(match.group(2))
                section = None
    return modules


def totals(modules, name, memo):
    if name in memo:
        return memo[name]
    module = modules[name]
    if module.area is None:
        sys.exit(f"unit_area: FAIL, no chip area line for module {name}")
    cells = module.cells or 0
    area = module.area
    macros = module.macros
    for child, count in module.children.items():
        if child not in modules:
            sys.exit(f"unit_area: FAIL, submodule {child} of {name} has no section")
        child_cells, child_area, child_macros = totals(modules, child, memo)
        cells += count * child_cells
        area += count * child_area
        macros += count * child_macros
    memo[name] = (cells, area, macros)
    return memo[name]


def unit_name(module):
    return module.split("$")[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", help="synth_stat.txt of a run with SYNTH_HIERARCHICAL=1")
    parser.add_argument("top", help="top module")
    parser.add_argument("--depth", type=int, default=2, help="levels of units to list")
    args = parser.parse_args()

    print(f"unit_area: reading {args.stat}")
    modules = parse(args.stat)
    if args.top not in modules:
        sys.exit(f"unit_area: FAIL, top {args.top} not found in {args.stat}")
    memo = {}
    top_cells, top_area, top_macros = totals(modules, args.top, memo)

    # List each kept module down to the given depth, largest first
    rows = []

    def walk(name, depth, path, count):
        module = modules[name]
        cells, area, macros = memo[name]
        rows.append((path, count, cells, area, macros, module))
        if depth == args.depth:
            return
        children = sorted(module.children, key=lambda child: -memo[child][1])
        for child in children:
            instances = module.children[child]
            label = unit_name(child) if instances == 1 else f"{unit_name(child)} x{instances}"
            walk(child, depth + 1, path + [label], count * instances)

    walk(args.top, 0, [args.top], 1)

    print(f"| Unit | Cells | Area (um^2) | Share | Macros | Own cells |")
    print(f"| --- | ---: | ---: | ---: | ---: | ---: |")
    for path, count, cells, area, macros, module in rows:
        label = " / ".join(path[1:]) or path[0]
        print(f"| {label} | {count * cells:,} | {count * area:,.0f} | "
              f"{100 * count * area / top_area:.1f} % | {count * macros} | "
              f"{count * (module.cells or 0):,} |")
    print(f"unit_area: {args.top} total {top_cells:,} cells, {top_area:,.0f} um^2, "
          f"{top_macros} macros")


if __name__ == "__main__":
    main()

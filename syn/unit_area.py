#!/usr/bin/env python3
"""Per-unit cost from a hierarchical Yosys netlist."""

import argparse
import json
import re
import sys
from collections import Counter

MODULE_HEADER = re.compile(r"^=== (.+) ===$")
CELLS_LINE = re.compile(r"^\s*(\d+)\s+(\S+)\s+cells$")
CELL_TYPE_LINE = re.compile(r"^\s*(\d+)\s+(\S+)\s{3}(\S+)$")
SUBMODULES_LINE = re.compile(r"^\s*(\d+)\s+(\S+)\s+submodules$")
AREA_LINE = re.compile(r"^\s*Chip area for (top )?module '\\?(.+)': ([0-9.]+)$")
LEGEND_LINE = re.compile(r"^\s*(?:\+-+|\|\s+\+-)(?:Local )?(?:Count|Area),? (?:excluding|including) "
                         r"submodules\.$|^\s*\|\s+\|\s*$")
SUMMARY_LINE = re.compile(r"^\s*(?:\d+|-)\s+-\s+(?:wires|wire bits|public wires|public wire bits|ports|"
                          r"port bits|memories|memory bits|processes)$")
SEQUENTIAL_LINE = re.compile(r"^\s*of which used for sequential elements: [0-9.]+ \([0-9.]+%\)$")
TREE_LINE = re.compile(r"^\s*(\d+)\s+(\S+)\s+(\S+)$")
HIERARCHY = "design hierarchy"
MACRO_PREFIX = "fake"
FLOP_TYPES = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$dffsr"}
ADDER_TYPES = {"$add", "$sub", "$alu"}

# Relative difference allowed between the summed unit areas and the report's top total,
# because every module area is rounded to six decimals
AREA_TOLERANCE = 1e-6

STAT_COLUMNS = [("cells", "Cells", "{:,}"), ("area", "Area (um^2)", "{:,.0f}"),
                ("macros", "Macros", "{:,}")]
RTL_COLUMNS = [("flop_bits", "Flop bits", "{:,}"), ("array_bits", "Array bits", "{:,}"),
               ("adder_bits", "Adder bits", "{:,}"), ("multipliers", "Multipliers", "{:,}"),
               ("macros", "Macros", "{:,}")]


class Module:
    def __init__(self, name):
        self.name = name
        self.own = Counter()
        self.has_area = False
        self.children = Counter()
        self.top = None


def read_stat(path):
    """Modules of a Yosys stat report, and its design hierarchy section if any

    Every line inside a section must be of a kind listed here, so a change of
    the report format fails instead of dropping cells or area.
    """
    modules = {}
    hierarchy = None
    current = section = None
    with open(path) as report:
        for number, line in enumerate(report, start=1):
            line = line.rstrip("\n")
            header = MODULE_HEADER.match(line)
            if header:
                name = header.group(1).lstrip("\\")
                if name == HIERARCHY:
                    current = hierarchy = Module(name)
                else:
                    current = modules.setdefault(name, Module(name))
                section = "tree" if current is hierarchy else None
                continue

            # Take the log lines ahead of the first section as they are
            if current is None:
                continue

            # Skip blank lines, column legends, net and port counts
            if not line.strip() or LEGEND_LINE.match(line) or SEQUENTIAL_LINE.match(line):
                continue
            if SUMMARY_LINE.match(line):
                section = None
                continue

            # Count cells and submodules
            match = CELLS_LINE.match(line)
            if match:
                current.own["cells"] = int(match.group(1))
                section = "cells"
                continue
            if SUBMODULES_LINE.match(line):
                section = "submodules"
                continue

            # Rows of the hierarchy tree come ahead of its summary
            if section == "tree" and TREE_LINE.match(line):
                continue
            match = CELL_TYPE_LINE.match(line)
            if match and section in ("cells", "submodules"):
                count, kind = int(match.group(1)), match.group(3).lstrip("\\")
                if section == "cells" and kind.startswith(MACRO_PREFIX):
                    current.own["macros"] += count
                elif section == "submodules":
                    current.children[kind] += count
                continue

            # Take the area of the module, or of the top in the hierarchy section
            match = AREA_LINE.match(line)
            if match and (match.group(2) == current.name or current is hierarchy and match.group(1)):
                if current is hierarchy:
                    hierarchy.top = match.group(2)
                current.own["area"] = float(match.group(3))
                current.has_area = True
                section = None
                continue
            sys.exit(f"unit_area: FAIL, {path}:{number}: unparsed line in section {current.name}: {line.strip()}")
    for module in modules.values():
        if not module.has_area:
            sys.exit(f"unit_area: FAIL, no chip area line for module {module.name}")
    if hierarchy is not None and not hierarchy.has_area:
        sys.exit("unit_area: FAIL, no chip area line for the top in the design hierarchy")
    return modules, hierarchy


def number(value):
    return int(value, 2) if isinstance(value, str) else value


def read_json(path):
    modules = {}
    with open(path) as netlist:
        design = json.load(netlist)["modules"]
    for name, body in design.items():
        if body.get("attributes", {}).get("blackbox"):
            continue
        module = modules.setdefault(name, Module(name))
        for cell in body.get("cells", {}).values():
            kind = cell["type"]
            parameters = cell.get("parameters", {})
            if kind in FLOP_TYPES:
                module.own["flop_bits"] += number(parameters["WIDTH"])
            elif kind in ADDER_TYPES:
                module.own["adder_bits"] += number(parameters["Y_WIDTH"])
            elif kind == "$mul":
                module.own["multipliers"] += 1
            elif kind.startswith(MACRO_PREFIX):
                module.own["macros"] += 1
            elif kind.startswith("$mem") and "SIZE" in parameters:
                module.own["array_bits"] += number(parameters["WIDTH"]) * number(
                    parameters["SIZE"])
            elif not kind.startswith("$") and kind in design and not design[kind].get(
                    "attributes", {}).get("blackbox"):
                module.children[kind] += 1
        for memory in body.get("memories", {}).values():
            module.own["array_bits"] += number(memory["width"]) * number(memory["size"])
    return modules


def totals(modules, name, memo):
    if name in memo:
        return memo[name]
    module = modules[name]
    total = Counter(module.own)
    for child, count in module.children.items():
        if child not in modules:
            sys.exit(f"unit_area: FAIL, submodule {child} of {name} has no section")
        for key, value in totals(modules, child, memo).items():
            total[key] += count * value
    memo[name] = total
    return total


def unit_name(module):
    return module.split("$")[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="synth_stat.txt of a hierarchical run, or a Yosys JSON")
    parser.add_argument("top", help="top module")
    parser.add_argument("--depth", type=int, default=2, help="levels of units to list")
    args = parser.parse_args()

    print(f"unit_area: reading {args.netlist}")
    if args.netlist.endswith(".json"):
        modules, columns, keys = read_json(args.netlist), RTL_COLUMNS, ["flop_bits", "array_bits"]
    else:
        (modules, hierarchy), columns, keys = read_stat(args.netlist), STAT_COLUMNS, ["area"]
    if args.top not in modules:
        sys.exit(f"unit_area: FAIL, top {args.top} not found in {args.netlist}")
    memo = {}
    top_total = totals(modules, args.top, memo)
    size = lambda total: sum(total[key] for key in keys)
    if not size(top_total):
        sys.exit(f"unit_area: FAIL, no {' or '.join(keys)} found under {args.top}")

    # Check the summed area against the report's own total for the top
    if columns is STAT_COLUMNS and hierarchy is not None and hierarchy.top == args.top:
        reported = hierarchy.own["area"]
        if abs(top_total["area"] - reported) > AREA_TOLERANCE * reported:
            sys.exit(f"unit_area: FAIL, the units of {args.top} sum to {top_total['area']:.3f} um^2, "
                     f"the design hierarchy gives {reported:.3f} um^2")
        print(f"unit_area: units sum to the design hierarchy area of {args.top}, {reported:,.3f} um^2")
    elif columns is STAT_COLUMNS:
        print(f"unit_area: no design hierarchy total for {args.top}, so the sum is not checked against one")

    # List each module down to the given depth, largest first
    rows = []

    def walk(name, depth, path, count):
        rows.append((path, count, memo[name]))
        if depth == args.depth:
            return
        module = modules[name]
        for child in sorted(module.children, key=lambda child: -size(memo[child])):
            instances = module.children[child]
            label = unit_name(child) if instances == 1 else f"{unit_name(child)} x{instances}"
            walk(child, depth + 1, path + [label], count * instances)

    walk(args.top, 0, [args.top], 1)

    print("| Unit | " + " | ".join(title for _, title, _ in columns) + " | Share |")
    print("| --- |" + " ---: |" * (len(columns) + 1))
    for path, count, total in rows:
        label = " / ".join(path[1:]) or path[0]
        cells = [form.format(count * total[name]) for name, _, form in columns]
        share = 100 * count * size(total) / size(top_total)
        print(f"| {label} | " + " | ".join(cells) + f" | {share:.1f} % |")
    summary = ", ".join(f"{form.format(top_total[name])} {title.lower()}"
                        for name, title, form in columns)
    print(f"unit_area: {args.top} total {summary}")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Highest-fanout nets of a hierarchical Yosys netlist, named by their RTL signal."""

import argparse
import gzip
import heapq
import re
import sys
from pathlib import Path

LIB_CELL = re.compile(r"\bcell\s*\(\s*\"?([^\s\")]+)\"?\s*\)")
LIB_PIN = re.compile(r"\b(?:pin|bus)\s*\(\s*\"?([^\s\")]+)\"?\s*\)\s*\{([^{}]*)")
LIB_OUTPUT = re.compile(r"direction\s*:\s*\"?output")

MODULE = re.compile(r"^module\s+(\S+)\s*\(")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:signed\s+)?(?:\[(-?\d+):(-?\d+)\]\s+)?(\S+)\s*;")
SOURCE = re.compile(r"^\s*\(\*\s*src\s*=\s*\"([^\"]*)\"\s*\*\)")
ASSIGN = re.compile(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;\s*$")
INSTANCE = re.compile(r"^\s{2}(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*,?\s*$")
TOKEN = re.compile(r"\s*(\{|\}|,|\d+'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_?]+|\\\S+|[A-Za-z_][\w$]*)"
                   r"(?:\s*\[(-?\d+)(?::(-?\d+))?\])?")
INTERNAL = re.compile(r"^_\d+_$")
BUFFER = re.compile(r"^BUFx")
INVERTER = re.compile(r"^INVx")
CLOCK_NAME = re.compile(r"(^|[._])(clk|gated_clk|kbest_clk)$")


def fail(message):
    sys.exit(f"fanout: FAIL, {message}")


def read_liberty(paths):
    outputs = {}
    for path in paths:
        opener = gzip.open if path.suffix == ".gz" else open
        with opener(path, "rt") as library:
            text = library.read()
        cells = list(LIB_CELL.finditer(text))
        for index, cell in enumerate(cells):
            end = cells[index + 1].start() if index + 1 < len(cells) else len(text)
            pins = outputs.setdefault(cell.group(1), set())
            for pin in LIB_PIN.finditer(text, cell.end(), end):
                if LIB_OUTPUT.search(pin.group(2)):
                    pins.add(pin.group(1))
    return outputs


def strip_escape(name):
    return name[1:] if name.startswith("\\") else name


class Module:
    """One module's nets, merged through assignments and buffers."""

    def __init__(self, name):
        self.name = strip_escape(name)
        self.path = self.name.split("$", 1)[1] if "$" in self.name else self.name
        self.ranges = {}
        self.sources = {}
        self.ports = {}
        self.parent = {}
        self.loads = {}
        self.drivers = {}
        self.inverted = {}
        self.children = []

    def declare(self, kind, msb, lsb, name, source):
        name = strip_escape(name)
        if msb is not None:
            self.ranges[name] = (int(msb), int(lsb))
        if source:
            self.sources[name] = source
        if kind in ("input", "output", "inout"):
            self.ports[name] = kind

    def name_bits(self, name):
        if name not in self.ranges:
            return [name]
        msb, lsb = self.ranges[name]
        step = -1 if msb >= lsb else 1
        return [f"{name}[{bit}]" for bit in range(msb, lsb + step, step)]

    def bits(self, expression):
        result = []
        position = 0
        expression = expression.strip()
        while position < len(expression):
            match = TOKEN.match(expression, position)
            if not match:
                raise ValueError(f"cannot read '{expression[position:position + 40]}'")
            position = match.end()
            word, first, last = match.groups()
            if word in "{},":
                continue
            if "'" in word and word[0].isdigit():
                width = int(word.split("'")[0])
                result.extend([None] * width)
                continue
            name = strip_escape(word)
            if first is None:
                result.extend(self.name_bits(name))
            elif last is None:
                result.append(f"{name}[{first}]")
            else:
                high, low = int(first), int(last)
                step = -1 if high >= low else 1
                result.extend(f"{name}[{bit}]" for bit in range(high, low + step, step))
        return result

    def find(self, net):
        root = net
        while self.parent.get(root, root) != root:
            root = self.parent[root]
        while self.parent.get(net, net) != root:
            self.parent[net], net = root, self.parent[net]
        return root

    def merge(self, first, second):
        if first is None or second is None:
            return
        self.parent[self.find(first)] = self.find(second)


def read_netlist(path, outputs):
    modules = {}
    module = None
    source = None
    instance = None
    in_header = False
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as netlist:
        for number, line in enumerate(netlist, 1):
            try:
                if module is None:
                    match = MODULE.match(line)
                    if match:
                        module = Module(match.group(1))
                        in_header = not line.rstrip().endswith(");")
                    continue
                if in_header:
                    in_header = not line.rstrip().endswith(");")
                    continue
                if instance is not None:
                    if line.strip() == ");":
                        finish_instance(module, instance, outputs)
                        instance = None
                        continue
                    match = CONNECTION.match(line)
                    if not match:
                        raise ValueError("unexpected line in an instance")
                    instance["pins"].append((strip_escape(match.group(1)), module.bits(match.group(2))))
                    continue
                if line.startswith("endmodule"):
                    modules[module.name] = module
                    module = None
                    continue
                match = SOURCE.match(line)
                if match:
                    source = match.group(1)
                    continue
                if line.lstrip().startswith("(*"):
                    continue
                match = DECLARATION.match(line)
                if match:
                    module.declare(*match.groups(), source)
                    source = None
                    continue
                match = ASSIGN.match(line)
                if match:
                    left, right = module.bits(match.group(1)), module.bits(match.group(2))
                    if len(left) != len(right):
                        raise ValueError("assignment widths differ")
                    for target, value in zip(left, right):
                        module.merge(value, target)
                    continue
                match = INSTANCE.match(line)
                if match:
                    instance = {"type": strip_escape(match.group(1)),
                                "name": strip_escape(match.group(2)), "pins": []}
                    source = None
                    continue
                if line.strip():
                    raise ValueError("unexpected line")
            except ValueError as error:
                fail(f"{path.name} line {number}: {error}: {line.strip()[:120]}")
    if module is not None or instance is not None:
        fail(f"{path.name} ends inside a module")
    return modules


def finish_instance(module, instance, outputs):
    kind = instance["type"]
    if kind in outputs:
        cell_outputs = outputs[kind]
        if BUFFER.match(kind):
            pins = dict(instance["pins"])
            module.merge(pins["A"][0], pins["Y"][0])
            return
        if INVERTER.match(kind):
            pins = dict(instance["pins"])
            module.inverted[pins["Y"][0]] = pins["A"][0]
        for pin, bits in instance["pins"]:
            for bit in bits:
                if bit is None:
                    continue
                if pin in cell_outputs:
                    module.drivers[bit] = kind
                else:
                    module.loads[bit] = module.loads.get(bit, 0) + 1
        return
    module.children.append((kind, instance["name"], instance["pins"]))


def find_drivers(path, modules, outputs, wanted):
    """Read every logic cell of the wanted modules, by the net root that it drives."""
    found = {name: {} for name in wanted}
    module = None
    instance = None
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as netlist:
        for line in netlist:
            if module is None:
                match = MODULE.match(line)
                if match and strip_escape(match.group(1)) in wanted:
                    module = modules[strip_escape(match.group(1))]
                continue
            if line.startswith("endmodule"):
                module = None
                continue
            if instance is None:
                match = INSTANCE.match(line)
                kind = strip_escape(match.group(1)) if match else None
                if kind in outputs and not BUFFER.match(kind):
                    instance = (kind, [])
                continue
            if line.strip() == ");":
                kind, pins = instance
                instance = None
                inputs = [bit for pin, bits in pins if pin not in outputs[kind] for bit in bits
                          if bit is not None]
                for pin, bits in pins:
                    if pin in outputs[kind]:
                        for bit in bits:
                            if bit is not None:
                                found[module.name][module.find(bit)] = (kind, inputs)
                continue
            match = CONNECTION.match(line)
            if match:
                instance[1].append((strip_escape(match.group(1)), module.bits(match.group(2))))
    return found


def expression(module, drivers, root, depth):
    """Name a net by the cells that drive it, down to named nets."""
    name = describe(module, root, 4)[0]
    if "no RTL name" not in name:
        return name
    if depth == 0 or root not in drivers:
        return "..."
    kind, inputs = drivers[root]
    terms = sorted({expression(module, drivers, module.find(bit), depth - 1) for bit in inputs})
    return f"{kind.split('_')[0]}({', '.join(terms)})"


def resolve(modules, top):
    """Give every net root its load count, with the loads inside child modules."""
    totals = {}

    def port_loads(name):
        if name in totals:
            return totals[name]
        module = modules[name]
        counts = {}
        for bit, loads in module.loads.items():
            root = module.find(bit)
            counts[root] = counts.get(root, 0) + loads
        for kind, instance_name, pins in module.children:
            if kind not in modules:
                fail(f"module {kind} of {module.name} is not in the netlist")
            child = modules[kind]
            child_counts = port_loads(kind)
            for port, bits in pins:
                child_bits = child.name_bits(port) if port in child.ports else []
                if len(child_bits) != len(bits):
                    fail(f"port {port} of {instance_name} in {module.name} has {len(bits)} bits, "
                         f"{len(child_bits)} expected")
                for bit, child_bit in zip(bits, child_bits):
                    if bit is None:
                        continue
                    root = module.find(bit)
                    counts[root] = counts.get(root, 0) + child_counts.get(child.find(child_bit), 0)
        totals[name] = counts
        return counts

    port_loads(top)
    return totals


def describe(module, root, depth=0):
    if not hasattr(module, "members"):
        module.members = {}
        for net in set(module.parent) | set(module.loads) | set(module.drivers):
            module.members.setdefault(module.find(net), []).append(net)
    members = module.members.get(root) or [root]
    named = sorted({net for net in members if not INTERNAL.match(net.split("[")[0])},
                   key=lambda net: ("$" in net, len(net), net))
    driver = next((module.drivers[net] for net in members if net in module.drivers), None)
    inverted = next((module.inverted[net] for net in members if net in module.inverted), None)
    if named:
        name = named[0]
    elif inverted is not None and depth < 4:
        name = "!" + describe(module, module.find(inverted), depth + 1)[0]
    else:
        base = members[0].split("[")[0]
        source = module.sources.get(base, "")
        location = ", ".join(Path(part.split(":")[0]).name + ":" + part.split(":")[1].split(".")[0]
                             for part in source.split("|") if ":" in part and "yosys" not in part)
        name = f"{members[0]} (no RTL name, from {location or 'no source line'})"
    return name, driver


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top")
    parser.add_argument("--liberty", type=Path, nargs="+", required=True)
    parser.add_argument("--count", type=int, default=10)
    arguments = parser.parse_args()

    print(f"fanout: reading {len(arguments.liberty)} Liberty files")
    outputs = read_liberty(arguments.liberty)
    if not outputs:
        fail("no cell in the Liberty files")
    print(f"fanout: reading {arguments.netlist.name}")
    modules = read_netlist(arguments.netlist, outputs)
    if arguments.top not in modules:
        fail(f"top {arguments.top} is not in the netlist")
    print(f"fanout: {len(modules)} modules, adding up loads through the hierarchy")
    totals = resolve(modules, arguments.top)

    candidates = []
    for name, counts in totals.items():
        module = modules[name]
        ports = set()
        if name != arguments.top:
            for port in module.ports:
                ports.update(module.find(bit) for bit in module.name_bits(port))
        for root, loads in counts.items():
            if root in ports:
                continue
            candidates.append((loads, name, root))
    ranked = heapq.nlargest(arguments.count + 8, candidates)

    shown = []
    for loads, name, root in ranked:
        module = modules[name]
        net, driver = describe(module, root)
        if CLOCK_NAME.search(net):
            print(f"fanout: clock {module.path}.{net} has {loads:,} loads, left to clock-tree synthesis")
            continue
        shown.append((loads, name, root, net, driver))
        if len(shown) == arguments.count:
            break

    wanted = {name for loads, name, root, net, driver in shown if "no RTL name" in net}
    drivers = find_drivers(arguments.netlist, modules, outputs, wanted) if wanted else {}

    # Name a net of the top an input port only when it is one
    top = modules[arguments.top]
    top_inputs = {top.find(bit) for port, kind in top.ports.items() if kind == "input" for bit in top.name_bits(port)}

    print("| Net | Instance | Driver | Loads |")
    print("| --- | --- | --- | ---: |")
    for loads, name, root, net, driver in shown:
        module = modules[name]
        if name in drivers:
            net = expression(module, drivers[name], root, 4)
        source = driver or ("input port" if root in top_inputs else "child output")
        print(f"| `{net}` | `{module.path}` | {source.split('_')[0]} | {loads:,} |")


if __name__ == "__main__":
    main()

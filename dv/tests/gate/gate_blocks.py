"""Netlist blocks for gate-level Verilator builds"""

import concurrent.futures
import hashlib
import os
import re
import subprocess
import time
from dataclasses import dataclass, field
from pathlib import Path

MODULE_RANGE = re.compile(rb"^module\s+(\\\S+|[A-Za-z_]\w*)\s*\(.*?^endmodule\b[^\n]*\n", re.M | re.S)
INSTANCE_START = re.compile(rb"^  (\\\S+|[A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_]\w*)\s*\($", re.M)
ESCAPED_TYPE = re.compile(rb"^  \\\S+(?=\s+\\?\S+\s*\($)", re.M)
PORT_CONNECTION = re.compile(rb"^(\s+\.)(\\\S+)(?=\s*\()", re.M)
ATTRIBUTE_LINE = re.compile(rb"^\s*\(\*.*\*\)\s*\n", re.M)


@dataclass
class Module:
    name: str
    start: int
    end: int
    cells: int = 0
    instances: list = field(default_factory=list)
    body_digest: str = ""
    digest: str = ""
    children: list = field(default_factory=list)
    subtree_cells: int = 0


def scan(netlist):
    """Return the modules of a netlist by name, in file order, with their byte ranges,
    their own cell count and the types of their instances."""
    text = Path(netlist).read_bytes()
    modules = {}
    for match in MODULE_RANGE.finditer(text):
        name = match.group(1).decode()
        module = Module(name, match.start(), match.end())
        body = text[match.end(1) : match.end()]
        module.instances = [instance.group(1).decode() for instance in INSTANCE_START.finditer(body)]
        module.cells = len(module.instances)

        # Hash the text without attributes and without the netlist module types, which are renamed
        body = ESCAPED_TYPE.sub(b"  @", ATTRIBUTE_LINE.sub(b"", body))
        module.body_digest = hashlib.sha256(body).hexdigest()
        modules[name] = module
    if not modules:
        raise ValueError(f"{netlist}: no module found")
    return modules


def _walk(modules, name, seen):
    module = modules[name]
    if module.digest:
        return
    if name in seen:
        raise ValueError(f"netlist module {name} instantiates itself")
    seen.add(name)
    module.children = [child for child in module.instances if child in modules]
    module.cells -= len(module.children)
    missing = [child for child in module.instances if child.startswith("\\") and child not in modules]
    if missing:
        raise ValueError(f"netlist module {name} instantiates undefined {missing[0]}")
    for child in module.children:
        _walk(modules, child, seen)
    # Two modules are one block when their text and their children's blocks agree
    digest = hashlib.sha256(module.body_digest.encode())
    for child in module.children:
        digest.update(modules[child].digest.encode())
    module.digest = digest.hexdigest()
    module.subtree_cells = module.cells + sum(modules[child].subtree_cells for child in module.children)


def plan(modules, top):
    """Fill in the children, digests and subtree cell counts below top."""
    if top not in modules:
        raise ValueError(f"netlist has no module {top}")
    _walk(modules, top, set())
    return modules


def _plain_port(port):
    return re.sub(rb"[^A-Za-z0-9_]", b"_", port[1:])


def _plain_name(module):
    base = re.sub(r"[^A-Za-z0-9]+", "_", module.name.lstrip("\\").split("$")[0]).strip("_")
    return f"{base}_{module.digest[:10]}"


def split(netlist, modules, top, out_dir, min_block_cells):
    """Write the netlist below top as blocks, bottom-up, and return them.

    Every module of at least min_block_cells cells under it becomes a block, verilated on
    its own, and identical modules share one block. A block's file holds its module and
    the small modules under it, renamed to plain identifiers. Each returned block is a
    dict with its name, file, the blocks it instantiates and its cell count.
    """
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    text = Path(netlist).read_bytes()

    # Name each module by its digest, so that identical modules share a block and a build
    names = {name: top if name == top else _plain_name(module) for name, module in modules.items() if module.digest}

    def renamed(module):
        body = text[module.start : module.end]
        body = ATTRIBUTE_LINE.sub(b"", body)
        header_end = body.index(b"(")
        body = b"module " + names[module.name].encode() + b" " + body[header_end:]

        def rename_type(match):
            return b"  " + names[match.group(0)[2:].decode()].encode()

        body = ESCAPED_TYPE.sub(rename_type, body)

        # Give escaped ports plain names, because the library wrapper cannot declare them
        header_end = body.index(b"(")
        ports = re.findall(rb"\\\S+", body[header_end : body.index(b");")])
        if ports:
            plain = {port: _plain_port(port) for port in ports}
            taken = re.compile(rb"(?<![\w\\$.])(" + b"|".join(map(re.escape, plain.values())) + rb")(?![\w$])")
            clash = taken.search(body)
            if clash:
                raise ValueError(f"a port of {module.name} cannot be renamed to {clash.group(1).decode()}")
            escaped = re.compile(rb"(" + b"|".join(map(re.escape, ports)) + rb")(?=\s)")
            body = escaped.sub(lambda match: plain[match.group(1)], body)
        return PORT_CONNECTION.sub(lambda match: match.group(1) + _plain_port(match.group(2)), body)

    def is_block(module):
        return module.name == top or module.subtree_cells >= min_block_cells

    blocks, written = [], set()

    def collect(name, members, children):
        module = modules[name]
        members.append(module)
        for child in module.children:
            if is_block(modules[child]):
                children.append(names[child])
            else:
                collect(child, members, children)

    def visit(name):
        module = modules[name]
        for child in module.children:
            visit(child)
        if not is_block(module) or names[name] in written:
            return
        written.add(names[name])
        members, children = [], []
        collect(name, members, children)
        path = out_dir / f"{names[name]}.v"
        with open(path, "wb") as stream:
            done = set()
            for member in members:
                if names[member.name] not in done:
                    done.add(names[member.name])
                    stream.write(renamed(member))
        blocks.append(
            {
                "name": names[name],
                "file": path,
                "children": sorted(set(children)),
                "cells": sum(member.cells for member in members),
            }
        )

    visit(top)
    return blocks


def _run_block(block, work_dir, wrappers, sources, verilator_args, make_args, log):
    directory = Path(work_dir) / block["name"]
    directory.mkdir(parents=True, exist_ok=True)
    block["library"] = directory / f"lib{block['name']}.a"
    block["wrapper"] = directory / f"{block['name']}.sv"
    verilate = [
        "verilator",
        "--cc",
        "--lib-create",
        block["name"],
        "--top-module",
        block["name"],
        "-Mdir",
        str(directory),
        *verilator_args,
        str(block["file"]),
        *(str(wrappers[child]) for child in block["children"]),
        *map(str, sources),
    ]

    # Leave the Verilator runtime out of every block library, because the simulator links its own
    make = [
        "make",
        "-C",
        str(directory),
        "-f",
        f"V{block['name']}.mk",
        f"lib{block['name']}.a",
        "VK_GLOBAL_OBJS=",
        *make_args,
    ]

    # Reuse a library built by the same commands from the same sources
    inputs = [block["file"], *(wrappers[child] for child in block["children"]), *map(Path, sources)]
    digests = [f"{path} {hashlib.sha256(path.read_bytes()).hexdigest()}" for path in inputs]
    verilated = "\n".join([" ".join(verilate), *digests])
    built = "\n".join([verilated, " ".join(make)])
    verilated_file = directory / "verilated.stamp"
    built_file = directory / "built.stamp"
    if block["library"].is_file() and built_file.is_file() and built_file.read_text() == built:
        log(f"gate: block {block['name']} ({block['cells']} cells) is up to date")
        block["seconds"] = 0.0
        block["peak_kb"] = 0
        return block
    built_file.unlink(missing_ok=True)

    # Compile the C++ of an interrupted build again without verilating it again
    commands = [make]
    if not (verilated_file.is_file() and verilated_file.read_text() == verilated):
        verilated_file.unlink(missing_ok=True)
        commands.insert(0, verilate)

    peak = 0
    start = time.monotonic()
    with open(directory / "build.log", "a") as stream:
        for command in commands:
            stream.write(" ".join(command) + "\n")
            stream.flush()
            process = subprocess.Popen(command, stdout=stream, stderr=subprocess.STDOUT)
            _, status, usage = os.wait4(process.pid, 0)
            peak = max(peak, usage.ru_maxrss)
            if os.waitstatus_to_exitcode(status) != 0:
                raise RuntimeError(f"gate: block {block['name']} failed, see {directory / 'build.log'}")
            if command is verilate:
                verilated_file.write_text(verilated)
    built_file.write_text(built)
    block["seconds"] = time.monotonic() - start
    block["peak_kb"] = peak
    log(
        f"gate: block {block['name']} ({block['cells']} cells) built in {block['seconds']:.0f} s, "
        f"peak {peak / 1e6:.2f} GB"
    )
    return block


def _verilated(block, work_dir):
    return (Path(work_dir) / block["name"] / "verilated.stamp").is_file()


def _verilator_cells(block, work_dir):
    return 0 if _verilated(block, work_dir) else block["cells"]


def build(blocks, work_dir, sources, verilator_args, make_args, jobs, cells_at_once, log=print):
    """Verilate and compile every block but the last, the top, into a library, children
    first, with up to jobs builds and cells_at_once cells at a time. sources are the cell
    and macro models and control files that every block reads."""
    pending = list(blocks[:-1])
    wrappers, running = {}, {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while pending or running:
            # Start the largest ready block first, so that the last ones to finish are small.
            # Verilator needs about 21 kB a cell, so the cells in flight bound the memory.
            # A block left verilated by an interrupted build needs only its C++ compiled.
            ready = [block for block in pending if all(child in wrappers for child in block["children"])]
            ready.sort(key=lambda block: (-_verilated(block, work_dir), -block["cells"]))
            for block in ready:
                in_flight = sum(_verilator_cells(running_block, work_dir) for running_block in running.values())
                if len(running) >= jobs or (running and in_flight + _verilator_cells(block, work_dir) > cells_at_once):
                    continue
                pending.remove(block)
                future = pool.submit(_run_block, block, work_dir, wrappers, sources, verilator_args, make_args, log)
                running[future] = block
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                block = running.pop(future)
                future.result()
                wrappers[block["name"]] = block["wrapper"]
    return blocks


def _split(netlist, top, out_dir, min_block_cells):
    modules = plan(scan(netlist), top)
    blocks = split(netlist, modules, top, out_dir, min_block_cells)
    return modules[top].subtree_cells, len(modules), blocks


def prepare(
    netlist, top, work_dir, sources, verilator_args, make_args, jobs, cells_at_once, min_block_cells, log=print
):
    """Split the netlist into blocks and build their libraries. Return the top's own
    file, the wrappers of the blocks that it instantiates, and every library, parents
    before children."""
    start = time.monotonic()

    # Split in a child process, which hands its memory back before the builds start
    with concurrent.futures.ProcessPoolExecutor(max_workers=1) as pool:
        cells, count, blocks = pool.submit(_split, netlist, top, Path(work_dir) / "netlist", min_block_cells).result()
    log(
        f"gate: {top} has {cells} cells in {count} modules, "
        f"split into {len(blocks) - 1} block libraries and the top in {time.monotonic() - start:.0f} s"
    )
    build(blocks, Path(work_dir) / "blocks", sources, verilator_args, make_args, jobs, cells_at_once, log)
    built = blocks[:-1]
    largest = max(built, key=lambda block: block["peak_kb"])
    log(
        f"gate: block libraries ready after {time.monotonic() - start:.0f} s, largest build peak "
        f"{largest['peak_kb'] / 1e6:.2f} GB in {largest['name']}"
    )
    wrappers = {block["name"]: block["wrapper"] for block in built}
    top_block = blocks[-1]
    return top_block["file"], [wrappers[child] for child in top_block["children"]], [
        block["library"] for block in reversed(built)
    ]

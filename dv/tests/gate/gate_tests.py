"""Gate-level runs of synthesized netlists"""

import os
import sys
from pathlib import Path

import gate_blocks
import pmd_sim

# The test modules that run on the netlists live beside the RTL tests
for _directory in ("unit", "top"):
    sys.path.insert(0, str(Path(__file__).resolve().parents[1] / _directory))

import test_dma_read  # noqa: E402
import test_dma_write  # noqa: E402

# The netlist comes from make gate, which checks that it exists
NETLIST = os.environ.get("PMD_GATE_NETLIST", "")

# Keep the netlist build within reach: no delays, and many small C++ files at a cheap
# optimization level, because a few large ones take gcc far longer
SPLIT_ARGS = [
    "--no-timing",
    "--output-groups",
    "64",
    "--output-split",
    "5000",
    "--output-split-cfuncs",
    "5000",
]
GATE_ARGS = [*SPLIT_ARGS, "-CFLAGS", "-O1"]

# Cases that read signals inside the RTL hierarchy, which the netlist does not have
DMA_READ_PROBES = {
    "ring_fetch": "reads the ring state",
    "fault_merge": "reads the read side's internal fault valids and drives the write fault input",
    "sustained_rate": "reads the read engine's bursts in flight",
    "abort_mid_job": "reads the read engine's issue state and stream",
}


# Build the top netlists block by block: every kept module of at least BLOCK_CELLS
# cells becomes a library of its own, and the testbench build links them all. A flat
# Verilator build of the 2.4 million cell handset netlist ran out of memory at 9 GB.
# PMD_GATE_BLOCKS=1 builds the other netlists this way too.
BLOCK_CELLS = 10000
BLOCK_JOBS = int(os.environ.get("PMD_GATE_JOBS", "3"))
BLOCK_CELLS_AT_ONCE = int(os.environ.get("PMD_GATE_CELLS", "150000"))
BLOCK_ARGS = ["--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique", *SPLIT_ARGS]

# A block's wrapper passes every input to every output in one call, so a path that
# leaves a block and comes back reads as a combinational loop. The scheduler settles it,
# and the warning only says that it may take more than one pass.
BLOCK_WAIVERS = ["-Wno-UNOPTFLAT"]

# Compile the initial and settle code of a block without optimization, because it runs once
BLOCK_MAKE_ARGS = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]


def netlist_sources(top, blocks, *files):
    """Return the sources and extra Verilator options of a netlist build."""
    if not (blocks or os.environ.get("PMD_GATE_BLOCKS") == "1"):
        return ["rtl/pmd_pkg.sv", *pmd_sim.gate_sources(NETLIST), *files], GATE_ARGS
    control, _, *models = pmd_sim.gate_sources(NETLIST)
    models = [
        source
        for entry in models
        for source in (pmd_sim.read_file_list(entry)[0] if str(entry).endswith(".f") else [entry])
    ]
    top_file, wrappers, libraries = gate_blocks.prepare(
        NETLIST,
        top,
        pmd_sim.SIM_ROOT / "gate_blocks",
        [control, pmd_sim.LINT_WAIVERS, *models],
        BLOCK_ARGS + BLOCK_WAIVERS,
        BLOCK_MAKE_ARGS,
        BLOCK_JOBS,
        BLOCK_CELLS_AT_ONCE,
        BLOCK_CELLS,
        log=lambda line: print(line, flush=True),
    )
    sources = ["rtl/pmd_pkg.sv", control, top_file, *wrappers, *models, *files]
    link = ["-LDFLAGS", " ".join(["-Wl,--start-group", *map(str, libraries), "-Wl,--end-group"])]
    return sources, GATE_ARGS + BLOCK_WAIVERS + link


def test_pmd_top_hs():
    sources, build_args = netlist_sources("pmd_top_hs", True, "dv/tests/top/pmd_top_hs_tb.sv")
    pmd_sim.run(
        toplevel="pmd_top_hs_tb",
        sources=sources,
        test_module="test_top_hs",
        build_name="gate_top_hs",
        testcase="lmmse_then_kbest16",
        gate=True,
        build_args=build_args,
        extra_env={"PMD_GATE": "1"},
    )


def test_pmd_top_cpe():
    sources, build_args = netlist_sources("pmd_top_cpe", True, "dv/tests/top/pmd_top_cpe_tb.sv")
    pmd_sim.run(
        toplevel="pmd_top_cpe_tb",
        sources=sources,
        test_module="test_top_cpe",
        build_name="gate_top_cpe",
        testcase="lmmse_then_kbest16",
        gate=True,
        build_args=build_args,
        extra_env={"PMD_GATE": "1"},
    )


# Each netlist is built once and runs its cases in one simulation


def test_pmd_dma_syn_read():
    for case, reason in DMA_READ_PROBES.items():
        print(f"gate: test_dma_read {case} is not run on the netlist, because it {reason}", flush=True)
    sources, build_args = netlist_sources("pmd_dma_syn", False, "dv/tests/gate/pmd_dma_read_gate_tb.sv")
    pmd_sim.run(
        toplevel="pmd_dma_read_gate_tb",
        sources=sources,
        test_module="test_dma_read",
        build_name="gate_dma_read",
        testcase=[case for case in test_dma_read.TESTCASES if case not in DMA_READ_PROBES],
        gate=True,
        build_args=build_args,
        extra_env={"PMD_GATE": "1"},
    )


def test_pmd_dma_syn_write():
    sources, build_args = netlist_sources(
        "pmd_dma_syn", False, "dv/sva/pmd_axi_checker.sv", "dv/tests/gate/pmd_dma_write_gate_tb.sv"
    )
    pmd_sim.run(
        toplevel="pmd_dma_write_gate_tb",
        sources=sources,
        test_module="test_dma_write",
        build_name="gate_dma_write",
        testcase=test_dma_write.CASES,
        gate=True,
        build_args=build_args,
    )

"""Gate-level runs of synthesized netlists"""

import os
import sys
from pathlib import Path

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
GATE_ARGS = [
    "--no-timing",
    "--output-groups",
    "64",
    "--output-split",
    "5000",
    "--output-split-cfuncs",
    "5000",
    "-CFLAGS",
    "-O1",
]

# Cases that read signals inside the RTL hierarchy, which the netlist does not have
DMA_READ_PROBES = {
    "ring_fetch": "reads the ring state",
    "fault_merge": "reads the read side's internal fault valids and drives the write fault input",
    "sustained_rate": "reads the read engine's bursts in flight",
    "abort_mid_job": "reads the read engine's issue state and stream",
}


def netlist_sources(*files):
    return ["rtl/pmd_pkg.sv", *pmd_sim.gate_sources(NETLIST), *files]


def test_pmd_top_hs():
    pmd_sim.run(
        toplevel="pmd_top_hs_tb",
        sources=netlist_sources("dv/tests/top/pmd_top_hs_tb.sv"),
        test_module="test_top_hs",
        build_name="gate_top_hs",
        testcase="lmmse_then_kbest16",
        gate=True,
        build_args=GATE_ARGS,
    )


# Each netlist is built once and runs its cases in one simulation


def test_pmd_dma_syn_read():
    for case, reason in DMA_READ_PROBES.items():
        print(f"gate: test_dma_read {case} is not run on the netlist, because it {reason}", flush=True)
    pmd_sim.run(
        toplevel="pmd_dma_read_gate_tb",
        sources=netlist_sources("dv/tests/gate/pmd_dma_read_gate_tb.sv"),
        test_module="test_dma_read",
        build_name="gate_dma_read",
        testcase=[case for case in test_dma_read.TESTCASES if case not in DMA_READ_PROBES],
        gate=True,
        build_args=GATE_ARGS,
        extra_env={"PMD_GATE": "1"},
    )


def test_pmd_dma_syn_write():
    pmd_sim.run(
        toplevel="pmd_dma_write_gate_tb",
        sources=netlist_sources("dv/sva/pmd_axi_checker.sv", "dv/tests/gate/pmd_dma_write_gate_tb.sv"),
        test_module="test_dma_write",
        build_name="gate_dma_write",
        testcase=test_dma_write.CASES,
        gate=True,
        build_args=GATE_ARGS,
    )

"""Clock gate tests."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import pmd_sim
from pmd_reset import check_reset_held

PERIOD_NS = 10
CYCLES = 4000


class EdgeMonitor:
    """Record clk and gated clock edge times."""

    def __init__(self, dut):
        self.edges = {}
        for signal in (dut.clk, dut.gated_clk):
            for trigger in (RisingEdge, FallingEdge):
                times = self.edges.setdefault((signal._name, trigger.__name__), [])
                cocotb.start_soon(self._watch(trigger(signal), times))

    @staticmethod
    async def _watch(trigger, times):
        while True:
            await trigger
            times.append(get_sim_time(unit="ps"))

    @property
    def rising(self):
        return len(self.edges[("gated_clk", "RisingEdge")])

    def misplaced(self):
        """Return gated clock edges that do not coincide with the same clk edge."""
        wrong = []
        for trigger in ("RisingEdge", "FallingEdge"):
            clk_times = set(self.edges[("clk", trigger)])

            # Skip time zero, where the gated clock settles from its power-up value
            # before the clock starts
            gated_times = [time for time in self.edges[("gated_clk", trigger)] if time > 0]
            wrong += [(trigger, time) for time in gated_times if time not in clk_times]
        return wrong


async def _reset(dut):
    await check_reset_held(dut)
    dut.rst_n.value = 0
    dut.enable.value = 0
    dut.force_enable.value = 1
    Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False)

    # Count the reset cycles from a rising edge, because a clock that starts at 1 falls
    # at time zero, before any edge has reset the flops
    await RisingEdge(dut.clk)
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.force_enable.value = 0


@cocotb.test()
async def gate_random_enables(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    monitor = EdgeMonitor(dut)
    await _reset(dut)
    expected_count = 0
    gate_open = False
    pulses = 0

    await RisingEdge(dut.clk)
    start = monitor.rising
    for cycle in range(CYCLES):
        await ReadOnly()

        # Check the edge just taken
        gated_count = int(dut.gated_count.value)
        assert gated_count == expected_count, f"cycle {cycle}: {gated_count} gated edges, expected {expected_count}"
        if gate_open:
            captured = int(dut.captured_count.value)
            before_edge = (int(dut.source_count.value) - 1) & 0xFF
            assert captured == before_edge, f"cycle {cycle}: gated flop captured {captured}, expected {before_edge}"

        # Change the enables in either clock phase, up to twice per cycle
        offsets = sorted(rng.sample(range(1, PERIOD_NS), rng.randint(0, 2)))
        elapsed = 0
        for offset in offsets:
            await Timer(offset - elapsed, unit="ns")
            elapsed = offset
            dut.enable.value = rng.random() < 0.5
            dut.force_enable.value = rng.random() < 0.1
        await RisingEdge(dut.clk)

        # The gate follows the enables as they stood at the edge
        gate_open = bool(dut.enable.value) or bool(dut.force_enable.value)
        expected_count = (expected_count + gate_open) & 0xFF
        pulses += gate_open

        if cycle % 1000 == 999:
            dut._log.info("%d cycles, %d gated edges", cycle + 1, pulses)

    await ReadOnly()
    assert int(dut.gated_count.value) == expected_count
    misplaced = monitor.misplaced()
    assert misplaced == [], f"gated clock edges off the clk edges: {misplaced[:5]}"
    rising = monitor.rising - start
    assert rising == pulses, f"{rising} gated rising edges, expected {pulses}"
    assert 0 < pulses < CYCLES
    dut._log.info("%d cycles, %d gated edges, none misplaced", CYCLES, pulses)


@cocotb.test()
async def gate_holds_enable_through_high_phase(dut):
    monitor = EdgeMonitor(dut)
    await _reset(dut)
    await RisingEdge(dut.clk)
    start = monitor.rising

    # Raise and drop enable while clk is high, so no pulse may pass
    for _ in range(20):
        await Timer(1, unit="ns")
        dut.enable.value = 1
        await Timer(2, unit="ns")
        dut.enable.value = 0
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert monitor.rising == start, f"{monitor.rising - start} gated edges from high-phase enables"

    # Drop enable while clk is high, so the pulse already started completes
    await FallingEdge(dut.clk)
    dut.enable.value = 1
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    assert int(dut.gated_clk.value) == 1
    dut.enable.value = 0
    await Timer(2, unit="ns")
    assert int(dut.gated_clk.value) == 1, "gated clock cut short while clk high"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert monitor.rising == start + 1
    assert monitor.misplaced() == []


def test_clock_gate():
    pmd_sim.run(
        toplevel="pmd_clock_gate_tb",
        sources=["rtl/pmd_clock_gate.sv", "dv/tests/unit/pmd_clock_gate_tb.sv"],
        build_name="clock_gate",
        test_module="test_clock_gate",
    )

"""Newton-Raphson reciprocal tests."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Deposit
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import pmd_sim
from pmd_reset import check_reset_held
from pmd_model import fixed

SOURCES = [
    "rtl/pmd_pkg.sv",
    "rtl/pmd_recip.sv",
    "dv/sva/pmd_recip_checker.sv",
    "dv/sva/pmd_recip_bind.sv",
    "dv/tests/unit/pmd_recip_tb.sv",
]
TAG_W = 16
VALUE_W = fixed.RECIP_IN_W
RANDOM_VALUES = 20000


def edge_values():
    """Zero, one, every power of two and its neighbours, and the largest input."""
    values = [0, 1, 2, 3, (1 << VALUE_W) - 1, (1 << VALUE_W) - 2]
    for position in range(VALUE_W):
        power = 1 << position
        values += [power, power - 1, power + 1, (power << 1) - 1]
    return [value for value in values if 0 <= value < (1 << VALUE_W)]


def mantissa_sweep():
    """Every 16-bit normalized mantissa once, at varying exponents."""
    return [mantissa << (position % 25) for position, mantissa in enumerate(range(1 << 15, 1 << 16))]


def random_values(rng, count):
    values = []
    for _ in range(count):
        width = rng.randint(1, VALUE_W)
        values.append(rng.getrandbits(width) | (1 << (width - 1)))
    return values


class Harness:
    """Drive values with gaps, collect results, and measure the latency."""

    def __init__(self, dut):
        self.dut = dut
        self.sent = {}
        self.results = []
        self.latencies = set()
        self.spurious = 0
        self.cycle = 0

    async def reset(self):
        dut = self.dut
        await check_reset_held(dut)
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.in_value.value = 0
        dut.in_tag.value = 0
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            if int(dut.out_valid.value):
                tag = int(dut.out_tag.value)
                if tag not in self.sent:
                    self.spurious += 1
                    continue
                value, issued = self.sent.pop(tag)
                self.latencies.add(self.cycle - issued)
                self.results.append(
                    (
                        value,
                        int(dut.out_z.value),
                        int(dut.out_position.value),
                        int(dut.out_saturated.value),
                    )
                )

    async def run(self, values, rng, gap_chance):
        dut = self.dut
        for index, value in enumerate(values):
            await FallingEdge(dut.clk)
            while rng.random() < gap_chance:
                dut.in_valid.value = 0
                await FallingEdge(dut.clk)
            tag = index % (1 << TAG_W)
            dut.in_valid.value = 1
            dut.in_value.value = value
            dut.in_tag.value = tag
            self.sent[tag] = (value, self.cycle)
        await FallingEdge(dut.clk)
        dut.in_valid.value = 0
        for _ in range(40):
            await RisingEdge(dut.clk)
        assert not self.sent, f"{len(self.sent)} reciprocals never returned"
        assert not self.spurious, f"{self.spurious} results without an input"


def check_results(dut, results, what):
    mismatches = 0
    for value, z, position, saturated in results:
        expected = tuple(int(part) for part in fixed.recip(value))
        if (z, position, saturated) != expected:
            mismatches += 1
            if mismatches <= 10:
                dut._log.error(
                    "%s: recip(%d) gave (%d, %d, %d), model (%d, %d, %d)", what, value, z, position, saturated, *expected
                )
    dut._log.info("%s: %d results checked, %d mismatches", what, len(results), mismatches)
    assert results, f"{what}: no results"
    assert mismatches == 0, f"{what}: {mismatches} of {len(results)} results differ from the model"


@cocotb.test()
async def recip_edge_values(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    harness = Harness(dut)
    await harness.reset()
    values = edge_values()
    dut._log.info("driving %d edge values back to back", len(values))
    await harness.run(values, rng, gap_chance=0.0)
    check_results(dut, harness.results, "edge values")
    saturated = sum(result[3] for result in harness.results)
    assert saturated == values.count(0), f"{saturated} saturated results for {values.count(0)} zero inputs"
    assert len(harness.latencies) == 1, f"latency varies: {sorted(harness.latencies)}"
    dut._log.info("latency %d cycles, one input per cycle", harness.latencies.pop())


@cocotb.test()
async def recip_mantissa_sweep(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    harness = Harness(dut)
    await harness.reset()
    values = mantissa_sweep()
    dut._log.info("driving all %d normalized mantissas", len(values))
    await harness.run(values, rng, gap_chance=0.0)
    check_results(dut, harness.results, "mantissa sweep")
    assert len(harness.latencies) == 1, f"latency varies: {sorted(harness.latencies)}"


@cocotb.test()
async def recip_random_values(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    harness = Harness(dut)
    await harness.reset()
    values = random_values(rng, RANDOM_VALUES) + [0] * 50
    rng.shuffle(values)
    dut._log.info("driving %d random values with gaps", len(values))
    await harness.run(values, rng, gap_chance=0.3)
    check_results(dut, harness.results, "random values")
    assert len(harness.latencies) == 1, f"latency varies: {sorted(harness.latencies)}"


@cocotb.test()
async def checker_flags_spurious_result(dut):
    harness = Harness(dut)
    await harness.reset()
    for _ in range(20):
        await RisingEdge(dut.clk)

    # Inject a valid bit in the middle of the pipeline with no input behind it
    await FallingEdge(dut.clk)
    dut.u_recip.valid.value = Deposit(1 << 4)
    for _ in range(12):
        await RisingEdge(dut.clk)


def test_recip():
    pmd_sim.run(
        toplevel="pmd_recip_tb",
        sources=SOURCES,
        parameters={"TAG_W": TAG_W},
        build_name="recip",
        test_module="test_recip",
        testcase=["recip_edge_values", "recip_mantissa_sweep", "recip_random_values"],
    )


def test_recip_checker_fires(capfd):
    with pytest.raises(AssertionError, match="checker_flags_spurious_result"):
        pmd_sim.run(
            toplevel="pmd_recip_tb",
            sources=SOURCES,
            parameters={"TAG_W": TAG_W},
            build_name="recip",
            test_module="test_recip",
            testcase="checker_flags_spurious_result",
        )
    assert "Assertion failed in pmd_recip_tb.u_recip.u_recip_checker.a_no_spurious_result" in capfd.readouterr().out

"""LMMSE LLR unit tests against the fixed-point model."""

import os
import random
from collections import deque

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import pmd_sim
from pmd_reset import check_reset_held
from pmd_tags import CTX, pack_tag, unpack_tag
from pmd_words import Q_MAX, field, label_words, pack, random_labels
from pmd_model import fixed

KB_Z_W = 20
BETA_W = 17
SCALE_W = 17
SHIFT_W = 7
LI_W = 24


# The model's rsh holds a left shift of the largest product within 64 bits only
# down to -22, and its rnd takes right shifts up to 62.
SHIFT_RANGE = (-22, 62)


def random_group(rng, nt_max, modulation=None, layers=None, gray=None):
    modulation = rng.randrange(3) if modulation is None else modulation
    layers = rng.randint(1, nt_max) if layers is None else layers
    gray = rng.random() < 0.5 if gray is None else gray
    axis_label, bit_map = random_labels(rng, modulation, gray)
    beta, scale, shift = [], [], []
    for _ in range(nt_max):
        beta.append(rng.choice([0, 1, 65536, (1 << BETA_W) - 1, rng.randrange(1 << 16), rng.randrange(1 << 16)]))
        scale.append(rng.choice([0, 1, (1 << SCALE_W) - 1, rng.randrange(1 << SCALE_W)]))
        shift.append(rng.choice([SHIFT_RANGE[0], 0, SHIFT_RANGE[1], rng.randint(-10, 30), rng.randint(*SHIFT_RANGE)]))
    return {
        "modulation": modulation,
        "layers": layers,
        "axis_label": axis_label,
        "bit_map": bit_map,
        "beta": beta,
        "scale": scale,
        "shift": shift,
        "gray": gray,
    }


def random_x(rng, group, layer):
    """One axis value: at a word limit, near a scaled level, or anywhere."""
    pick = rng.random()
    if pick < 0.15:
        return rng.choice([-32768, 32767, 0, -1])
    if pick < 0.6:
        levels = fixed.pam_levels(group["modulation"])
        level = int(rng.choice(levels)) * group["beta"][layer] // 64
        return max(-32768, min(32767, level + rng.randint(-300, 300)))
    return rng.randint(-32768, 32767)


def expected_llr(group, x_re, x_im):
    layers = group["layers"]
    llr = fixed.lmmse_llr(
        np.array(x_re[:layers]),
        np.array(x_im[:layers]),
        np.array(group["beta"][:layers]),
        np.array(group["scale"][:layers]),
        np.array(group["shift"][:layers]),
        group["modulation"],
        group["axis_label"],
        group["bit_map"],
    )
    return np.asarray(llr, dtype=np.int64)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.nt_max = int(os.environ["PMD_NT_MAX"])
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.groups = {}
        self.expected = deque()
        self.checked = 0
        self.errors = 0
        self.last_accept = -1000
        self.cycle = 0

    async def start(self):
        dut = self.dut
        await check_reset_held(dut)
        for name in ("in_valid", "param_valid"):
            getattr(dut, name).value = 0
        dut.in_tag.value = 0
        dut.in_x_re.value = 0
        dut.in_x_im.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        cocotb.start_soon(self.monitor())
        await self.reset(4)

    async def reset(self, cycles):
        self.dut.rst_n.value = 0
        self.expected.clear()

        # Count the reset cycles from a rising edge, because a clock that starts at 1 falls
        # at time zero, before any edge has reset the flops
        await RisingEdge(self.dut.clk)
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def in_flight(self, ctx):
        return any(entry[0]["ctx"] == ctx for entry in self.expected)

    def drive_group(self, ctx, group):
        """Broadcast a context's parameters in this cycle."""
        dut = self.dut
        axis_word, map_word = label_words(self.rng, group["axis_label"], group["bit_map"])
        dut.param_valid.value = 1
        dut.param_ctx.value = ctx
        dut.param_beta.value = pack(group["beta"], BETA_W)
        dut.param_scale.value = pack(group["scale"], SCALE_W)
        dut.param_scale_shift.value = pack(group["shift"], SHIFT_W)
        dut.param_axis_label.value = axis_word
        dut.param_bit_map.value = map_word
        self.groups[ctx] = group

    def drive_re(self, ctx, kbest, x_re=None, x_im=None):
        dut = self.dut
        group = self.groups[ctx]
        if x_re is None:
            x_re = [random_x(self.rng, group, layer) for layer in range(self.nt_max)]
            x_im = [random_x(self.rng, group, layer) for layer in range(self.nt_max)]
        tag = {
            "ctx": ctx,
            "seq": self.rng.randrange(64),
            "re_index": self.rng.randrange(48),
            "first": self.rng.randrange(2),
            "last": self.rng.randrange(2),
            "kbest": int(kbest),
            "y_overflow": self.rng.randrange(32),
            "modulation": group["modulation"],
            "layers": group["layers"],
        }
        dut.in_valid.value = 1
        dut.in_tag.value = pack_tag(**tag)
        dut.in_x_re.value = pack(x_re, KB_Z_W)
        dut.in_x_im.value = pack(x_im, KB_Z_W)
        if not kbest:
            llr = expected_llr(group, x_re, x_im)
            self.expected.append((tag, llr, group["layers"], fixed.BITS[group["modulation"]]))
            self.last_accept = self.cycle

    def idle(self):
        self.dut.in_valid.value = 0
        self.dut.param_valid.value = 0

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.idle()

    def can_accept(self):
        return self.cycle - self.last_accept >= self.nt_max

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not dut.rst_n.value or not int(dut.out_valid.value):
                continue
            assert self.expected, "LLR output with no RE outstanding"
            tag, llr, layers, bits = self.expected.popleft()
            got_tag = unpack_tag(int(dut.out_tag.value))
            assert got_tag == tag, f"tag {got_tag}, expected {tag}"
            word = int(dut.out_llr.value)
            missing = int(dut.out_missing.value)
            assert missing == 0, f"missing flags {missing:#x}"
            for layer in range(layers):
                for bit in range(bits):
                    got = field(word, layer * Q_MAX + bit, LI_W, signed=True)
                    if got != llr[layer][bit]:
                        self.errors += 1
                        if self.errors <= 10:
                            dut._log.error(
                                "ctx %d layer %d bit %d: LLR %d, model %d", tag["ctx"], layer, bit, got, llr[layer][bit]
                            )
                    self.checked += 1

    async def drain(self):
        for _ in range(self.nt_max + 40):
            await self.step()
        assert not self.expected, f"{len(self.expected)} REs never left"

    def finish(self, name):
        self.dut._log.info("%s: %d LLRs checked, %d mismatches", name, self.checked, self.errors)
        assert self.errors == 0, f"{self.errors} LLRs differ from the model"


@cocotb.test()
async def every_modulation_and_layer_count(dut):
    bench = Bench(dut)
    await bench.start()
    for modulation in range(3):
        for layers in range(1, bench.nt_max + 1):
            for gray in (True, False):
                await bench.step()
                group = random_group(bench.rng, bench.nt_max, modulation, layers, gray)
                bench.drive_group(0, group)
                await bench.step()

                # Send word limits first, then random REs back to back
                for x in ([-32768] * bench.nt_max, [32767] * bench.nt_max, [0] * bench.nt_max):
                    bench.drive_re(0, False, x, list(reversed(x)))
                    for _ in range(bench.nt_max):
                        await bench.step()
                for _ in range(24):
                    bench.drive_re(0, False)
                    for _ in range(bench.nt_max):
                        await bench.step()
                await bench.drain()
        dut._log.info("modulation %d done, %d LLRs checked", modulation, bench.checked)
    bench.finish("every modulation and layer count")
    assert bench.checked > 0


@cocotb.test()
async def random_contexts_at_full_rate(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    for ctx in range(CTX):
        await bench.step()
        bench.drive_group(ctx, random_group(rng, bench.nt_max))
    await bench.step()

    # Mix LMMSE and K-best REs at the RE interval, rewriting idle contexts on the way
    sent = skipped = rewritten = 0
    while sent < 1500:
        driven = bench.can_accept() and rng.random() < 0.85
        if driven:
            ctx = rng.randrange(CTX)
            kbest = rng.random() < 0.25
            bench.drive_re(ctx, kbest)
            sent += not kbest
            skipped += kbest
        ctx = rng.randrange(CTX)
        if rng.random() < 0.05 and not bench.in_flight(ctx) and not driven:
            bench.drive_group(ctx, random_group(rng, bench.nt_max))
            rewritten += 1
        await bench.step()
        if driven and not kbest and sent % 500 == 0:
            dut._log.info("%d LMMSE REs sent, %d LLRs checked", sent, bench.checked)
    await bench.drain()
    dut._log.info("%d K-best REs skipped, %d contexts rewritten", skipped, rewritten)
    bench.finish("random contexts at full rate")
    assert skipped > 0 and rewritten > 0


@cocotb.test()
async def reset_in_traffic(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    for ctx in range(CTX):
        await bench.step()
        bench.drive_group(ctx, random_group(rng, bench.nt_max))
    await bench.step()

    for round_index in range(3):
        # Run traffic, then reset with REs in flight
        for _ in range(30):
            bench.drive_re(rng.randrange(CTX), False)
            for _ in range(bench.nt_max):
                await bench.step()
        dut.rst_n.value = 0
        bench.expected.clear()
        for _ in range(3):
            await FallingEdge(dut.clk)
            assert not int(dut.out_valid.value), "LLR output during reset"
        dut.rst_n.value = 1

        # The first cycle after reset takes an RE, and no stale RE comes out
        bench.last_accept = -1000
        bench.drive_re(rng.randrange(CTX), False)
        await bench.step()
        for _ in range(bench.nt_max + 20):
            await bench.step()
        assert not bench.expected, "RE sent in the first cycle after reset never left"
        dut._log.info("reset %d done, %d LLRs checked", round_index + 1, bench.checked)
    bench.finish("reset in traffic")
    assert bench.checked > 0


BUILDS = {"hs": {"NR": 4, "NT_MAX": 4}, "cpe": {"NR": 8, "NT_MAX": 8}}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_lmmse_llr(build):
    parameters = BUILDS[build]
    pmd_sim.run(
        toplevel="pmd_lmmse_llr_tb",
        sources=[
            "rtl/pmd_pkg.sv",
            "rtl/pmd_vec_if.sv",
            "rtl/pmd_grp_param_if.sv",
            "rtl/pmd_llr_if.sv",
            "rtl/pmd_ram_1r1w_tile.sv",
            "rtl/pmd_ram_1r1w.sv",
            "dv/macros/pmd_macros.f",
            "rtl/pmd_lmmse_llr.sv",
            "dv/sva/pmd_ram_checker.sv",
            "dv/sva/pmd_unit_reset.sv",
            "dv/sva/pmd_ram_1r1w_bind.sv",
            "dv/sva/pmd_lmmse_llr_checker.sv",
            "dv/sva/pmd_lmmse_llr_bind.sv",
            "dv/tests/unit/pmd_lmmse_llr_tb.sv",
        ],
        parameters=parameters,
        build_name=f"lmmse_llr_{build}",
        test_module="test_lmmse_llr",
        extra_env={"PMD_NT_MAX": str(parameters["NT_MAX"])},
    )

"""List LLR unit tests against the fixed-point model."""

import os
import random

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import pmd_sim
from pmd_reset import check_reset_held
from pmd_tags import CTX, pack_tag, unpack_tag
from pmd_words import PAM_MAX, Q_MAX, field, label_words, pack, random_labels
from pmd_model import fixed

PED_W = 20
PED_MAX = (1 << PED_W) - 1
LI_W = 24
LEVEL_W = 3
SCALE_W = 17
SHIFT_W = 7
K_FAST_MAX = 8
K_MAX = 16


# Scale shifts the model's rsh handles for every PED difference
SHIFT_RANGE = (-24, 62)


def random_group(rng, nt_max, modulation=None, layers=None):
    modulation = rng.randrange(3) if modulation is None else modulation
    layers = rng.randint(1, nt_max) if layers is None else layers
    axis_label, bit_map = random_labels(rng, modulation, rng.random() < 0.5)
    return {
        "modulation": modulation,
        "layers": layers,
        "axis_label": axis_label,
        "bit_map": bit_map,
        "scale": rng.choice([0, 1, (1 << SCALE_W) - 1, rng.randrange(1 << SCALE_W)]),
        "shift": rng.choice([SHIFT_RANGE[0], -1, 0, SHIFT_RANGE[1], rng.randint(0, 30), rng.randint(*SHIFT_RANGE)]),
    }


def random_list(rng, group, depth, slots, count):
    """A final list of count candidates spread over the slots, in no particular order."""
    levels = 1 << (fixed.BITS[group["modulation"]] // 2)
    used = 2 * group["layers"]
    style = rng.random()
    positions = sorted(rng.sample(range(slots), count)) if rng.random() < 0.3 else list(range(count))
    candidates = []
    for _ in range(count):
        if style < 0.2:
            ped = rng.choice([0, PED_MAX, 1, PED_MAX - 1])
        elif style < 0.4:
            ped = rng.randrange(4)
        else:
            ped = rng.randrange(1 << rng.randint(1, PED_W))
        path = [rng.randrange(levels) for _ in range(used)] + [rng.randrange(PAM_MAX) for _ in range(depth - used)]
        if style > 0.9 and candidates:
            path = list(candidates[0][1])
        candidates.append((ped, path))
    return dict(zip(positions, candidates))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.nt_max = int(os.environ["PMD_NT_MAX"])
        self.re_interval = int(os.environ["PMD_RE_INTERVAL"])
        self.lanes = K_FAST_MAX // self.re_interval
        self.depth = 2 * self.nt_max
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.groups = {}
        self.expected = {}
        self.timeline = {}
        self.cycle = 0
        self.next_start = 0
        self.lane_free = [0] * self.lanes
        self.last_end = 0
        self.last_slow = False
        self.count = 0
        self.seq = 0
        self.checked = 0
        self.checked_res = 0
        self.missing_seen = 0
        self.errors = 0

    async def start(self):
        dut = self.dut
        await check_reset_held(dut)
        for name in ("in_start", "in_last", "in_valid", "in_hdr_valid", "in_next_hdr_valid", "param_valid"):
            getattr(dut, name).value = 0
        dut.in_next_ctx.value = 0
        dut.in_ped.value = 0
        dut.in_path.value = 0
        dut.in_hdr_tag.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        cocotb.start_soon(self.monitor())

        # Count the reset cycles from a rising edge, because a clock that starts at 1 falls
        # at time zero, before any edge has reset the flops
        await RisingEdge(dut.clk)
        for _ in range(4):
            await self.step()
        dut.rst_n.value = 1

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()

    def drive(self):
        dut = self.dut
        dut.param_valid.value = 0
        slots = self.timeline.pop(self.cycle, {})
        start = last = valid = 0
        ped = path = 0
        header = None
        for lane, slot in slots.items():
            start |= slot["start"] << lane
            last |= slot["last"] << lane
            valid |= slot["valid"] << lane
            ped |= (slot["ped"] & PED_MAX) << (lane * PED_W)
            path |= pack(slot["path"], LEVEL_W) << (lane * self.depth * LEVEL_W)
            if slot["start"]:
                header = slot["tag"]
        dut.in_start.value = start
        dut.in_last.value = last
        dut.in_valid.value = valid
        dut.in_ped.value = ped
        dut.in_path.value = path
        dut.in_hdr_valid.value = header is not None
        dut.in_hdr_tag.value = 0 if header is None else pack_tag(**header)

        # Announce the next cycle's header, as the last K-best level does
        upcoming = [slot["tag"] for slot in self.timeline.get(self.cycle + 1, {}).values() if slot["start"]]
        dut.in_next_hdr_valid.value = bool(upcoming)
        dut.in_next_ctx.value = upcoming[0]["ctx"] if upcoming else 0

    async def load_group(self, ctx, group):
        dut = self.dut
        while any(entry["tag"]["ctx"] == ctx for entry in self.expected.values()):
            await self.step()
        axis_word, map_word = label_words(self.rng, group["axis_label"], group["bit_map"])
        dut.param_valid.value = 1
        dut.param_ctx.value = ctx
        dut.param_scale.value = group["scale"]
        dut.param_scale_shift.value = group["shift"] & ((1 << SHIFT_W) - 1)
        dut.param_axis_label.value = axis_word
        dut.param_bit_map.value = map_word
        self.groups[ctx] = group
        await self.step()

    async def send_list(self, ctx, slow, count=None, candidates=None):
        """Schedule one RE's final list under the K-best output timing rules."""
        group = self.groups[ctx]
        slots = K_MAX if slow else K_FAST_MAX
        count = self.rng.randint(1, slots) if count is None else count
        if candidates is None:
            candidates = random_list(self.rng, group, self.depth, slots, count)
        lane = self.count % self.lanes
        begin = max(self.next_start, self.lane_free[lane], self.cycle + 2)
        if self.last_slow and not slow:
            begin = max(begin, self.last_end + 1)
        while self.seq in self.expected:
            await self.step()
            begin = max(begin, self.cycle + 2)
        tag = {"ctx": ctx, "seq": self.seq, "re_index": self.rng.randrange(48), "first": self.rng.randrange(2),
               "last": self.rng.randrange(2), "kbest": 1, "y_overflow": self.rng.randrange(32),
               "modulation": group["modulation"], "layers": group["layers"]}
        for index in range(slots):
            present = index in candidates
            ped, path = candidates[index] if present else (self.rng.randrange(1 << PED_W),
                                                           [self.rng.randrange(PAM_MAX) for _ in range(self.depth)])
            self.timeline.setdefault(begin + index, {})[lane] = {
                "start": int(index == 0), "last": int(index == slots - 1), "valid": int(present), "ped": ped,
                "path": path, "tag": tag}
        used = 2 * group["layers"]
        path = np.array([candidates[i][1][:used] for i in sorted(candidates)])
        peds = np.array([candidates[i][0] for i in sorted(candidates)])
        llr, missing = fixed.list_llr(path, peds, group["scale"], group["shift"], group["modulation"],
                                      group["axis_label"], group["bit_map"])
        self.expected[self.seq] = {"tag": tag, "group": group, "llr": np.asarray(llr), "missing": np.asarray(missing)}
        interval = self.re_interval * (2 if slow else 1)
        self.next_start = begin + interval
        self.lane_free[lane] = begin + slots
        self.last_end = begin + slots - 1
        self.last_slow = slow
        self.count += 1
        self.seq = (self.seq + 1) % 64

    def error(self, message, *args):
        self.errors += 1
        if self.errors <= 12:
            self.dut._log.error(message, *args)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not dut.rst_n.value or not int(dut.out_valid.value):
                continue
            tag = unpack_tag(int(dut.out_tag.value))
            entry = self.expected.pop(tag["seq"], None)
            if entry is None:
                self.error("LLRs of unknown RE %d", tag["seq"])
                continue
            if tag != entry["tag"]:
                self.error("tag %s, expected %s", tag, entry["tag"])
            group = entry["group"]
            word = int(dut.out_llr.value)
            missing = int(dut.out_missing.value)
            for layer in range(group["layers"]):
                for b in range(fixed.BITS[group["modulation"]]):
                    got = field(word, layer * Q_MAX + b, LI_W, signed=True)
                    got_missing = (missing >> (layer * Q_MAX + b)) & 1
                    want, want_missing = int(entry["llr"][layer][b]), int(entry["missing"][layer][b])
                    if got != want or got_missing != want_missing:
                        self.error("RE %d layer %d bit %d: LLR %d missing %d, model %d missing %d", tag["seq"],
                                   layer, b, got, got_missing, want, want_missing)
                    self.checked += 1
                    self.missing_seen += want_missing
            self.checked_res += 1

    async def drain(self):
        limit = self.cycle + 200 + (max(self.timeline) - self.cycle if self.timeline else 0)
        while self.cycle < limit and (self.expected or self.timeline):
            await self.step()
        for _ in range(4):
            await self.step()
        assert not self.expected, f"{len(self.expected)} REs never left"
        assert not int(self.dut.busy.value), "busy after draining"

    def finish(self, name):
        self.dut._log.info("%s: %d REs, %d LLRs checked (%d missing), %d mismatches", name, self.checked_res,
                           self.checked, self.missing_seen, self.errors)
        assert self.errors == 0, f"{self.errors} LLRs differ from the model"
        assert self.checked > 0


@cocotb.test()
async def random_lists_at_full_rate(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    for ctx in range(CTX):
        await bench.load_group(ctx, random_group(rng, bench.nt_max))
    slow = False
    for index in range(1500):
        if index % 40 == 0:
            slow = rng.random() < 0.4
        ctx = rng.randrange(CTX)
        await bench.send_list(ctx, slow)
        while bench.timeline and max(bench.timeline) > bench.cycle + 2 * K_MAX:
            await bench.step()
        if index % 500 == 499:
            dut._log.info("%d lists sent, %d LLRs checked", index + 1, bench.checked)
    await bench.drain()
    bench.finish("random lists at full rate")


@cocotb.test()
async def every_modulation_and_layer_count(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    for modulation in range(3):
        for layers in range(1, bench.nt_max + 1):
            await bench.drain()
            group = random_group(rng, bench.nt_max, modulation, layers)
            await bench.load_group(0, group)
            for count in (1, 2, K_FAST_MAX, K_FAST_MAX + 1, K_MAX):
                slow = count > K_FAST_MAX
                await bench.send_list(0, slow, count)
                await bench.send_list(0, slow, count)
    await bench.drain()
    bench.finish("every modulation and layer count")
    assert bench.missing_seen > 0


@cocotb.test()
async def reset_in_traffic(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    for ctx in range(CTX):
        await bench.load_group(ctx, random_group(rng, bench.nt_max))
    for round_index in range(3):
        for _ in range(30):
            await bench.send_list(rng.randrange(CTX), False)
        for _ in range(rng.randint(5, 40)):
            await bench.step()
        dut.rst_n.value = 0
        bench.expected.clear()
        bench.timeline.clear()
        for _ in range(3):
            await bench.step()
            assert not int(dut.out_valid.value), "LLR output during reset"
        dut.rst_n.value = 1
        bench.next_start = 0
        bench.lane_free = [0] * bench.lanes
        bench.last_slow = False

        # A list that starts in the first cycle after reset
        bench.timeline.clear()
        await bench.send_list(rng.randrange(CTX), False)
        await bench.drain()
        dut._log.info("reset %d done, %d REs checked", round_index + 1, bench.checked_res)
    bench.finish("reset in traffic")


BUILDS = {"hs": {"NR": 4, "NT_MAX": 4, "RE_INTERVAL": 4}, "cpe": {"NR": 8, "NT_MAX": 8, "RE_INTERVAL": 8}}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_list_llr(build):
    parameters = BUILDS[build]
    pmd_sim.run(
        toplevel="pmd_list_llr_tb",
        sources=[
            "rtl/pmd_pkg.sv",
            "rtl/pmd_grp_param_if.sv",
            "rtl/pmd_llr_if.sv",
            "rtl/pmd_kbest_list_if.sv",
            "rtl/pmd_ram_1r1w_tile.sv",
            "rtl/pmd_ram_1r1w.sv",
            "dv/macros/pmd_macros.f",
            "rtl/pmd_list_llr.sv",
            "dv/sva/pmd_ram_checker.sv",
            "dv/sva/pmd_unit_reset.sv",
            "dv/sva/pmd_ram_1r1w_bind.sv",
            "dv/sva/pmd_list_llr_checker.sv",
            "dv/sva/pmd_list_llr_bind.sv",
            "dv/tests/unit/pmd_list_llr_tb.sv",
        ],
        parameters=parameters,
        build_name=f"list_llr_{build}",
        test_module="test_list_llr",
        extra_env={"PMD_NT_MAX": str(parameters["NT_MAX"]), "PMD_RE_INTERVAL": str(parameters["RE_INTERVAL"])},
    )

"""K-best search and list LLR tests against the fixed-point model."""

import os
import random
from collections import defaultdict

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
KB_R_W = 16
PED_W = 20
LI_W = 24
LEVEL_W = 3
ROB_W = 6
SCALE_W = 17
SHIFT_W = 7
K_FAST_MAX = 8


# The group path gives PED shifts of 0 to 16, because sigma_e stays below 2^20
PED_SHIFT_MAX = 16

# Scale shifts the model's rsh handles for every PED difference
SHIFT_RANGE = (-24, 62)


def synthetic_group(rng, nt_max, modulation, layers, k, kind="random", zero_layer=None):
    """Tree matrix, PED shift and LLR scale drawn directly, at word limits or all zero.

    The matrix is upper triangular with a real, non-negative diagonal, as the QRD gives it.
    """
    size = (layers, layers)
    if kind == "zero":
        r_re = np.zeros(size, dtype=np.int64)
        r_im = np.zeros(size, dtype=np.int64)
    elif kind == "extreme":
        r_re = np.array([[rng.choice([-32768, 32767, 0, -1]) for _ in range(layers)] for _ in range(layers)])
        r_im = np.array([[rng.choice([-32768, 32767, 0, 1]) for _ in range(layers)] for _ in range(layers)])
        for j in range(layers):
            r_re[j][j] = rng.choice([0, 1, 32767, rng.randrange(1 << 15)])
            r_im[j][j] = 0
    else:
        magnitude = 1 << rng.randint(4, 15)
        r_re = np.array([[rng.randrange(-magnitude, magnitude) for _ in range(layers)] for _ in range(layers)])
        r_im = np.array([[rng.randrange(-magnitude, magnitude) for _ in range(layers)] for _ in range(layers)])
        for j in range(layers):
            r_re[j][j] = rng.randrange(magnitude)
            r_im[j][j] = 0
    r_re = np.triu(r_re)
    r_im = np.triu(r_im)
    gray = rng.random() < 0.5
    axis_label, bit_map = random_labels(rng, modulation, gray)
    perm = rng.sample(range(layers), layers) + list(range(layers, nt_max))
    if zero_layer is None:
        zero_layer = [False] * nt_max
    return {
        "kind": kind,
        "modulation": modulation,
        "layers": layers,
        "k": k,
        "r_re": r_re,
        "r_im": r_im,
        "ped_shift": 0 if kind == "zero" else rng.choice([0, PED_SHIFT_MAX, rng.randint(0, PED_SHIFT_MAX)]),
        "scale": rng.choice([0, 1, (1 << SCALE_W) - 1, rng.randrange(1 << SCALE_W)]),
        "scale_shift": rng.choice([SHIFT_RANGE[0], 0, SHIFT_RANGE[1], rng.randint(0, 30), rng.randint(*SHIFT_RANGE)]),
        "axis_label": axis_label,
        "bit_map": bit_map,
        "perm": perm,
        "zero_layer": list(zero_layer),
        "channel": None,
    }


def channel_group(rng, nr, nt_max, modulation, layers, k, snr_db=None):
    """Group parameters from a random channel through the model's group path."""
    snr_db = rng.uniform(0, 30) if snr_db is None else snr_db
    gain = rng.choice([2000, 8000, 20000])
    h = (np.array([[rng.gauss(0, 1) for _ in range(layers)] for _ in range(nr)]) +
         1j * np.array([[rng.gauss(0, 1) for _ in range(layers)] for _ in range(nr)])) * gain / np.sqrt(2)
    h_re = np.clip(np.round(h.real), -32768, 32767).astype(np.int64)
    h_im = np.clip(np.round(h.imag), -32768, 32767).astype(np.int64)
    noise = gain * np.sqrt(layers) * 10 ** (-snr_db / 20)
    sigma = int(min((1 << 20) - 1, round(noise * 16)))
    norm = fixed.normalize(h_re, h_im, sigma, modulation)
    qrd = fixed.qrd(norm["hc_re"], norm["hc_im"], norm["sigma_e"], layers, nr)
    params = fixed.rinv(qrd, norm["sigma_e"], modulation, True, nr)
    axis_label, bit_map = random_labels(rng, modulation, rng.random() < 0.7)
    return {
        "kind": "channel",
        "modulation": modulation,
        "layers": layers,
        "k": k,
        "r_re": np.asarray(params["kb_r_re"]),
        "r_im": np.asarray(params["kb_r_im"]),
        "ped_shift": int(params["ped_shift"]),
        "scale": int(np.asarray(params["scale"]).reshape(-1)[0]),
        "scale_shift": int(np.asarray(params["scale_shift"]).reshape(-1)[0]),
        "axis_label": axis_label,
        "bit_map": bit_map,
        "perm": [int(p) for p in np.asarray(qrd["perm"])[:layers]] + list(range(layers, nt_max)),
        "zero_layer": [bool(z) for z in np.asarray(norm["zero_layer"])] + [False] * (nt_max - layers),
        "channel": {"h_re": h_re, "h_im": h_im, "e": norm["e"], "f_re": params["f_re"], "f_im": params["f_im"],
                    "noise": noise},
    }


def random_z(rng, group):
    """One RE's K-best z: from the group's channel, near a lattice point, or at a word limit."""
    layers = group["layers"]
    channel = group["channel"]
    if channel is not None and rng.random() < 0.8:
        modulation = group["modulation"]
        levels = fixed.pam_levels(modulation)
        nr = channel["h_re"].shape[0]
        x = np.array([rng.choice(levels) + 1j * rng.choice(levels) for _ in range(layers)])
        x = x / np.sqrt(fixed.ENERGY[modulation])
        noise = np.array([rng.gauss(0, 1) + 1j * rng.gauss(0, 1) for _ in range(nr)]) * channel["noise"] / np.sqrt(2)
        y = (channel["h_re"] + 1j * channel["h_im"]) @ x + noise
        y_re = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
        y_im = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
        yq_re, yq_im, _ = fixed.scale_y(y_re, y_im, channel["e"], modulation, 21 if nr == 4 else 22)
        z_re, z_im = fixed.mve(channel["f_re"], channel["f_im"], yq_re, yq_im, fixed.KBEST_MVE_SHIFT, True)
        return [int(v) for v in z_re], [int(v) for v in z_im]
    limit = 1 << (KB_Z_W - 1)
    if group["kind"] == "zero" or rng.random() < 0.1:
        choice = rng.choice([[0] * layers, [-limit] * layers, [limit - 1] * layers])
        return list(choice), list(reversed(choice))
    scale = 1 << rng.randint(2, KB_Z_W - 1)
    return ([rng.randrange(-scale, scale) for _ in range(layers)],
            [rng.randrange(-scale, scale) for _ in range(layers)])


def model_re(group, z_re, z_im):
    """Survivors of every level and the LLRs of one RE."""
    layers = group["layers"]
    sorted_zero = [group["zero_layer"][group["perm"][j]] for j in range(layers)]
    search = fixed.kbest(group["r_re"], group["r_im"], np.array(z_re), np.array(z_im), group["modulation"],
                         group["k"], group["ped_shift"], sorted_zero)
    llr, missing = fixed.list_llr(search["path"], search["ped"], group["scale"], group["scale_shift"],
                                  group["modulation"], group["axis_label"], group["bit_map"])
    levels = {}
    for record in search["levels"]:
        levels[record["coordinate"]] = (np.asarray(record["ped"]), np.asarray(record["path"]), record["sorted"])
    return levels, np.asarray(llr), np.asarray(missing)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.nt_max = int(os.environ["PMD_NT_MAX"])
        self.nr = self.nt_max
        self.re_interval = int(os.environ["PMD_RE_INTERVAL"])
        self.lanes = K_FAST_MAX // self.re_interval
        self.depth = 2 * self.nt_max
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.groups = {}
        self.expected = {}
        self.cycle = 0
        self.seq = 0
        self.last_accept = -1000
        self.last_slow = False
        self.gated_edges = 0
        self.checked_llrs = 0
        self.checked_levels = 0
        self.checked_res = 0
        self.errors = 0
        self.slots = defaultdict(dict)
        self.header_time = defaultdict(dict)
        self.latency = {False: set(), True: set()}
        self.level_latency = {False: set(), True: set()}
        self.out_times = []
        self.sorted_levels = 0
        self.skipped_levels = 0

    async def start(self):
        dut = self.dut
        await check_reset_held(dut)
        for name in ("in_valid", "info_valid", "param_valid", "group_take", "clk_force"):
            getattr(dut, name).value = 0
        dut.in_tag.value = 0
        dut.in_x_re.value = 0
        dut.in_x_im.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.count_gated())
        await self.reset(4)

    async def reset(self, cycles):
        self.dut.rst_n.value = 0
        self.expected.clear()
        self.slots.clear()
        self.header_time.clear()

        # Count the reset cycles from a rising edge, because a clock that starts at 1 falls
        # at time zero, before any edge has reset the flops
        await RisingEdge(self.dut.clk)
        for _ in range(cycles):
            await self.step()
        self.dut.rst_n.value = 1
        self.last_accept = -1000
        self.last_slow = False

    async def count_gated(self):
        while True:
            await RisingEdge(self.dut.gated_clk)
            self.gated_edges += 1

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.dut.in_valid.value = 0
        self.dut.info_valid.value = 0
        self.dut.param_valid.value = 0
        self.dut.group_take.value = 0

    def in_flight(self, ctx):
        return any(entry["tag"]["ctx"] == ctx for entry in self.expected.values())

    async def load_group(self, ctx, group, take=True):
        """Broadcast the context's information, then its parameters two cycles later.

        The group enters the R inversion with the information broadcast, ahead of its
        parameters, so that the gate is open when they arrive.
        """
        dut = self.dut
        while self.in_flight(ctx):
            await self.step()
        layer_w = max(1, (self.nt_max - 1).bit_length())
        dut.info_valid.value = 1
        dut.group_take.value = int(take)
        dut.info_ctx.value = ctx
        dut.info_k.value = group["k"]
        dut.info_zero_layer.value = pack(group["zero_layer"][: self.nt_max], 1)
        await self.step()
        # The gate delays the information broadcast by one cycle
        await self.step()
        r_re = np.zeros((self.nt_max, self.nt_max), dtype=np.int64)
        r_im = np.zeros((self.nt_max, self.nt_max), dtype=np.int64)
        layers = group["layers"]
        r_re[:layers, :layers] = group["r_re"]
        r_im[:layers, :layers] = group["r_im"]
        # Fill the unused entries with noise, which the unit must ignore
        for row in range(self.nt_max):
            for column in range(self.nt_max):
                if row >= layers or column >= layers:
                    r_re[row][column] = self.rng.randrange(-32768, 32768)
                    r_im[row][column] = self.rng.randrange(-32768, 32768)
        axis_word, map_word = label_words(self.rng, group["axis_label"], group["bit_map"])
        dut.param_valid.value = 1
        dut.param_ctx.value = ctx
        dut.param_kb_r_re.value = pack(r_re.reshape(-1), KB_R_W)
        dut.param_kb_r_im.value = pack(r_im.reshape(-1), KB_R_W)
        dut.param_ped_shift.value = group["ped_shift"]
        dut.param_perm.value = pack(group["perm"], layer_w)
        dut.param_scale.value = group["scale"]
        dut.param_scale_shift.value = group["scale_shift"] & ((1 << SHIFT_W) - 1)
        dut.param_axis_label.value = axis_word
        dut.param_bit_map.value = map_word
        self.groups[ctx] = group
        await self.step()

    def slow(self, ctx):
        return self.groups[ctx]["k"] > K_FAST_MAX

    def ready(self, ctx):
        """Whether an RE of this context may enter now under the issue rules."""
        slow = self.slow(ctx)
        gap = self.re_interval * (2 if self.last_slow else 1)
        if self.cycle - self.last_accept < gap:
            return False
        if self.last_slow and not slow and int(self.dut.kbest_busy.value):
            return False
        return True

    async def send_re(self, ctx, z=None, lmmse_before=False):
        """Wait for the issue rules, then drive one K-best RE."""
        dut = self.dut
        group = self.groups[ctx]
        if lmmse_before:
            # An LMMSE RE passes by without touching the K-best state
            tag = pack_tag(ctx=ctx, seq=self.rng.randrange(64), kbest=0)
            dut.in_valid.value = 1
            dut.in_tag.value = tag
            await self.step()
        while not self.ready(ctx):
            await self.step()
        z_re, z_im = random_z(self.rng, group) if z is None else z
        while self.seq in self.expected:
            await self.step()
        tag = {
            "ctx": ctx,
            "seq": self.seq,
            "re_index": self.rng.randrange(48),
            "first": self.rng.randrange(2),
            "last": self.rng.randrange(2),
            "kbest": 1,
            "y_overflow": self.rng.randrange(32),
            "modulation": group["modulation"],
            "layers": group["layers"],
        }
        levels, llr, missing = model_re(group, z_re, z_im)
        self.expected[self.seq] = {
            "tag": tag,
            "group": group,
            "levels": levels,
            "llr": llr,
            "missing": missing,
            "slow": self.slow(ctx),
            "links": set(),
            # The bench registers the RE once before the tree, as the MVE does
            "accept": self.cycle + 1,
        }
        pad = self.nt_max - len(z_re)
        dut.in_valid.value = 1
        dut.in_tag.value = pack_tag(**tag)
        dut.in_x_re.value = pack(list(z_re) + [self.rng.randrange(-1000, 1000) for _ in range(pad)], KB_Z_W)
        dut.in_x_im.value = pack(list(z_im) + [self.rng.randrange(-1000, 1000) for _ in range(pad)], KB_Z_W)
        self.seq = (self.seq + 1) % 64
        self.last_accept = self.cycle
        self.last_slow = self.slow(ctx)
        await self.step()

    def error(self, message, *args):
        self.errors += 1
        if self.errors <= 12:
            self.dut._log.error(message, *args)

    def check_level(self, link, seq, slots):
        entry = self.expected.get(seq)
        if entry is None:
            self.error("level %d: survivors of unknown RE %d", link, seq)
            return
        group = entry["group"]
        entry["links"].add(link)
        valid = [slot for slot in slots if slot[0]]
        if link >= 2 * group["layers"]:
            if len(valid) != 1 or valid[0][1] != 0:
                self.error("bypassed level %d of RE %d: %s", link, seq, valid)
            self.checked_levels += 1
            return
        peds, paths, was_sorted = entry["levels"][link]
        self.sorted_levels += was_sorted
        self.skipped_levels += not was_sorted
        if len(valid) != len(peds):
            self.error("level %d of RE %d: %d survivors, model %d", link, seq, len(valid), len(peds))
            return
        if any(not slot[0] for slot in slots[: len(valid)]):
            self.error("level %d of RE %d: survivors are not the first slots", link, seq)
        for rank, (slot, ped, path) in enumerate(zip(valid, peds, paths)):
            got_path = [field(slot[2], d, LEVEL_W) for d in range(link, 2 * group["layers"])]
            want_path = [int(path[d]) for d in range(link, 2 * group["layers"])]
            if slot[1] != int(ped) or got_path != want_path:
                self.error("level %d of RE %d rank %d: PED %d path %s, model PED %d path %s (k %d, mod %d)",
                           link, seq, rank, slot[1], got_path, int(ped), want_path, group["k"],
                           group["modulation"])
        self.checked_levels += 1

    def check_llr(self):
        dut = self.dut
        tag = unpack_tag(int(dut.out_tag.value))
        entry = self.expected.pop(tag["seq"], None)
        if entry is None:
            self.error("LLRs of unknown RE %d", tag["seq"])
            return
        if tag != entry["tag"]:
            self.error("tag %s, expected %s", tag, entry["tag"])

        # Every level, the bypassed ones too, must have passed its list on before the LLRs
        unseen = sorted(set(range(self.depth)) - entry["links"])
        if unseen:
            self.error("RE %d left with no survivor list seen at levels %s", tag["seq"], unseen)
        group = entry["group"]
        word = int(dut.out_llr.value)
        missing = int(dut.out_missing.value)
        bits = fixed.BITS[group["modulation"]]
        for layer in range(group["layers"]):
            for b in range(bits):
                got = field(word, layer * Q_MAX + b, LI_W, signed=True)
                got_missing = (missing >> (layer * Q_MAX + b)) & 1
                want = int(entry["llr"][layer][b])
                want_missing = int(entry["missing"][layer][b])
                if got != want or got_missing != want_missing:
                    self.error("RE %d layer %d bit %d: LLR %d missing %d, model %d missing %d", tag["seq"], layer,
                               b, got, got_missing, want, want_missing)
                self.checked_llrs += 1
        self.latency[entry["slow"]].add(self.cycle_at_edge - entry["accept"])
        self.out_times.append(self.cycle_at_edge)
        self.checked_res += 1

    async def monitor(self):
        dut = self.dut
        lanes = self.lanes
        path_w = self.depth * LEVEL_W
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle_at_edge = self.cycle
            if not dut.rst_n.value:
                continue
            headers = int(dut.link_hdr_valid.value)
            starts = int(dut.link_start.value)
            lasts = int(dut.link_last.value)
            if headers:
                seqs = int(dut.link_seq.value)
                slows = int(dut.link_slow.value)
                for link in range(self.depth + 1):
                    if headers >> link & 1:
                        seq = field(seqs, link, ROB_W)
                        self.header_time[seq][link] = self.cycle
                        if link < self.depth and link + 1 in self.header_time[seq]:
                            slow = bool(slows >> link & 1)
                            self.level_latency[slow].add(self.cycle - self.header_time[seq][link + 1])
            if starts or self.slots:
                valids = int(dut.link_valid.value)
                peds = int(dut.link_ped.value)
                paths = int(dut.link_path.value)
                seqs = int(dut.link_seq.value)
                for link in range(self.depth):
                    for lane in range(lanes):
                        index = link * lanes + lane
                        key = (link, lane)
                        if starts >> index & 1:
                            self.slots[key] = {"seq": field(seqs, link, ROB_W), "list": []}
                        record = self.slots.get(key)
                        if record is None:
                            continue
                        record["list"].append(
                            (valids >> index & 1, field(peds, index, PED_W), field(paths, index, path_w)))
                        if lasts >> index & 1:
                            self.check_level(link, record["seq"], record["list"])
                            del self.slots[key]
            if int(dut.out_valid.value):
                self.check_llr()

    async def drain(self, limit=3000):
        for _ in range(limit):
            if not self.expected:
                break
            await self.step()
        for _ in range(8):
            await self.step()
        assert not self.expected, f"{len(self.expected)} REs never left: {sorted(self.expected)[:8]}"
        assert not self.slots, f"survivor lists never closed at (level, lane) {sorted(self.slots)[:8]}"
        assert not int(self.dut.kbest_busy.value) and not int(self.dut.list_busy.value), "busy after draining"

    def finish(self, name):
        self.dut._log.info(
            "%s: %d REs, %d level lists (%d sorted, %d skipped), %d LLRs checked, %d mismatches", name,
            self.checked_res, self.checked_levels, self.sorted_levels, self.skipped_levels, self.checked_llrs,
            self.errors)
        for slow in (False, True):
            if self.level_latency[slow]:
                self.dut._log.info("%s class: level latency %s cycles, RE to LLR %s cycles",
                                   "K 9 to 16" if slow else "K 1 to 8", sorted(self.level_latency[slow]),
                                   sorted(self.latency[slow]))
        assert self.errors == 0, f"{self.errors} mismatches against the model"
        assert self.checked_res > 0 and self.checked_llrs > 0
        for slow in (False, True):
            assert len(self.level_latency[slow]) <= 1, f"level latency varies: {self.level_latency[slow]}"
            assert len(self.latency[slow]) <= 1, f"RE latency varies: {self.latency[slow]}"


def k_values():
    return (1, 2, 8, 9, 16)


@cocotb.test()
async def every_k_modulation_and_layer_count(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ctx = 0
    for modulation in range(3):
        for layers in range(1, bench.nt_max + 1):
            for k in k_values() + (rng.randint(3, 7), rng.randint(10, 15)):
                if rng.random() < 0.5:
                    group = channel_group(rng, bench.nr, bench.nt_max, modulation, layers, k)
                else:
                    group = synthetic_group(rng, bench.nt_max, modulation, layers, k)
                await bench.load_group(ctx, group)
                for _ in range(4):
                    await bench.send_re(ctx)
                ctx = (ctx + 1) % CTX
        dut._log.info("modulation %d done, %d REs checked", modulation, bench.checked_res)
    await bench.drain()
    bench.finish("every K, modulation and layer count")
    assert bench.sorted_levels > 0 and bench.skipped_levels > 0


@cocotb.test()
async def identical_peds_across_a_level(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ctx = 0
    for modulation in range(3):
        for k in k_values() + (4,):
            layers = rng.randint(1, bench.nt_max)
            group = synthetic_group(rng, bench.nt_max, modulation, layers, k, kind="zero")
            await bench.load_group(ctx, group)
            for _ in range(3):
                await bench.send_re(ctx, ([0] * layers, [0] * layers))
            ctx = (ctx + 1) % CTX
    await bench.drain()
    bench.finish("identical PEDs")


@cocotb.test()
async def zero_energy_layers(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ctx = 0
    for round_index in range(24):
        modulation = rng.randrange(3)
        layers = rng.randint(1, bench.nt_max)
        k = rng.choice(k_values() + (rng.randint(1, 16),))
        zero = [rng.random() < 0.4 for _ in range(bench.nt_max)]
        if round_index % 6 == 0:
            zero = [True] * bench.nt_max
        group = synthetic_group(rng, bench.nt_max, modulation, layers, k, zero_layer=zero)
        await bench.load_group(ctx, group)
        for _ in range(4):
            await bench.send_re(ctx)
        ctx = (ctx + 1) % CTX
    await bench.drain()
    bench.finish("zero-energy layers")


@cocotb.test()
async def word_limits(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    ctx = 0
    for _ in range(24):
        modulation = rng.randrange(3)
        layers = rng.randint(1, bench.nt_max)
        k = rng.choice(k_values())
        group = synthetic_group(rng, bench.nt_max, modulation, layers, k, kind="extreme")
        await bench.load_group(ctx, group)
        for _ in range(4):
            await bench.send_re(ctx)
        ctx = (ctx + 1) % CTX
    await bench.drain()
    bench.finish("word limits")


@cocotb.test()
async def back_to_back_class_changes(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng

    # Load every context, then run REs at the minimum interval through group changes
    for ctx in range(CTX):
        slow = ctx >= CTX // 2
        k = rng.choice((9, 12, 16)) if slow else rng.choice((1, 2, 5, 8))
        modulation = rng.randrange(3)
        layers = rng.randint(1, bench.nt_max)
        if rng.random() < 0.5:
            group = channel_group(rng, bench.nr, bench.nt_max, modulation, layers, k)
        else:
            group = synthetic_group(rng, bench.nt_max, modulation, layers, k)
        await bench.load_group(ctx, group)
    sent = 0
    start = bench.cycle
    for round_index in range(12):
        # A fast run, a slow run, then back to fast after the drain
        for ctx in rng.sample(range(CTX // 2), CTX // 2):
            for _ in range(rng.randint(3, 12)):
                await bench.send_re(ctx, lmmse_before=rng.random() < 0.05)
                sent += 1
        for ctx in rng.sample(range(CTX // 2, CTX), 2):
            for _ in range(rng.randint(3, 8)):
                await bench.send_re(ctx)
                sent += 1
        if round_index % 4 == 3:
            for _ in range(rng.randint(20, 60)):
                await bench.step()
    await bench.drain()
    dut._log.info("%d REs in %d cycles", sent, bench.cycle - start)
    intervals = np.diff(bench.out_times)
    dut._log.info("LLR output spacing: min %d, median %d cycles", intervals.min(), int(np.median(intervals)))
    assert intervals.min() >= bench.re_interval
    bench.finish("back to back with class changes")


@cocotb.test()
async def sustained_rate(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng

    # Run a minimum-size group per class, 12 REs (CPE 24), with every layer at 64-QAM
    res = 12 if bench.nt_max == 4 else 24
    for k, ctx in ((8, 0), (16, 1)):
        group = channel_group(rng, bench.nr, bench.nt_max, 2, bench.nt_max, k)
        await bench.load_group(ctx, group)
        await bench.drain()
        first = len(bench.out_times)
        accepted = []
        for _ in range(4 * res):
            await bench.send_re(ctx)
            accepted.append(bench.last_accept)
        await bench.drain()
        outputs = bench.out_times[first:]
        issue = (accepted[-1] - accepted[0]) / (len(accepted) - 1)
        drained = (outputs[-1] - outputs[0]) / (len(outputs) - 1)
        dut._log.info("K %d: %d REs, %.2f cycles per RE in, %.2f cycles per RE out", k, len(outputs), issue, drained)
        assert issue == bench.re_interval * (2 if k > K_FAST_MAX else 1)
        assert drained == issue
    bench.finish("sustained rate")


@cocotb.test()
async def reset_in_traffic(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    for ctx in range(CTX):
        await bench.load_group(ctx, synthetic_group(rng, bench.nt_max, rng.randrange(3), rng.randint(1, bench.nt_max),
                                                    rng.choice(k_values())))
    for round_index in range(3):
        for _ in range(20):
            await bench.send_re(rng.randrange(CTX))
        dut.rst_n.value = 0
        bench.expected.clear()
        bench.slots.clear()
        for _ in range(3):
            await bench.step()
            assert not int(dut.out_valid.value), "LLR output during reset"
        dut.rst_n.value = 1
        bench.last_accept = -1000
        bench.last_slow = False

        # The contexts survive the reset, and an RE is taken in the first cycle after it
        await bench.send_re(rng.randrange(CTX))
        await bench.drain()
        dut._log.info("reset %d done, %d REs checked", round_index + 1, bench.checked_res)
    bench.finish("reset in traffic")


@cocotb.test()
async def clock_stops_when_idle(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    group = synthetic_group(rng, bench.nt_max, 1, bench.nt_max, 8)
    await bench.load_group(0, group)
    for _ in range(6):
        await bench.send_re(0)
    await bench.drain()

    # Idle: no gated edge
    for _ in range(5):
        await bench.step()
    edges = bench.gated_edges
    for _ in range(200):
        await bench.step()
    assert bench.gated_edges == edges, f"{bench.gated_edges - edges} gated edges while idle"

    # The force bit runs the clock
    dut.clk_force.value = 1
    for _ in range(50):
        await bench.step()
    dut.clk_force.value = 0
    assert bench.gated_edges - edges >= 49, "force bit did not run the clock"

    # A K-best group inside the R inversion runs it until its parameters arrive
    for _ in range(5):
        await bench.step()
    edges = bench.gated_edges
    dut.group_take.value = 1
    await bench.step()
    for _ in range(30):
        await bench.step()
    assert bench.gated_edges - edges >= 30, "a waiting group did not run the clock"
    await bench.load_group(1, synthetic_group(rng, bench.nt_max, 1, bench.nt_max, 8), take=False)
    for _ in range(5):
        await bench.step()
    edges = bench.gated_edges
    for _ in range(100):
        await bench.step()
    assert bench.gated_edges == edges, f"{bench.gated_edges - edges} gated edges after the parameters"

    # An RE arriving with the clock stopped is still taken
    for _ in range(50):
        await bench.step()
    for _ in range(6):
        await bench.send_re(0)
    await bench.drain()
    bench.finish("clock stops when idle")


BUILDS = {"hs": {"NR": 4, "NT_MAX": 4, "RE_INTERVAL": 4}, "cpe": {"NR": 8, "NT_MAX": 8, "RE_INTERVAL": 8}}

SOURCES = [
    "rtl/pmd_pkg.sv",
    "rtl/pmd_vec_if.sv",
    "rtl/pmd_grp_info_if.sv",
    "rtl/pmd_grp_param_if.sv",
    "rtl/pmd_llr_if.sv",
    "rtl/pmd_kbest_list_if.sv",
    "rtl/pmd_clock_gate.sv",
    "rtl/pmd_ram_1r1w_tile.sv",
    "rtl/pmd_ram_1r1w.sv",
    "dv/macros/pmd_macros.f",
    "rtl/pmd_kbest_gate.sv",
    "rtl/pmd_kbest_expand.sv",
    "rtl/pmd_kbest_sorter.sv",
    "rtl/pmd_kbest_level.sv",
    "rtl/pmd_kbest.sv",
    "rtl/pmd_list_llr.sv",
    "dv/sva/pmd_ram_checker.sv",
    "dv/sva/pmd_unit_reset.sv",
    "dv/sva/pmd_ram_1r1w_bind.sv",
    "dv/sva/pmd_kbest_checker.sv",
    "dv/sva/pmd_kbest_context_checker.sv",
    "dv/sva/pmd_kbest_expand_checker.sv",
    "dv/sva/pmd_kbest_sorter_checker.sv",
    "dv/sva/pmd_list_llr_checker.sv",
    "dv/sva/pmd_kbest_bind.sv",
    "dv/sva/pmd_kbest_context_bind.sv",
    "dv/sva/pmd_kbest_expand_bind.sv",
    "dv/sva/pmd_kbest_sorter_bind.sv",
    "dv/sva/pmd_list_llr_bind.sv",
    "dv/tests/unit/pmd_kbest_tb.sv",
]


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_kbest(build):
    parameters = BUILDS[build]
    pmd_sim.run(
        toplevel="pmd_kbest_tb",
        sources=SOURCES,
        parameters=parameters,
        build_name=f"kbest_{build}",
        test_module="test_kbest",
        extra_env={"PMD_NT_MAX": str(parameters["NT_MAX"]), "PMD_RE_INTERVAL": str(parameters["RE_INTERVAL"])},
    )

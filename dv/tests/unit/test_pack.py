"""Output packer tests against the fixed-point model and the LLR stream rules."""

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
from pmd_tags import CTX, pack_tag
from pmd_model import fixed

ROB_DEPTH = 64
Q_MAX = 6
LI_W = 24
LLRS_PER_BEAT = 8
STATUS_MALFORMED = 1
STATUS_BUS_ERROR = 3
LI_LIMIT = 1 << (LI_W - 1)




def pack_fields(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def beats_of(llr_bytes):
    """Split LLR bytes into 64-bit data beats, the last one padded with zeros."""
    beats = []
    for start in range(0, len(llr_bytes), LLRS_PER_BEAT):
        chunk = llr_bytes[start : start + LLRS_PER_BEAT]
        beats.append(sum((int(value) & 0xFF) << (8 * index) for index, value in enumerate(chunk)))
    return beats


class Group:
    """One group as ingest, R inversion and the detectors present it to the packer."""

    def __init__(self, rng, nt_max, number, **overrides):
        self.number = number
        self.slot = rng.randrange(4)
        self.job_id = rng.randrange(256)
        self.group_index = rng.randrange(1 << 16)
        self.job_last = rng.random() < 0.2
        self.malformed = rng.random() < 0.1
        self.layers = rng.randint(1, nt_max)
        self.modulation = rng.randrange(3)
        self.gain = rng.choice([256, 255, 1, 4095, 128, rng.randrange(1 << 12), rng.randrange(1 << 12)])
        self.clip = rng.choice([1, 127, 64, rng.randint(1, 127)])
        self.re_count = rng.choice([12, 12, 24, 36, 48])
        self.exponent = rng.randrange(16)
        self.input_sat_count = rng.choice([0, 0, 255, rng.randrange(256)])
        self.sigma_zero = rng.random() < 0.1
        self.input_sat = rng.random() < 0.1
        self.zero_layer = [int(rng.random() < 0.1) for _ in range(nt_max)]
        self.kbest = rng.random() < 0.4
        self.rank_deficient = rng.random() < 0.1
        self.recip_sat = rng.random() < 0.1
        self.missing_rate = 0.2
        self.y_overflow_rate = 0.05
        self.bus_error = False
        for name, value in overrides.items():
            setattr(self, name, value)
        # Ingest marks a group with a read error malformed as well, so it carries no REs
        if self.bus_error:
            self.malformed = True
        self.bits = fixed.BITS[self.modulation]
        perm = list(range(self.layers))
        rng.shuffle(perm)
        self.perm = perm + list(range(self.layers, nt_max))
        self.ctx = None
        self.res = [self._random_re(rng, nt_max) for _ in range(0 if self.malformed else self.re_count)]

    def _random_re(self, rng, nt_max):
        llr = [[self._random_llr(rng) for _ in range(Q_MAX)] for _ in range(nt_max)]
        missing = [[0] * Q_MAX for _ in range(nt_max)]
        if self.kbest:
            for layer in range(nt_max):
                for bit in range(Q_MAX):
                    if rng.random() < self.missing_rate:
                        missing[layer][bit] = 1
                        llr[layer][bit] = rng.choice([1, -1, 1, -1, rng.randint(1, 5000), -rng.randint(1, 5000)])
        y_overflow = rng.randrange(1, 17) if rng.random() < self.y_overflow_rate else 0
        return llr, missing, y_overflow

    def _random_llr(self, rng):
        pick = rng.random()
        if pick < 0.1:
            return rng.choice([LI_LIMIT - 1, -LI_LIMIT, 0, 1, -1])
        if pick < 0.5:
            # Near the clip after the gain
            edge = (self.clip << 12) // max(self.gain, 1)
            return max(-LI_LIMIT, min(LI_LIMIT - 1, rng.choice([edge, -edge]) + rng.randint(-40, 40)))
        if pick < 0.8:
            return rng.randint(-4000, 4000)
        return rng.randint(-LI_LIMIT, LI_LIMIT - 1)

    def expected(self, dma):
        """Data beats, status word and the status pulse fields of the group."""
        layers, bits = self.layers, self.bits
        # A packer without the DMA keeps no read-error bit, so a marked group is MALFORMED
        code = STATUS_BUS_ERROR if self.bus_error and dma else STATUS_MALFORMED
        if self.malformed:
            llr_bytes = [0] * (self.re_count * layers * bits)
            word = fixed.status_word(code, 0, self.job_id, self.group_index, 0, 0, 0)
        else:
            llr = np.array([[row[:bits] for row in re[0][:layers]] for re in self.res], dtype=np.int64)
            missing = np.array([[row[:bits] for row in re[1][:layers]] for re in self.res], dtype=bool)
            out, saturated = fixed.pack_llr(
                llr, missing, self.perm[:layers], self.zero_layer[:layers], self.gain, self.clip
            )
            llr_bytes = [int(value) for value in np.asarray(out).reshape(-1)]
            y_total = sum(re[2] for re in self.res)
            flags = (
                int(self.sigma_zero) << fixed.FLAG_BITS["sigma_zero"]
                | int(self.rank_deficient) << fixed.FLAG_BITS["rank_deficient"]
                | int(any(self.zero_layer[:layers])) << fixed.FLAG_BITS["zero_layer"]
                | int(self.input_sat) << fixed.FLAG_BITS["input_sat"]
                | int(y_total > 0) << fixed.FLAG_BITS["y_overflow"]
                | int(self.kbest) << fixed.FLAG_BITS["kbest"]
                | int(self.recip_sat) << fixed.FLAG_BITS["recip_sat"]
                | int(saturated > 0) << fixed.FLAG_BITS["llr_sat"]
            )
            word = fixed.status_word(
                fixed.STATUS_OK,
                flags,
                self.job_id,
                self.group_index,
                self.exponent,
                min(255, self.input_sat_count + y_total),
                min(4095, saturated),
            )
        beats = [(data, 0, 0) for data in beats_of(llr_bytes)] + [(word, 1, 1)]
        pulse = {
            "slot": self.slot,
            "code": code if self.malformed else fixed.STATUS_OK,
            "job_last": int(self.job_last),
            "kbest": int(self.kbest and not self.malformed),
            "re_count": self.re_count,
        }
        return beats, pulse


class Bench:
    def __init__(self, dut, lmmse_latency=24, kbest_latency=None, ready="always", interval=None, gaps=True, seed=None):
        self.dut = dut
        self.nt_max = int(os.environ["PMD_NT_MAX"])
        self.dma = os.environ["PMD_DMA"] == "1"
        self.rng = random.Random(cocotb.RANDOM_SEED if seed is None else seed)
        self.latency = (lmmse_latency, kbest_latency if kbest_latency is not None else self.rng.randint(60, 200))
        self.ready = ready
        self.interval = interval or self.nt_max
        self.gaps = gaps
        self.cycle = 0
        self.held = deque()
        self.outstanding = 0
        self.max_outstanding = 0
        self.credit_stalls = 0
        self.beats = deque()
        self.pulses = deque()
        self.groups_done = 0
        self.res_sent = 0
        self.rob_frees = 0
        self.ctx_frees = 0
        self.beats_checked = 0
        self.llrs_checked = 0
        self.stall_left = 0
        self.received = {}
        self.alloc_ctx = 0
        self.issue_count = 0
        self.groups = {}
        self.sidebands_checked = 0

    async def start(self):
        dut = self.dut
        await check_reset_held(dut)
        for name in ("lmmse_valid", "kbest_valid", "info_valid", "info_bus_error", "param_valid", "llr_tready"):
            getattr(dut, name).value = 0
        for name in ("lmmse_tag", "lmmse_llr", "lmmse_missing", "kbest_tag", "kbest_llr", "kbest_missing"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        self.monitor_task = cocotb.start_soon(self.monitor())
        await RisingEdge(dut.clk)
        for _ in range(4):
            await FallingEdge(dut.clk)
            assert not int(dut.llr_tvalid.value), "tvalid high during reset"
        dut.rst_n.value = 1

    def ready_value(self):
        if self.ready == "always":
            return 1
        if self.ready == "random":
            return int(self.rng.random() < 0.6)
        # Long stalls that fill the reorder buffer
        if self.stall_left > 0:
            self.stall_left -= 1
            return 0
        if self.rng.random() < 0.01:
            self.stall_left = self.rng.randint(50, 400)
        return 1

    async def monitor(self):
        # Sample in mid-cycle, after this cycle's tready is driven, so that a
        # beat counts when the coming rising edge takes it.
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            if int(dut.llr_tvalid.value) and int(dut.llr_tready.value):
                got = (int(dut.llr_tdata.value), int(dut.llr_tlast.value), int(dut.llr_tuser.value))
                assert self.beats, f"unexpected beat {got[0]:#018x}"
                expected, number = self.beats.popleft()
                self.received.setdefault(number, []).append(got[0])
                group = self.groups[number]
                # The sideband serves only the DMA, and is zero without it
                sideband = (int(dut.llr_slot.value), int(dut.llr_group_index.value))
                want = (group.slot, group.group_index) if self.dma else (0, 0)
                assert sideband == want, (
                    f"group {number}: beat marked slot {sideband[0]} group {sideband[1]}, "
                    f"expected slot {want[0]} group {want[1]}"
                )
                self.sidebands_checked += 1
                assert got == expected, (
                    f"group {number}: beat {got[0]:#018x} last {got[1]} user {got[2]}, "
                    f"expected {expected[0]:#018x} last {expected[1]} user {expected[2]}"
                )
                self.beats_checked += 1
                self.llrs_checked += 0 if got[2] else LLRS_PER_BEAT
            assert int(dut.status_pending.value) == 0, "packer reports a pending status"
            if int(dut.status_valid.value):
                got = {
                    "slot": int(dut.status_slot.value),
                    "code": int(dut.status_code.value),
                    "job_last": int(dut.status_job_last.value),
                    "kbest": int(dut.status_kbest.value),
                    "re_count": int(dut.status_re_count.value),
                }
                assert self.pulses, f"unexpected status pulse {got}"
                expected, number = self.pulses.popleft()
                assert got == expected, f"group {number}: status pulse {got}, expected {expected}"
                self.groups_done += 1
            if int(dut.ctx_free.value):
                self.held.popleft()
                self.ctx_frees += 1
            if int(dut.rob_free.value):
                self.outstanding -= 1
                self.rob_frees += 1
                assert self.outstanding >= 0, "more credits returned than REs issued"

    def drive_info(self, group):
        dut = self.dut
        dut.info_valid.value = 1
        dut.info_ctx.value = group.ctx
        dut.info_slot.value = group.slot
        dut.info_job_id.value = group.job_id
        dut.info_group_index.value = group.group_index
        dut.info_job_last.value = int(group.job_last)
        dut.info_malformed.value = int(group.malformed)
        dut.info_bus_error.value = int(group.bus_error)
        dut.info_layers.value = group.layers
        dut.info_modulation.value = group.modulation
        dut.info_gain.value = group.gain
        dut.info_clip.value = group.clip
        dut.info_re_count.value = group.re_count
        dut.info_exponent.value = group.exponent
        dut.info_input_sat_count.value = group.input_sat_count
        dut.info_sigma_zero.value = int(group.sigma_zero)
        dut.info_input_sat.value = int(group.input_sat)
        dut.info_zero_layer.value = pack_fields(group.zero_layer, 1)

    def drive_param(self, group):
        dut = self.dut
        dut.param_valid.value = 1
        dut.param_ctx.value = group.ctx
        dut.param_kbest.value = int(group.kbest)
        dut.param_rank_deficient.value = int(group.rank_deficient)
        dut.param_recip_sat.value = int(group.recip_sat)
        dut.param_perm.value = pack_fields(group.perm, max(1, (self.nt_max - 1).bit_length()))

    def drive_re(self, source, tag, llr, missing):
        dut = self.dut
        prefix = "kbest" if source else "lmmse"
        getattr(dut, f"{prefix}_valid").value = 1
        getattr(dut, f"{prefix}_tag").value = tag
        getattr(dut, f"{prefix}_llr").value = pack_fields([value for row in llr for value in row], LI_W)
        getattr(dut, f"{prefix}_missing").value = pack_fields([value for row in missing for value in row], 1)

    async def run(self, groups, timeout=400000, stop_at=None):
        """Allocate, parameterize and issue the groups as the upstream units would. With
        stop_at, return once the inputs of that cycle are driven, and leave the rest."""
        dut = self.dut
        rng = self.rng
        to_allocate = deque(groups)
        to_parameterize = deque()
        to_issue = deque()
        arrivals = (deque(), deque())
        next_issue = self.cycle
        re_index = 0
        for group in groups:
            self.groups[group.number] = group
            beats, pulse = group.expected(self.dma)
            self.beats.extend((beat, group.number) for beat in beats)
            self.pulses.append((pulse, group.number))

        start_cycle = self.cycle
        while self.beats or self.pulses:
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle - start_cycle < timeout, (
                f"timeout with {len(self.beats)} beats outstanding, {self.outstanding} REs in the reorder buffer"
            )
            for name in ("info_valid", "param_valid", "lmmse_valid", "kbest_valid"):
                getattr(dut, name).value = 0

            # Allocate the next context in order
            if to_allocate and len(self.held) < CTX and rng.random() < 0.5:
                group = to_allocate.popleft()
                group.ctx = self.alloc_ctx
                self.alloc_ctx = (self.alloc_ctx + 1) % CTX
                self.held.append(group.ctx)
                group.param_cycle = None
                self.drive_info(group)
                to_issue.append(group)
                if not group.malformed:
                    to_parameterize.append((group, self.cycle + rng.randint(1, 30)))

            # Make parameters ready some cycles later
            if to_parameterize and to_parameterize[0][1] <= self.cycle:
                group, _ = to_parameterize.popleft()
                group.param_cycle = self.cycle
                self.drive_param(group)

            # Issue REs in order, one per interval, within the credits
            while to_issue and to_issue[0].malformed:
                to_issue.popleft()
            if to_issue and to_issue[0].param_cycle is not None and to_issue[0].param_cycle < self.cycle:
                group = to_issue[0]
                if self.cycle >= next_issue and self.outstanding >= ROB_DEPTH:
                    self.credit_stalls += 1
                elif self.cycle >= next_issue:
                    llr, missing, y_overflow = group.res[re_index]
                    tag = pack_tag(
                        ctx=group.ctx,
                        seq=self.issue_count % ROB_DEPTH,
                        re_index=re_index,
                        first=int(re_index == 0),
                        last=int(re_index == group.re_count - 1),
                        kbest=int(group.kbest),
                        y_overflow=y_overflow,
                        modulation=group.modulation,
                        layers=group.layers,
                    )
                    source = int(group.kbest)
                    arrivals[source].append((self.cycle + self.latency[source], tag, llr, missing))
                    self.issue_count += 1
                    self.res_sent += 1
                    self.outstanding += 1
                    self.max_outstanding = max(self.max_outstanding, self.outstanding)
                    gap = rng.randint(1, 3) if self.gaps and rng.random() < 0.1 else 0
                    next_issue = self.cycle + self.interval + gap
                    re_index += 1
                    if re_index == group.re_count:
                        re_index = 0
                        to_issue.popleft()

            # Deliver detector results after each path's latency
            for source in (0, 1):
                if arrivals[source] and arrivals[source][0][0] == self.cycle:
                    _, tag, llr, missing = arrivals[source].popleft()
                    self.drive_re(source, tag, llr, missing)

            dut.llr_tready.value = self.ready_value()
            if self.cycle == stop_at:
                return

        # Nothing more may come out
        dut.llr_tready.value = 1
        for _ in range(50):
            await FallingEdge(dut.clk)
            self.cycle += 1
        assert not self.beats and not self.pulses
        assert self.outstanding == 0, f"{self.outstanding} reorder buffer credits never returned"

    def report(self, name):
        self.dut._log.info(
            "%s: %d groups, %d REs, %d beats and %d data bytes checked so far, %d credit stalls, "
            "reorder buffer peak %d, detector latencies %s",
            name,
            self.groups_done,
            self.res_sent,
            self.beats_checked,
            self.llrs_checked,
            self.credit_stalls,
            self.max_outstanding,
            self.latency,
        )


def make_groups(rng, nt_max, count, first=0, **overrides):
    return [Group(rng, nt_max, first + number, **overrides) for number in range(count)]


@cocotb.test()
async def random_groups_with_backpressure(dut):
    bench = Bench(dut)
    await bench.start()
    total = res = 0
    for ready in ("always", "random", "bursty"):
        bench.ready = ready
        groups = make_groups(bench.rng, bench.nt_max, 60, total)
        total += len(groups)
        res += sum(len(group.res) for group in groups)
        await bench.run(groups)
        bench.report(f"random groups, {ready} ready")
        assert bench.groups_done == total
        assert bench.ctx_frees == total
        assert bench.rob_frees == res


@cocotb.test()
async def detectors_overtake_in_the_reorder_buffer(dut):
    # K-best groups with a long path between LMMSE groups, so that LMMSE REs of
    # later groups are written before earlier K-best REs.
    bench = Bench(dut, lmmse_latency=20, kbest_latency=150, ready="random")
    await bench.start()
    groups = []
    for number in range(40):
        kbest = number % 3 == 0
        malformed = number % 7 == 3
        groups += make_groups(bench.rng, bench.nt_max, 1, number, kbest=kbest, malformed=malformed, re_count=12)
    await bench.run(groups)
    bench.report("detectors overtake")
    assert bench.groups_done == len(groups)


@cocotb.test()
async def missing_hypothesis_with_gain_below_one(dut):
    bench = Bench(dut, ready="random")
    await bench.start()
    groups = make_groups(
        bench.rng, bench.nt_max, 16, kbest=True, malformed=False, missing_rate=0.5, zero_layer=[0] * bench.nt_max
    )
    for group in groups:
        group.gain = bench.rng.randrange(1, 256)
    await bench.run(groups)
    bench.report("missing hypothesis, gain below one")
    assert bench.groups_done == len(groups)

    # Every missing LLR left at the clip, whatever the gain
    forced = 0
    for group in groups:
        data = bench.received[group.number]
        for index_re, (_, missing, _) in enumerate(group.res):
            for sorted_layer in range(group.layers):
                original = group.perm[sorted_layer]
                for bit in range(group.bits):
                    if missing[sorted_layer][bit]:
                        index = (index_re * group.layers + original) * group.bits + bit
                        value = (data[index // 8] >> (8 * (index % 8))) & 0xFF
                        value = value - 256 if value > 127 else value
                        assert abs(value) == group.clip, f"missing LLR left as {value}, clip {group.clip}"
                        forced += 1
    dut._log.info("%d missing LLRs at the clip", forced)
    assert forced > 0


@cocotb.test()
async def zero_layers_and_malformed_groups(dut):
    bench = Bench(dut, ready="random")
    await bench.start()
    groups = []
    for number in range(30):
        zero_layer = [int(bench.rng.random() < 0.5) for _ in range(bench.nt_max)]
        groups += make_groups(bench.rng, bench.nt_max, 1, number, zero_layer=zero_layer, malformed=number % 3 == 1)
    await bench.run(groups)
    bench.report("zero layers and malformed groups")
    assert bench.groups_done == len(groups)


@cocotb.test()
async def read_error_groups(dut):
    # Groups that ingest marked with a read error carry zero LLRs of their own
    # size and a bare BUS_ERROR status beat, between detected and malformed ones.
    bench = Bench(dut, ready="random")
    await bench.start()
    groups = []
    for number in range(30):
        kind = number % 3
        groups += make_groups(
            bench.rng, bench.nt_max, 1, number, bus_error=kind == 0, malformed=kind == 1, re_count=12 * (1 + number % 4)
        )
    await bench.run(groups)
    bench.report("read error groups")
    assert bench.groups_done == len(groups)
    dut._log.info("%d beats carried the slot and group index of their group", bench.sidebands_checked)
    assert bench.sidebands_checked == bench.beats_checked


@cocotb.test()
async def read_error_mark_ignored(dut):
    # Without the DMA the same marked groups leave as MALFORMED, and no beat
    # carries the slot or group index of its group.
    bench = Bench(dut, ready="random")
    assert not bench.dma, "this case is for a build without the DMA"
    await bench.start()
    groups = []
    for number in range(30):
        kind = number % 3
        groups += make_groups(
            bench.rng,
            bench.nt_max,
            1,
            number,
            bus_error=kind == 0,
            malformed=kind == 1,
            re_count=12 * (1 + number % 4),
            slot=1 + number % 3,
            group_index=bench.rng.randrange(1, 1 << 16),
        )
    await bench.run(groups)
    bench.report("read error mark ignored")
    assert bench.groups_done == len(groups)
    assert bench.sidebands_checked == bench.beats_checked
    marked = sum(group.bus_error for group in groups)
    dut._log.info("%d marked groups left as MALFORMED, %d beats with a zero sideband", marked,
                  bench.sidebands_checked)


@cocotb.test()
async def full_rate_at_the_largest_re(dut):
    # Every layer at 64-QAM with the minimum group: the packer must take one RE
    # per interval without holding back the credits.
    bench = Bench(dut, lmmse_latency=20, kbest_latency=20, ready="always", gaps=False)
    await bench.start()
    groups = make_groups(
        bench.rng, bench.nt_max, 40, malformed=False, kbest=False, layers=bench.nt_max, modulation=2, re_count=12
    )
    start = bench.cycle
    await bench.run(groups)
    cycles = bench.cycle - start - 50
    bench.report("full rate")
    dut._log.info("%d REs in %d cycles, %.2f cycles per RE", bench.res_sent, cycles, cycles / bench.res_sent)
    assert bench.credit_stalls == 0
    assert cycles <= bench.res_sent * bench.interval + 100


@cocotb.test()
async def reset_in_traffic(dut):
    bench = Bench(dut, ready="random")
    await bench.start()
    groups = make_groups(bench.rng, bench.nt_max, 30)
    run = cocotb.start_soon(bench.run(groups))
    for _ in range(900):
        await FallingEdge(dut.clk)
    run.cancel()
    bench.monitor_task.cancel()

    # Reset with groups in flight, then run a clean set from the first cycle
    dut.rst_n.value = 0
    for name in ("info_valid", "param_valid", "lmmse_valid", "kbest_valid"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert not int(dut.llr_tvalid.value), "tvalid high during reset"
        assert not int(dut.status_valid.value) and not int(dut.ctx_free.value) and not int(dut.rob_free.value)
    dut.rst_n.value = 1
    bench = Bench(dut, ready="random")
    bench.monitor_task = cocotb.start_soon(bench.monitor())
    groups = make_groups(bench.rng, bench.nt_max, 20)
    await bench.run(groups)
    bench.report("after reset")
    assert bench.groups_done == len(groups)


# One-cycle resets while an LMMSE group drains

RESET_OFFSETS = (-1, 0, 1, 2)
DRAIN_GROUPS = 3
DRAIN_TARGET = 1
DRAIN_RES = 24
SETTLE_RESET_CYCLES = 3
DRIVEN = ("info_valid", "param_valid", "lmmse_valid", "kbest_valid")


class DrainTrace:
    """Drain signals of every cycle of a bench's run, as the coming edge takes them. The
    names are those that the packer checker binds to."""

    def __init__(self, bench):
        self.bench = bench
        self.cycles = {}
        self.task = cocotb.start_soon(self._record())

    def sample(self):
        dut = self.bench.dut
        pack = dut.u_pack
        return {
            "decision": int(pack.u_drain.read_decision.value),
            "read": int(pack.rob_read.value),
            "ctx": int(pack.drain_ctx.value),
            "rob_free": int(dut.rob_free.value),
            "tvalid": int(dut.llr_tvalid.value),
        }

    async def _record(self):
        while True:
            await FallingEdge(self.bench.dut.clk)
            await ReadOnly()
            self.cycles[self.bench.cycle] = self.sample()


async def settled_bench(dut, seed):
    """Hold reset for a few cycles and return a new bench, on the same stimulus for a seed."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for name in DRIVEN:
        getattr(dut, name).value = 0
    for _ in range(SETTLE_RESET_CYCLES):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench = Bench(dut, lmmse_latency=24, kbest_latency=90, ready="random", seed=seed)
    bench.monitor_task = cocotb.start_soon(bench.monitor())
    return bench


def drain_groups(bench):
    return make_groups(bench.rng, bench.nt_max, DRAIN_GROUPS, kbest=False, malformed=False, re_count=DRAIN_RES)


@cocotb.test()
async def one_cycle_reset_in_drain(dut):
    # Replay one stimulus from a settled reset, and cut it with a one-cycle reset at and
    # around read decisions of an LMMSE group in the drain. The upstream inputs stay
    # active in the reset cycle, because those flops change only at its edge.
    first = Bench(dut)
    await first.start()
    first.monitor_task.cancel()
    drain_seed = cocotb.RANDOM_SEED + 1

    # Run the stimulus once in full and find the target group's read decisions
    bench = await settled_bench(dut, drain_seed)
    trace = DrainTrace(bench)
    groups = drain_groups(bench)
    await bench.run(groups)
    trace.task.cancel()
    bench.monitor_task.cancel()
    target = groups[DRAIN_TARGET]
    decisions = [
        cycle for cycle, seen in sorted(trace.cycles.items()) if seen["decision"] and seen["ctx"] == target.ctx
    ]
    assert len(decisions) == DRAIN_RES, f"{len(decisions)} read decisions for the {DRAIN_RES} REs of the group"
    anchors = (decisions[0], decisions[len(decisions) // 2], decisions[-1])
    moments = sorted({anchor + offset for anchor in anchors for offset in RESET_OFFSETS})
    dut._log.info(
        "group %d drains with read decisions in cycles %s; reset moments %s", target.number, decisions, moments
    )

    met = {"decision": 0, "read": 0, "rob_free": 0}
    for step, moment in enumerate(moments):
        # Replay up to the moment, and check that the replay matches the full run
        bench = await settled_bench(dut, drain_seed)
        replay = DrainTrace(bench)
        await bench.run(drain_groups(bench), stop_at=moment)
        assert bench.cycle == moment, f"stimulus ended in cycle {bench.cycle}, before the reset in cycle {moment}"
        dut.rst_n.value = 0
        await ReadOnly()
        replay.task.cancel()
        bench.monitor_task.cancel()
        for cycle in range(1, moment):
            assert replay.cycles[cycle] == trace.cycles[cycle], (
                f"replay for the reset in cycle {moment} differs in cycle {cycle}: "
                f"{replay.cycles[cycle]}, full run {trace.cycles[cycle]}"
            )
        at_edge = replay.sample()
        for name in met:
            met[name] += at_edge[name]
        if not bench.dma:
            assert not at_edge["tvalid"], f"tvalid high in the reset cycle {moment}"

        # Release reset and run new groups from the first cycle after it
        after = Bench(dut, ready="random", seed=cocotb.RANDOM_SEED + 2 + step)
        after.monitor_task = cocotb.start_soon(after.monitor())
        groups = make_groups(after.rng, after.nt_max, 12)
        run = cocotb.start_soon(after.run(groups))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ReadOnly()
        outputs = {
            name: int(getattr(dut, name).value) for name in ("llr_tvalid", "status_valid", "ctx_free", "rob_free")
        }
        assert not any(outputs.values()), f"first cycle after the reset in cycle {moment}: {outputs}"
        await run
        assert after.groups_done == len(groups)
        assert after.ctx_frees == len(groups)
        assert after.rob_frees == sum(len(group.res) for group in groups)
        after.monitor_task.cancel()
        dut._log.info(
            "step %d of %d: reset in cycle %d with decision %d, read %d, credit %d at its edge, then %d groups exact",
            step + 1, len(moments), moment, at_edge["decision"], at_edge["read"], at_edge["rob_free"], len(groups),
        )  # fmt: skip

    dut._log.info("reset edges that met a read decision %d, a read %d, a credit return %d", *met.values())
    assert met["decision"] and met["read"], f"the reset edges met {met}"


BUILDS = {
    "hs": {"NR": 4, "NT_MAX": 4, "DMA": 1},
    "hs_nodma": {"NR": 4, "NT_MAX": 4, "DMA": 0},
    "cpe": {"NR": 8, "NT_MAX": 8, "DMA": 1},
}
DMA_ONLY = ["read_error_groups"]
NO_DMA_ONLY = ["read_error_mark_ignored"]


def _cases(dma):
    """Every cocotb test of this file that applies to the build."""
    kind = type(random_groups_with_backpressure)
    names = [name for name, value in globals().items() if isinstance(value, kind)]
    left_out = NO_DMA_ONLY if dma else DMA_ONLY
    return [name for name in names if name not in left_out]


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_pack(build):
    parameters = BUILDS[build]
    pmd_sim.run(
        toplevel="pmd_pack_tb",
        sources=[
            "rtl/pmd_pkg.sv",
            "rtl/pmd_llr_if.sv",
            "rtl/pmd_grp_info_if.sv",
            "rtl/pmd_grp_param_if.sv",
            "rtl/pmd_axis_if.sv",
            "rtl/pmd_status_if.sv",
            "rtl/pmd_release_if.sv",
            "rtl/pmd_abort_if.sv",
            "rtl/pmd_ram_1r1w_tile.sv",
            "rtl/pmd_ram_1r1w.sv",
            "dv/macros/pmd_macros.f",
            "rtl/pmd_pack_convert.sv",
            "rtl/pmd_pack_drain.sv",
            "rtl/pmd_pack.sv",
            "dv/sva/pmd_ram_checker.sv",
            "dv/sva/pmd_unit_reset.sv",
            "dv/sva/pmd_ram_1r1w_bind.sv",
            "dv/sva/pmd_pack_checker.sv",
            "dv/sva/pmd_pack_bind.sv",
            "dv/sva/pmd_context_checker.sv",
            "dv/sva/pmd_pack_context_bind.sv",
            "dv/tests/unit/pmd_pack_tb.sv",
        ],
        parameters=parameters,
        build_name=f"pack_{build}",
        test_module="test_pack",
        testcase=_cases(parameters["DMA"]),
        extra_env={"PMD_NT_MAX": str(parameters["NT_MAX"]), "PMD_DMA": str(parameters["DMA"])},
    )

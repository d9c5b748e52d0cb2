"""Ingest and RE issue tests."""

import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import pmd_sim
from pmd_reset import check_reset_held
from pmd_model import fixed

BUILDS = {
    "handset": {"NR": 4, "NT_MAX": 4, "Y_W": 21, "RE_INTERVAL": 4, "MIN_RBS": 1, "DMA": 1},
    "handset_nodma": {"NR": 4, "NT_MAX": 4, "Y_W": 21, "RE_INTERVAL": 4, "MIN_RBS": 1, "DMA": 0},
    "cpe": {"NR": 8, "NT_MAX": 8, "Y_W": 22, "RE_INTERVAL": 8, "MIN_RBS": 2, "DMA": 1},
}
GROUP_PERIOD = {"handset": 48, "handset_nodma": 48, "cpe": 192}

SOURCES = [
    "rtl/pmd_pkg.sv",
    "rtl/pmd_axis_if.sv",
    "rtl/pmd_abort_if.sv",
    "rtl/pmd_job_if.sv",
    "rtl/pmd_flush_if.sv",
    "rtl/pmd_qrd_in_if.sv",
    "rtl/pmd_grp_info_if.sv",
    "rtl/pmd_grp_param_if.sv",
    "rtl/pmd_release_if.sv",
    "rtl/pmd_fault_if.sv",
    "rtl/pmd_re_if.sv",
    "rtl/pmd_rebuf_if.sv",
    "rtl/pmd_ram_1r1w_tile.sv",
    "rtl/pmd_ram_1r1w.sv",
    "dv/macros/pmd_macros.f",
    "rtl/pmd_ingest_skid.sv",
    "rtl/pmd_ingest_fault.sv",
    "rtl/pmd_normalize.sv",
    "rtl/pmd_ingest.sv",
    "rtl/pmd_re_issue.sv",
    "dv/sva/pmd_ram_checker.sv",
    "dv/sva/pmd_unit_reset.sv",
    "dv/sva/pmd_ram_1r1w_bind.sv",
    "dv/sva/pmd_ingest_checker.sv",
    "dv/sva/pmd_ingest_bind.sv",
    "dv/sva/pmd_context_checker.sv",
    "dv/sva/pmd_normalize_bind.sv",
    "dv/sva/pmd_re_issue_checker.sv",
    "dv/sva/pmd_re_issue_bind.sv",
    "dv/tests/unit/pmd_ingest_tb.sv",
]

CTX = 32
RE_BUF_DEPTH = 512
ROB_DEPTH = 64
SLOTS = 4
QR_W = 18
PERIOD_NS = 10
CHANNEL, RE = 0, 1
STRAY, MATCH, AHEAD = range(3)
FAULT_PKT_HEADER = 3
FAULT_PKT_LENGTH = 4
FAULT_PKT_STRAY = 5
FAULT_SIGMA_ZERO = 6
FAULT_ZERO_LAYER = 8
FAULT_INPUT_SAT = 9


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _field(word, index, width, signed=True):
    value = (word >> (index * width)) & ((1 << width) - 1)
    return _signed(value, width) if signed else value


# Traffic


@dataclass
class Job:
    job_id: int
    layers: int
    modulation: int
    k: int
    det_mode: int
    bank: int
    sigma: int
    gain: int
    clip: int
    rbs: int
    groups: int
    slot: int = 0
    placeholder: bool = False


@dataclass
class Packet:
    kind: int
    job_id: int
    group: int
    payload: list
    beats_field: int
    samples: tuple = None
    read_error: bool = False

    def beats(self):
        """Beats as (data, tlast, tuser), a read error marked on tlast only."""
        header = self.job_id | (self.group << 8) | (self.kind << 24) | (self.beats_field << 32)
        words = [header] + list(self.payload)
        last = len(words) - 1
        return [(word, index == last, self.read_error and index == last) for index, word in enumerate(words)]


def pack_samples(real, imag):
    """Two complex samples per beat, the even one in bits 31:0."""
    words = [(int(r) & 0xFFFF) | ((int(i) & 0xFFFF) << 16) for r, i in zip(real, imag)]
    return [words[2 * b] | (words[2 * b + 1] << 32) for b in range(len(words) // 2)]


class Traffic:
    """Jobs and the packets of both streams, in arrival order."""

    def __init__(self, build, rng):
        self.build = build
        self.nr = BUILDS[build]["NR"]
        self.nt_max = BUILDS[build]["NT_MAX"]
        self.min_rbs = BUILDS[build]["MIN_RBS"]
        self.dma = BUILDS[build]["DMA"] == 1
        self.rng = rng
        self.jobs = []
        self.streams = ([], [])
        self.used_ids = set()

    def job(self, **fields):
        rng = self.rng
        job_id = fields.pop("job_id", None)
        while job_id is None or job_id in self.used_ids or job_id == 99:
            job_id = rng.randrange(1, 256)
        self.used_ids.add(job_id)
        values = {
            "job_id": job_id,
            "layers": rng.randint(1, self.nt_max),
            "modulation": rng.randrange(3),
            "k": rng.randint(1, 16),
            "det_mode": rng.randrange(3),
            "bank": rng.randrange(2),
            "sigma": random_sigma(rng),
            "gain": rng.randrange(1 << 12),
            "clip": rng.randint(1, 127),
            "rbs": rng.randint(self.min_rbs, 4),
            "groups": rng.randint(1, 4),
        }
        values.update(fields)
        job = Job(**values, slot=len(self.jobs) % SLOTS)
        self.jobs.append(job)
        return job

    def channel_beats(self, job):
        return job.layers * self.nr // 2

    def re_beats(self, job):
        return 12 * job.rbs * self.nr // 2

    def group(self, job, group, channel=True, re=True, channel_style=None, re_style=None,
              channel_fault=None, re_fault=None, channel_error=False, re_error=False):
        rng = self.rng
        h_re, h_im = make_channel(rng, self.nr, job.layers, channel_style)
        y_re, y_im = make_res(rng, self.nr, 12 * job.rbs, re_style, h_re, h_im)
        if channel:
            samples_re = h_re.T.reshape(-1)
            samples_im = h_im.T.reshape(-1)
            packet = Packet(CHANNEL, job.job_id, group, pack_samples(samples_re, samples_im),
                            self.channel_beats(job), (h_re, h_im))
            packet.read_error = channel_error
            self.streams[CHANNEL].append(damage(rng, packet, channel_fault))
        if re:
            packet = Packet(RE, job.job_id, group, pack_samples(y_re.reshape(-1), y_im.reshape(-1)),
                            self.re_beats(job), (y_re, y_im))
            packet.read_error = re_error
            self.streams[RE].append(damage(rng, packet, re_fault))

    def full_job(self, job, **styles):
        for group in range(job.groups):
            self.group(job, group, **styles)

    def stray(self, kind, job_id=99, group=0, beats=3, on=None):
        payload = [self.rng.getrandbits(64) for _ in range(beats)]
        stream = kind if on is None else on
        self.streams[stream].append(Packet(kind, job_id, group, payload, beats))


def damage(rng, packet, fault):
    """Apply a length fault to a packet."""
    if fault is None:
        return packet
    if fault == "field":
        packet.beats_field = (packet.beats_field + rng.choice([-1, 1, 7])) & 0xFFFF
    elif fault == "short":
        packet.payload = packet.payload[: rng.randrange(len(packet.payload))]
    elif fault == "long":
        packet.payload = packet.payload + [rng.getrandbits(64) for _ in range(rng.randint(1, 5))]
    elif fault == "header_only":
        packet.payload = []
    elif fault == "wrong_type":
        packet.kind ^= 1
    else:
        raise ValueError(fault)
    packet.samples = None
    return packet


def random_sigma(rng):
    choice = rng.random()
    if choice < 0.1:
        return 0
    if choice < 0.2:
        return rng.randrange(1, 16)
    return rng.randrange(1, 1 << rng.randint(4, 20))


def make_channel(rng, nr, layers, style=None):
    style = style or rng.choice(["normal"] * 6 + ["full", "zero_column", "zero", "tiny"])
    shape = (nr, layers)
    np_rng = np.random.default_rng(rng.getrandbits(32))
    if style == "zero":
        return np.zeros(shape, np.int64), np.zeros(shape, np.int64)
    if style == "tiny":
        bound = 4
    else:
        bound = 1 << rng.randint(1, 15)
    h_re = np_rng.integers(-bound, bound, shape, endpoint=True).clip(-32768, 32767)
    h_im = np_rng.integers(-bound, bound, shape, endpoint=True).clip(-32768, 32767)
    if style == "full":
        for _ in range(rng.randint(1, 4)):
            part = h_re if rng.random() < 0.5 else h_im
            part[rng.randrange(nr), rng.randrange(layers)] = rng.choice([-32768, 32767])
    if style == "zero_column":
        column = rng.randrange(layers)
        h_re[:, column] = 0
        h_im[:, column] = 0
    return h_re.astype(np.int64), h_im.astype(np.int64)


def make_res(rng, nr, count, style, h_re, h_im):
    style = style or rng.choice(["normal"] * 5 + ["big", "full"])
    shape = (count, nr)
    np_rng = np.random.default_rng(rng.getrandbits(32))
    peak = max(int(np.abs(h_re).max(initial=0)), int(np.abs(h_im).max(initial=0)), 1)
    if style == "big":
        bound = 32767
    else:
        bound = min(32767, peak * rng.choice([1, 2, 4, 16]))
    y_re = np_rng.integers(-bound, bound, shape, endpoint=True)
    y_im = np_rng.integers(-bound, bound, shape, endpoint=True)
    if style == "full":
        for _ in range(rng.randint(1, 6)):
            part = y_re if rng.random() < 0.5 else y_im
            part[rng.randrange(count), rng.randrange(nr)] = rng.choice([-32768, 32767])
    return y_re.astype(np.int64), y_im.astype(np.int64)


# Expected results


@dataclass
class GroupResult:
    job: Job
    group: int
    malformed: bool
    channel: tuple = None
    res: tuple = None
    norm: dict = None
    yq: list = field(default_factory=list)
    sat_count: int = 0
    overflow: bool = False
    bus_error: bool = False


def classify(packet, kind, job, group, pending):
    """Class of a stream's head packet against the expected group."""
    if packet.kind != kind:
        return STRAY
    if packet.job_id == job.job_id:
        if packet.group == group:
            return MATCH
        return AHEAD if packet.group > group else STRAY
    return AHEAD if packet.job_id in pending else STRAY


def pending_ids(jobs, index):
    """Jobs queued behind job index that the job queue reports, placeholders left out."""
    return {job.job_id for job in jobs[index + 1 : index + SLOTS] if not job.placeholder}


def resync(traffic):
    """Groups, faults and retired slots that the matching rules give for the traffic, and the
    streams that ran out of packets while a group was expected (empty when every job ends)."""
    heads = [0, 0]
    groups, faults, retired = [], [], []
    nr = traffic.nr
    for index, job in enumerate(traffic.jobs):
        if job.placeholder:
            retired.append(job.slot)
            continue
        pending = pending_ids(traffic.jobs, index)
        lengths = (job.layers * nr // 2, 12 * job.rbs * nr // 2)
        for group in range(job.groups):
            classes = []
            for kind in (CHANNEL, RE):
                packets = traffic.streams[kind]
                while heads[kind] < len(packets):
                    packet = packets[heads[kind]]
                    if classify(packet, kind, job, group, pending) != STRAY:
                        break
                    faults.append((FAULT_PKT_STRAY, packet.job_id, packet.group))
                    heads[kind] += 1
                if heads[kind] < len(packets):
                    classes.append(classify(packets[heads[kind]], kind, job, group, pending))

            # Stop where a stream has run dry, because ingest then waits for its header. The
            # other stream has dropped its stray packets and holds its head packet.
            dry = {kind for kind in (CHANNEL, RE) if heads[kind] == len(traffic.streams[kind])}
            if dry:
                return groups, faults, retired, dry
            if AHEAD in classes:
                groups.append(GroupResult(job, group, True))
                faults.append((FAULT_PKT_HEADER, job.job_id, group))
                for kind in (CHANNEL, RE):
                    heads[kind] += classes[kind] == MATCH
                continue
            packets = [traffic.streams[kind][heads[kind]] for kind in (CHANNEL, RE)]
            good = all(
                packet.beats_field == length and len(packet.payload) == length
                for packet, length in zip(packets, lengths)
            )
            # A read error on a whole packet zeroes the group without a packet fault.
            # Ingest without the DMA has no read-error mark, so it reads the group.
            read_error = good and traffic.dma and any(packet.read_error for packet in packets)
            groups.append(GroupResult(job, group, not good or read_error, packets[0].samples,
                                      packets[1].samples, bus_error=read_error))
            if not good:
                faults.append((FAULT_PKT_LENGTH, job.job_id, group))
            heads[CHANNEL] += 1
            heads[RE] += 1
        retired.append(job.slot)
    return groups, faults, retired, set()


def arithmetic(result, build):
    """Fill a good group's expected values from the fixed-point model."""
    job = result.job
    y_w = BUILDS[build]["Y_W"]
    h_re, h_im = result.channel
    y_re, y_im = result.res
    result.norm = fixed.normalize(h_re, h_im, job.sigma, job.modulation)
    raw = result.norm["input_sat_count"] + fixed.full_scale_count(y_re) + fixed.full_scale_count(y_im)
    result.sat_count = min(255, int(raw))
    for n in range(len(y_re)):
        yq_re, yq_im, overflow = fixed.scale_y(y_re[n], y_im[n], result.norm["e"], job.modulation, y_w)
        result.yq.append(([int(v) for v in yq_re], [int(v) for v in yq_im], overflow))
        result.overflow |= overflow > 0
    return result


def expected_faults(groups, faults):
    """Every ingest fault, a group's INPUT_SAT twice when it has both kinds of saturation."""
    ingest = list(faults)
    for result in groups:
        if result.malformed:
            continue
        key = (result.job.job_id, result.group)
        if result.norm["sigma_e"] == 0:
            ingest.append((FAULT_SIGMA_ZERO, *key))
        if np.any(result.norm["zero_layer"]):
            ingest.append((FAULT_ZERO_LAYER, *key))
        if result.norm["input_sat_count"] + fixed.full_scale_count(result.res[0]) + fixed.full_scale_count(
            result.res[1]
        ):
            ingest.append((FAULT_INPUT_SAT, *key))
        if result.overflow:
            ingest.append((FAULT_INPUT_SAT, *key))
    return sorted(ingest)


# Bench


@dataclass
class Knobs:
    valid_probability: float = 0.8
    qrd_ready_probability: float = 0.7
    qrd_interval: int = 0
    param_delay: tuple = (3, 80)
    ctx_free_delay: tuple = (2, 60)
    rob_free_delay: tuple = (4, 60)
    stall_probability: float = 0.002
    stall_length: tuple = (50, 600)
    kbest_probability: float = 0.5


class StreamDriver:
    def __init__(self, dut, prefix, rng):
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.rng = rng
        self.beats = deque()
        self.valid = False
        self.fire = False
        self.accepted = 0
        self.inside = False

    def load(self, packets):
        for packet in packets:
            self.beats.extend(packet.beats())

    def clear(self):
        self.beats.clear()
        self.valid = False
        self.fire = False
        self.inside = False
        self.tvalid.value = 0
        self.tuser.value = 0

    def sample(self):
        self.fire = self.valid and int(self.tready.value) == 1

    def drive(self, probability):
        if self.fire:
            self.inside = not self.beats.popleft()[1]
            self.valid = False
            self.accepted += 1
        if not self.valid and self.beats and self.rng.random() < probability:
            self.valid = True
        self.tvalid.value = int(self.valid)
        if self.valid:
            data, last, user = self.beats[0]
            self.tdata.value = data
            self.tlast.value = int(last)
            self.tuser.value = int(user)
        else:
            self.tdata.value = self.rng.getrandbits(64)
            self.tlast.value = self.rng.getrandbits(1)
            self.tuser.value = 0


class Bench:
    """Plays the job queue, the QRD, the R inversion and the packer around the two units."""

    def __init__(self, dut, build, rng, knobs=None):
        self.dut = dut
        self.build = build
        self.params = BUILDS[build]
        self.nr = self.params["NR"]
        self.nt_max = self.params["NT_MAX"]
        self.y_w = self.params["Y_W"]
        self.rng = rng
        self.knobs = knobs or Knobs()
        self.channel = StreamDriver(dut, "ch", rng)
        self.res = StreamDriver(dut, "re", rng)
        self.cycle = 0
        self.in_reset = True
        self.reset_state()

    def reset_state(self):
        self.jobs = []
        self.next_job = 0
        self.current_job = None
        self.start_valid = False
        self.start_fire = False
        self.done_slots = []
        self.qrd_fire = False
        self.qrd_ready = False
        self.last_qrd = -(10**6)
        self.qrd_seen = []
        self.param_queue = deque()
        self.kbest_by_good = []
        self.info_seen = []
        self.allocations = deque()
        self.max_held = 0
        self.ctx_free_due = None
        self.re_seen = []
        self.rob_due = []
        self.rob_last_due = 0
        self.outstanding = 0
        self.max_outstanding = 0
        self.ingest_faults = []
        self.ingest_fault_cycles = []
        self.re_last_cycles = []
        self.stall_until = 0
        self.channel.clear()
        self.res.clear()

    def load(self, traffic):
        self.jobs = traffic.jobs
        self.channel.load(traffic.streams[CHANNEL])
        self.res.load(traffic.streams[RE])

    # Sampling, just before the rising edge

    def sample(self):
        dut = self.dut
        if self.in_reset:
            # Only the block's ports hold still in reset, and the streams are ports only
            # without the DMA. The job interface is internal.
            if not self.params["DMA"]:
                for name in ("ch_tready", "re_tready"):
                    assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
            return
        self.channel.sample()
        self.res.sample()
        if self.res.fire and self.res.beats[0][1]:
            self.re_last_cycles.append(self.cycle)
        self.start_fire = self.start_valid and int(dut.job_start_ready.value) == 1
        if int(dut.job_done_valid.value):
            self.done_slots.append(int(dut.job_done_slot.value))
        self.qrd_fire = self.qrd_ready and int(dut.qrd_valid.value) == 1
        if self.qrd_fire:
            self.capture_qrd()
        if int(dut.info_valid.value):
            self.capture_info()
        if int(dut.re_valid.value):
            self.capture_re()
        if int(dut.ingest_fault_valid.value):
            self.ingest_faults.append(
                (int(dut.ingest_fault_code.value), int(dut.ingest_fault_job_id.value),
                 int(dut.ingest_fault_group_index.value))
            )
            self.ingest_fault_cycles.append(self.cycle)

    def matrix(self, word):
        """Unpack an NR x NT_MAX matrix of QR_W-bit fields, row by row."""
        return [
            [_field(word, r * self.nt_max + l, QR_W) for l in range(self.nt_max)] for r in range(self.nr)
        ]

    def capture_qrd(self):
        dut = self.dut
        h_re = int(dut.qrd_h_re.value)
        h_im = int(dut.qrd_h_im.value)
        record = {
            "cycle": self.cycle,
            "ctx": int(dut.qrd_ctx.value),
            "job_id": int(dut.qrd_job_id.value),
            "group": int(dut.qrd_group_index.value),
            "layers": int(dut.qrd_layers.value),
            "modulation": int(dut.qrd_modulation.value),
            "det_mode": int(dut.qrd_det_mode.value),
            "bank": int(dut.qrd_bank.value),
            "sigma_zero": int(dut.qrd_sigma_zero.value),
            "sigma_e": int(dut.qrd_sigma_e.value),
            "h_re": self.matrix(h_re),
            "h_im": self.matrix(h_im),
        }
        self.qrd_seen.append(record)
        if record["det_mode"] == 2:
            kbest = 1
        elif record["det_mode"] == 1:
            kbest = 0
        else:
            kbest = int(self.rng.random() < self.knobs.kbest_probability)
        self.kbest_by_good.append(kbest)
        low, high = self.knobs.param_delay
        due = self.cycle + self.rng.randint(low, high)
        if self.param_queue:
            due = max(due, self.param_queue[-1][0] + 1)
        self.param_queue.append((due, record["ctx"], kbest))

    def capture_info(self):
        dut = self.dut
        record = {
            "cycle": self.cycle,
            "ctx": int(dut.info_ctx.value),
            "slot": int(dut.info_slot.value),
            "job_id": int(dut.info_job_id.value),
            "group": int(dut.info_group_index.value),
            "job_last": int(dut.info_job_last.value),
            "malformed": int(dut.info_malformed.value),
            "bus_error": int(dut.info_bus_error.value),
            "layers": int(dut.info_layers.value),
            "modulation": int(dut.info_modulation.value),
            "k": int(dut.info_k.value),
            "gain": int(dut.info_gain.value),
            "clip": int(dut.info_clip.value),
            "re_count": int(dut.info_re_count.value),
            "exponent": int(dut.info_exponent.value),
            "input_sat_count": int(dut.info_input_sat_count.value),
            "sigma_zero": int(dut.info_sigma_zero.value),
            "input_sat": int(dut.info_input_sat.value),
            "zero_layer": int(dut.info_zero_layer.value),
        }
        self.info_seen.append(record)
        done = self.cycle if record["malformed"] else None
        self.allocations.append({"malformed": record["malformed"], "done": done})
        self.max_held = max(self.max_held, len(self.allocations))

    def capture_re(self):
        dut = self.dut
        y_re = int(dut.re_y_re.value)
        y_im = int(dut.re_y_im.value)
        record = {
            "cycle": self.cycle,
            "ctx": int(dut.re_ctx.value),
            "seq": int(dut.re_seq.value),
            "index": int(dut.re_index.value),
            "first": int(dut.re_first.value),
            "last": int(dut.re_last.value),
            "kbest": int(dut.re_kbest.value),
            "overflow": int(dut.re_y_overflow.value),
            "y_re": [_field(y_re, r, self.y_w) for r in range(self.nr)],
            "y_im": [_field(y_im, r, self.y_w) for r in range(self.nr)],
        }
        self.re_seen.append(record)
        self.outstanding += 1
        self.max_outstanding = max(self.max_outstanding, self.outstanding)
        low, high = self.knobs.rob_free_delay
        self.rob_last_due = max(self.rob_last_due + 1, self.cycle + self.rng.randint(low, high))
        self.rob_due.append(self.rob_last_due)
        if record["last"]:
            for allocation in self.allocations:
                if not allocation["malformed"] and allocation["done"] is None:
                    allocation["done"] = self.cycle
                    break

    # Driving, just after the rising edge

    def drive(self):
        dut = self.dut
        knobs = self.knobs
        rng = self.rng
        self.channel.drive(knobs.valid_probability)
        self.res.drive(knobs.valid_probability)

        # Job queue
        if self.start_fire:
            job = self.jobs[self.next_job]
            if not job.placeholder:
                self.current_job = self.next_job
            self.next_job += 1
            self.start_valid = False
        if not self.start_valid and self.next_job < len(self.jobs):
            self.start_valid = True
        dut.job_start_valid.value = int(self.start_valid)
        if self.start_valid:
            job = self.jobs[self.next_job]
            dut.job_id.value = job.job_id
            dut.job_layers.value = job.layers
            dut.job_modulation.value = job.modulation
            dut.job_k.value = job.k
            dut.job_det_mode.value = job.det_mode
            dut.job_bank.value = job.bank
            dut.job_sigma.value = job.sigma
            dut.job_gain.value = job.gain
            dut.job_clip.value = job.clip
            dut.job_group_rbs.value = job.rbs
            dut.job_group_count.value = job.groups
            dut.job_slot.value = job.slot
            dut.job_placeholder.value = int(job.placeholder)
        pending_valid = 0
        pending_id = 0
        if self.current_job is not None:
            for job in self.jobs[self.current_job + 1 : self.current_job + SLOTS]:
                if not job.placeholder:
                    pending_valid |= 1 << job.slot
                    pending_id |= job.job_id << (8 * job.slot)
        dut.job_pending_valid.value = pending_valid
        dut.job_pending_id.value = pending_id

        # QRD
        if self.qrd_fire:
            self.last_qrd = self.cycle
        self.qrd_ready = rng.random() < knobs.qrd_ready_probability and (
            self.cycle - self.last_qrd >= knobs.qrd_interval - 1
        )
        dut.qrd_ready.value = int(self.qrd_ready)

        # R inversion broadcast
        if self.param_queue and self.param_queue[0][0] <= self.cycle:
            _, ctx, kbest = self.param_queue.popleft()
            dut.param_valid.value = 1
            dut.param_ctx.value = ctx
            dut.param_kbest.value = kbest
        else:
            dut.param_valid.value = 0

        # Packer releases, with occasional long stalls of the output
        if self.cycle >= self.stall_until and rng.random() < knobs.stall_probability:
            self.stall_until = self.cycle + rng.randint(*knobs.stall_length)
        stalled = self.cycle < self.stall_until
        ctx_free = 0
        if self.allocations and self.allocations[0]["done"] is not None and not stalled:
            head = self.allocations[0]
            if "free" not in head:
                head["free"] = max(self.cycle, head["done"] + rng.randint(*knobs.ctx_free_delay))
            if self.cycle >= head["free"]:
                self.allocations.popleft()
                ctx_free = 1
        dut.ctx_free.value = ctx_free
        rob_free = 0
        if self.rob_due and self.rob_due[0] <= self.cycle and not stalled:
            self.rob_due.pop(0)
            self.outstanding -= 1
            rob_free = 1
        dut.rob_free.value = rob_free

    def idle_inputs(self):
        dut = self.dut
        for name in ("ch_tvalid", "re_tvalid", "job_start_valid", "qrd_ready", "param_valid",
                     "ctx_free", "rob_free", "job_abort_valid", "flush_busy"):
            getattr(dut, name).value = 0
        for name in ("ch_tdata", "re_tdata", "ch_tlast", "re_tlast", "ch_tuser", "re_tuser", "job_id", "job_layers",
                     "job_modulation", "job_k", "job_det_mode", "job_bank", "job_sigma",
                     "job_gain", "job_clip", "job_group_rbs", "job_group_count", "job_slot",
                     "job_placeholder", "job_pending_valid", "job_pending_id", "param_ctx",
                     "param_kbest", "job_abort_slot"):
            getattr(dut, name).value = 0

    async def start(self):
        await check_reset_held(self.dut)
        self.idle_inputs()
        self.dut.rst_n.value = 0
        Clock(self.dut.clk, PERIOD_NS, unit="ns").start(start_high=False)

        # Sample the outputs only after a rising edge in reset, because a clock that starts
        # at 1 falls at time zero, before any edge has reset the flops
        await RisingEdge(self.dut.clk)
        for _ in range(5):
            await self.step()

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.sample()
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        if not self.in_reset:
            self.drive()

    def release_reset(self):
        self.dut.rst_n.value = 1
        self.in_reset = False

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.idle_inputs()
        self.reset_state()
        for _ in range(cycles):
            await self.step()

    async def run(self, expected, limit, label):
        """Step until every expected output was seen and the block went quiet."""
        quiet = 0
        report = self.cycle
        while quiet < 400:
            await self.step()
            # Leave the held packets on a stream when the other one has run dry
            finished = (
                len(self.info_seen) >= len(expected.groups)
                and len(self.re_seen) >= expected.re_total
                and not self.allocations
                and not (self.channel.beats and (CHANNEL in expected.dry or not expected.dry))
                and not (self.res.beats and (RE in expected.dry or not expected.dry))
            )
            quiet = quiet + 1 if finished else 0
            if self.cycle - report >= 5000:
                report = self.cycle
                self.dut._log.info(
                    "%s: cycle %d, %d of %d groups, %d of %d REs", label, self.cycle,
                    len(self.info_seen), len(expected.groups), len(self.re_seen), expected.re_total
                )
            assert self.cycle < limit, (
                f"{label}: timed out at cycle {self.cycle} with {len(self.info_seen)} of "
                f"{len(expected.groups)} groups and {len(self.re_seen)} of {expected.re_total} REs, "
                f"channel beats left {len(self.channel.beats)}, RE beats left {len(self.res.beats)}"
            )


class Expected:
    """What the two units must produce for a traffic, from the matching rules and the model."""

    def __init__(self, traffic):
        self.traffic = traffic
        self.groups, faults, self.retired, self.dry = resync(traffic)
        for result in self.groups:
            if not result.malformed:
                arithmetic(result, traffic.build)
        self.good = [result for result in self.groups if not result.malformed]
        self.re_total = sum(len(result.yq) for result in self.good)
        self.ingest_faults = expected_faults(self.groups, faults)

    def check(self, bench, label):
        log = bench.dut._log
        nt_max = bench.nt_max
        nr = bench.nr

        # Group information, every group in order
        assert len(bench.info_seen) == len(self.groups), (
            f"{label}: {len(bench.info_seen)} group broadcasts, expected {len(self.groups)}"
        )
        for index, (seen, result) in enumerate(zip(bench.info_seen, self.groups)):
            job = result.job
            want = {
                "ctx": index % CTX,
                "slot": job.slot,
                "job_id": job.job_id,
                "group": result.group,
                "job_last": int(result.group == job.groups - 1),
                "malformed": int(result.malformed),
                "bus_error": int(result.bus_error),
                "layers": job.layers,
                "modulation": job.modulation,
                "k": job.k,
                "gain": job.gain,
                "clip": job.clip,
                "re_count": 12 * job.rbs,
                "exponent": 0,
                "input_sat_count": 0,
                "sigma_zero": 0,
                "input_sat": 0,
                "zero_layer": 0,
            }
            if not result.malformed:
                norm = result.norm
                want["exponent"] = int(norm["e"])
                want["input_sat_count"] = result.sat_count
                want["sigma_zero"] = int(norm["sigma_e"] == 0)
                want["input_sat"] = int(result.sat_count > 0)
                want["zero_layer"] = sum(1 << l for l, zero in enumerate(norm["zero_layer"]) if zero)
            got = {key: seen[key] for key in want}
            assert got == want, f"{label}: group broadcast {index}: got {got}, expected {want}"
        log.info("%s: %d group broadcasts match, %d malformed", label, len(self.groups),
                 sum(result.malformed for result in self.groups))

        # QRD input of every good group in order
        assert len(bench.qrd_seen) == len(self.good), (
            f"{label}: {len(bench.qrd_seen)} QRD handshakes, expected {len(self.good)}"
        )
        ctx_of = {}
        for index, result in enumerate(self.groups):
            ctx_of[id(result)] = index % CTX
        for index, (seen, result) in enumerate(zip(bench.qrd_seen, self.good)):
            job = result.job
            norm = result.norm
            h_re = [[0] * nt_max for _ in range(nr)]
            h_im = [[0] * nt_max for _ in range(nr)]
            for r in range(nr):
                for l in range(job.layers):
                    h_re[r][l] = int(norm["hc_re"][r][l])
                    h_im[r][l] = int(norm["hc_im"][r][l])
            want = {
                "ctx": ctx_of[id(result)],
                "job_id": job.job_id,
                "group": result.group,
                "layers": job.layers,
                "modulation": job.modulation,
                "det_mode": job.det_mode,
                "bank": job.bank,
                "sigma_zero": int(norm["sigma_e"] == 0),
                "sigma_e": int(norm["sigma_e"]),
                "h_re": h_re,
                "h_im": h_im,
            }
            got = {key: seen[key] for key in want}
            assert got == want, (
                f"{label}: QRD input {index} ({job.job_id}, {result.group}): got {got}, expected {want}"
            )
        log.info("%s: %d QRD inputs match the model", label, len(self.good))

        # Issued REs, in group order with running sequence numbers
        assert len(bench.re_seen) == self.re_total, (
            f"{label}: {len(bench.re_seen)} REs issued, expected {self.re_total}"
        )
        position = 0
        for good_index, result in enumerate(self.good):
            count = len(result.yq)
            for n, (yq_re, yq_im, overflow) in enumerate(result.yq):
                seen = bench.re_seen[position]
                want = {
                    "ctx": ctx_of[id(result)],
                    "seq": position % ROB_DEPTH,
                    "index": n,
                    "first": int(n == 0),
                    "last": int(n == count - 1),
                    "kbest": bench.kbest_by_good[good_index],
                    "overflow": overflow,
                    "y_re": yq_re,
                    "y_im": yq_im,
                }
                got = {key: seen[key] for key in want}
                assert got == want, (
                    f"{label}: RE {position} (job {result.job.job_id}, group {result.group}, RE {n}): "
                    f"got {got}, expected {want}"
                )
                position += 1
        log.info("%s: %d REs match the model", label, self.re_total)

        # Faults
        assert sorted(bench.ingest_faults) == self.ingest_faults, (
            f"{label}: ingest faults {sorted(bench.ingest_faults)}, expected {self.ingest_faults}"
        )
        log.info("%s: %d ingest faults match", label, len(self.ingest_faults))

        # Jobs retired in order
        assert bench.done_slots == self.retired, (
            f"{label}: retired slots {bench.done_slots}, expected {self.retired}"
        )

        # RE spacing, doubled after an RE of a K-best group with K above 8
        interval = BUILDS[bench.build]["RE_INTERVAL"]
        slow_of = {}
        position = 0
        for good_index, result in enumerate(self.good):
            slow = bench.kbest_by_good[good_index] and result.job.k > 8
            for _ in result.yq:
                slow_of[position] = slow
                position += 1
        slow_seen = 0
        for position, (before, after) in enumerate(zip(bench.re_seen, bench.re_seen[1:])):
            gap = after["cycle"] - before["cycle"]
            need = 2 * interval if slow_of[position] else interval
            slow_seen += slow_of[position]
            assert gap >= need, f"{label}: RE {position + 1} issued {gap} cycles after the previous one"
        log.info("%s: RE spacing kept, %d REs at half rate", label, slow_seen)
        assert bench.max_outstanding <= ROB_DEPTH


def _build():
    return os.environ["PMD_INGEST_BUILD"]


async def _run_traffic(dut, traffic, knobs, label, bench=None):
    rng = traffic.rng
    if bench is None:
        bench = Bench(dut, traffic.build, rng, knobs)
        await bench.start()
        bench.release_reset()
    expected = Expected(traffic)
    dut._log.info(
        "%s: %d jobs, %d channel and %d RE packets, %d groups expected (%d malformed), %d REs",
        label, len(traffic.jobs), len(traffic.streams[CHANNEL]), len(traffic.streams[RE]),
        len(expected.groups), len(expected.groups) - len(expected.good), expected.re_total,
    )
    bench.load(traffic)
    limit = bench.cycle + 2000 + 400 * len(expected.groups) + 40 * expected.re_total
    await bench.run(expected, limit, label)
    if expected.dry:
        streams = " and ".join("channel" if kind == CHANNEL else "RE" for kind in sorted(expected.dry))
        dut._log.info(
            "%s: the %s stream ran dry while a group was expected, and ingest waits with %d channel "
            "and %d RE beats left", label, streams, len(bench.channel.beats), len(bench.res.beats),
        )
    expected.check(bench, label)
    return bench, expected


# Tests


@cocotb.test()
async def random_jobs(dut):
    """Random jobs, content, packet faults, tvalid gaps and downstream stalls."""
    build = _build()
    rng = random.Random(cocotb.RANDOM_SEED)
    traffic = Traffic(build, rng)
    faults = [None] * 12 + ["field", "short", "long", "header_only", "wrong_type", "missing"]
    for _ in range(14):
        if rng.random() < 0.1:
            job = traffic.job(placeholder=True)
            if rng.random() < 0.5:
                traffic.stray(CHANNEL, job.job_id, 0)
                traffic.stray(RE, job.job_id, 0)
            continue
        job = traffic.job()
        for group in range(job.groups):
            if rng.random() < 0.08:
                traffic.stray(rng.choice([CHANNEL, RE]), rng.choice([99, job.job_id]), group=0)
            channel_fault = rng.choice(faults)
            re_fault = rng.choice(faults)
            traffic.group(
                job, group,
                channel=channel_fault != "missing",
                re=re_fault != "missing",
                channel_fault=None if channel_fault == "missing" else channel_fault,
                re_fault=None if re_fault == "missing" else re_fault,
            )
    # A clean final job so that every earlier job finishes
    traffic.full_job(traffic.job())
    await _run_traffic(dut, traffic, Knobs(), "random_jobs")


@cocotb.test()
async def resync_cases(dut):
    """Directed packet faults, each checked against hand-written outcomes as well as the rules."""
    build = _build()
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    traffic = Traffic(build, rng)
    malformed = set()
    strays = []

    # Stray packet with ID 99 in the middle of a job, on each stream
    job = traffic.job(groups=3)
    traffic.group(job, 0)
    traffic.stray(CHANNEL, 99, 0)
    traffic.stray(RE, 99, 5)
    strays += [(99, 0), (99, 5)]
    traffic.group(job, 1)
    traffic.group(job, 2)

    # Surplus packet after a job
    job = traffic.job(groups=2)
    traffic.full_job(job)
    traffic.stray(CHANNEL, job.job_id, 2)
    traffic.stray(RE, job.job_id, 2)
    strays += [(job.job_id, 2), (job.job_id, 2)]

    # Missing group on both streams, on the channel stream only and on the RE stream only
    job = traffic.job(groups=5)
    traffic.group(job, 0)
    traffic.group(job, 1, channel=False, re=False)
    traffic.group(job, 2, channel=False)
    traffic.group(job, 3, re=False)
    traffic.group(job, 4)
    malformed |= {(job.job_id, 1), (job.job_id, 2), (job.job_id, 3)}

    # Wrong length field, short and long packets, a header alone
    job = traffic.job(groups=6)
    traffic.group(job, 0, channel_fault="field")
    traffic.group(job, 1, re_fault="short")
    traffic.group(job, 2, channel_fault="long")
    traffic.group(job, 3, channel_fault="header_only")
    traffic.group(job, 4, re_fault="field", channel_fault="short")
    traffic.group(job, 5)
    malformed |= {(job.job_id, g) for g in range(5)}

    # A job none of whose packets arrive, ended by the next job's packets
    job = traffic.job(groups=3)
    malformed |= {(job.job_id, g) for g in range(3)}

    # A later job's ID ends the current job early
    job = traffic.job(groups=4)
    traffic.group(job, 0)
    traffic.group(job, 1)
    malformed |= {(job.job_id, 2), (job.job_id, 3)}

    # Placeholder whose packets are still sent, and a packet of the wrong type
    job = traffic.job(placeholder=True)
    traffic.stray(CHANNEL, job.job_id, 0)
    traffic.stray(RE, job.job_id, 0)
    strays += [(job.job_id, 0), (job.job_id, 0)]
    job = traffic.job(groups=2)
    traffic.stray(RE, job.job_id, 0, on=CHANNEL)
    strays.append((job.job_id, 0))
    traffic.full_job(job)

    # A flood of header-only strays on both streams, two faults a cycle
    job = traffic.job(groups=2)
    traffic.group(job, 0)
    for index in range(24):
        traffic.stray(CHANNEL, 99, index, beats=0)
        traffic.stray(RE, 99, 100 + index, beats=0)
        strays += [(99, index), (99, 100 + index)]
    traffic.group(job, 1)

    # Clean last job
    traffic.full_job(traffic.job(groups=2))

    bench, expected = await _run_traffic(dut, traffic, Knobs(valid_probability=0.95), "resync_cases")

    # Hand-written outcomes
    seen_malformed = {(info["job_id"], info["group"]) for info in bench.info_seen if info["malformed"]}
    assert seen_malformed == malformed, (
        f"malformed groups {sorted(seen_malformed)}, expected {sorted(malformed)}"
    )
    seen_strays = sorted(
        (job_id, group) for code, job_id, group in bench.ingest_faults if code == FAULT_PKT_STRAY
    )
    assert seen_strays == sorted(strays), f"stray faults {seen_strays}, expected {sorted(strays)}"
    expected_groups = sum(job.groups for job in traffic.jobs if not job.placeholder)
    assert len(bench.info_seen) == expected_groups
    assert len(bench.done_slots) == len(traffic.jobs)
    dut._log.info("resync_cases: %d malformed groups and %d strays as written", len(malformed), len(strays))


@cocotb.test()
async def sustained_rate(dut):
    """Back-to-back minimum-size groups with no gaps measure the group rate."""
    build = _build()
    params = BUILDS[build]
    period = GROUP_PERIOD[build]
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    traffic = Traffic(build, rng)
    groups = 24
    job = traffic.job(layers=params["NT_MAX"], rbs=params["MIN_RBS"], groups=groups, det_mode=1, k=8)
    traffic.full_job(job, channel_style="normal", re_style="normal")
    knobs = Knobs(
        valid_probability=1.0,
        qrd_ready_probability=1.0,
        qrd_interval=period,
        param_delay=(40, 40),
        ctx_free_delay=(2, 2),
        rob_free_delay=(30, 30),
        stall_probability=0.0,
    )
    bench, expected = await _run_traffic(dut, traffic, knobs, "sustained_rate")

    # Input side: cycles per group between QRD handshakes
    qrd_cycles = [record["cycle"] for record in bench.qrd_seen]
    qrd_rate = (qrd_cycles[-1] - qrd_cycles[0]) / (len(qrd_cycles) - 1)

    # RE side: the issue never waits for ingest once it has started
    re_cycles = [record["cycle"] for record in bench.re_seen]
    re_rate = (re_cycles[-1] - re_cycles[0]) / (len(re_cycles) - 1)
    group_rate = re_rate * 12 * params["MIN_RBS"]
    dut._log.info(
        "sustained_rate: %d groups, QRD handshake every %.2f cycles, one RE every %.3f cycles, "
        "%.2f cycles per group, target %d",
        groups, qrd_rate, re_rate, group_rate, period,
    )
    assert qrd_rate <= period, f"ingest delivers a group every {qrd_rate:.2f} cycles, above {period}"
    assert re_rate == params["RE_INTERVAL"], f"one RE every {re_rate:.3f} cycles"

    # Ingest alone: input accepted per group while the RE buffer has room
    bench2 = Bench(dut, build, rng, Knobs(valid_probability=1.0, qrd_ready_probability=1.0,
                                          param_delay=(2, 2), ctx_free_delay=(1, 1),
                                          rob_free_delay=(1, 1), stall_probability=0.0))
    await bench2.reset()
    bench2.release_reset()
    traffic = Traffic(build, rng)
    job = traffic.job(layers=params["NT_MAX"], rbs=params["MIN_RBS"], groups=4, det_mode=1, k=8)
    traffic.full_job(job, channel_style="normal", re_style="normal")
    start = bench2.cycle
    bench2.load(traffic)
    beats = len(bench2.res.beats)
    while bench2.res.beats:
        await bench2.step()
        assert bench2.cycle - start < 100 * period
    accept_rate = (bench2.cycle - start) / 4
    dut._log.info(
        "sustained_rate: ingest took %d RE beats of 4 groups in %d cycles, %.1f cycles per group",
        beats, bench2.cycle - start, accept_rate,
    )
    assert accept_rate <= period
    expected2 = Expected(traffic)
    await bench2.run(expected2, bench2.cycle + 200 * period, "ingest_alone")
    expected2.check(bench2, "ingest_alone")


@cocotb.test()
async def read_error_marks(dut):
    """Read errors marked on channel and RE packets zero their groups without a fault."""
    build = _build()
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    traffic = Traffic(build, rng)
    marked = set()
    for marks in ((True, False), (False, True), (True, True)):
        job = traffic.job(groups=4)
        for group in range(job.groups):
            channel_error, re_error = marks if group % 2 == 1 else (False, False)
            traffic.group(job, group, channel_error=channel_error, re_error=re_error)
            if channel_error or re_error:
                marked.add((job.job_id, group))
    traffic.full_job(traffic.job(groups=2))
    _, expected = await _run_traffic(dut, traffic, Knobs(), "read_error_marks")
    failed = {(result.job.job_id, result.group) for result in expected.groups if result.bus_error}
    assert failed == marked, f"read error groups {sorted(failed)}, marked {sorted(marked)}"
    dut._log.info("read_error_marks: %d groups marked on the channel, the RE packet or both", len(marked))


@cocotb.test()
async def reset_mid_packet(dut):
    """Reset in the middle of packets, then a header in the first cycle after reset."""
    build = _build()
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    traffic = Traffic(build, rng)
    for _ in range(3):
        traffic.full_job(traffic.job(groups=3))
    bench = Bench(dut, build, rng, Knobs())
    await bench.start()
    bench.release_reset()
    bench.load(traffic)

    # Run until both streams are inside a payload
    for _ in range(100000):
        await bench.step()
        if bench.channel.inside and bench.res.inside and bench.res.accepted > 20:
            break
    else:
        raise AssertionError("the two streams were never inside a payload at once")
    dut._log.info("reset_mid_packet: reset at cycle %d after %d channel and %d RE beats", bench.cycle,
                  bench.channel.accepted, bench.res.accepted)
    await bench.reset(cycles=3)

    # Present the new traffic's first beats together with the release of reset
    traffic = Traffic(build, rng)
    traffic.full_job(traffic.job(groups=2))
    traffic.full_job(traffic.job(groups=2))
    bench.load(traffic)
    bench.release_reset()
    bench.knobs = Knobs(valid_probability=1.0)
    bench.drive()
    await FallingEdge(dut.clk)
    assert int(dut.rst_n.value) == 1
    assert int(dut.ch_tvalid.value) == 1 and int(dut.re_tvalid.value) == 1
    assert int(dut.ch_tready.value) == 1 and int(dut.re_tready.value) == 1, "no beat taken in the first cycle"
    bench.sample()
    await RisingEdge(dut.clk)
    bench.cycle += 1
    assert bench.channel.fire and bench.res.fire
    bench.knobs = Knobs()
    bench.drive()
    dut._log.info("reset_mid_packet: both headers taken in the first cycle after reset")
    expected = Expected(traffic)
    await bench.run(expected, bench.cycle + 40000, "after_reset")
    expected.check(bench, "after_reset")


@cocotb.test()
async def context_and_credit_limits(dut):
    """Long packer stalls fill the contexts, the RE buffer and the reorder-buffer credits."""
    build = _build()
    params = BUILDS[build]
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    traffic = Traffic(build, rng)
    traffic.full_job(traffic.job(groups=CTX + 4, rbs=params["MIN_RBS"]))
    for _ in range(2):
        traffic.full_job(traffic.job(groups=8, rbs=4))
    knobs = Knobs(
        valid_probability=1.0,
        qrd_ready_probability=1.0,
        param_delay=(2, 10),
        stall_probability=0.02,
        stall_length=(500, 1500),
    )
    bench = Bench(dut, build, rng, knobs)
    await bench.start()
    bench.release_reset()

    # Watch the RE buffer fill through the unit's own pointers
    peak = 0

    async def watch():
        nonlocal peak
        while True:
            await FallingEdge(dut.clk)
            write = int(dut.u_ingest.write_pointer.value)
            read = int(dut.u_re_issue.read_pointer.value)
            peak = max(peak, (write - read) % (2 * RE_BUF_DEPTH))

    watcher = cocotb.start_soon(watch())
    await _run_traffic(dut, traffic, knobs, "context_and_credit_limits", bench)
    watcher.cancel()
    dut._log.info(
        "context_and_credit_limits: %d REs in flight, %d contexts held and %d RE buffer slots used at most",
        bench.max_outstanding, bench.max_held, peak,
    )
    assert bench.max_outstanding == ROB_DEPTH, f"credits peaked at {bench.max_outstanding}"
    # The CPE's smallest group has 24 REs, so its RE buffer fills before every
    # context is taken, and there the context limit is only checked as a bound.
    if params["MIN_RBS"] == 1:
        assert bench.max_held == CTX, f"contexts peaked at {bench.max_held}"
    else:
        assert bench.max_held <= CTX, f"contexts peaked at {bench.max_held}"
    assert peak == RE_BUF_DEPTH, f"RE buffer peaked at {peak} slots"


async def _abort_in_re_payload(dut, bench, slot, label):
    """Abort a slot once ingest is a few beats into the RE payload of group 0; return the cycle."""
    ingest = dut.u_ingest
    while not (int(ingest.group_open.value) and int(ingest.re_state.value) == 1
               and int(ingest.re_beat.value) >= 3):
        await bench.step()
        assert bench.cycle < 20000, f"{label}: group 0 never opened"
    dut.job_abort_valid.value = 1
    dut.job_abort_slot.value = slot
    await bench.step()
    dut.job_abort_valid.value = 0
    return bench.cycle


async def _abort_with_flush(dut, bench, rng, build, release_delay, label):
    """Abort a job inside its first RE packet while the DMA still sends what it had begun."""
    aborted_traffic = Traffic(build, rng)
    aborted = aborted_traffic.job(job_id=5, groups=3)
    aborted_traffic.group(aborted, 0, channel_style="normal", re_style="normal")
    aborted_traffic.group(aborted, 1, re=False, channel_style="normal")

    # The next job reuses the ID, and its packets come only once it has started
    traffic = Traffic(build, rng)
    traffic.used_ids.add(5)
    after = traffic.job(groups=2)
    after.job_id = 5
    after.slot = 1
    traffic.full_job(after)
    expected = Expected(traffic)

    bench.jobs = [aborted, after]
    bench.channel.load(aborted_traffic.streams[CHANNEL])
    bench.res.load(aborted_traffic.streams[RE])
    abort_cycle = await _abort_in_re_payload(dut, bench, aborted.slot, label)
    dut.flush_busy.value = 1
    left = len(bench.channel.beats) + len(bench.res.beats)
    dut._log.info("%s: abort at cycle %d with %d beats of the job still to send", label,
                  abort_cycle, left)

    # Play the DMA: hold the flush until every begun packet has been taken, and a while longer
    released = None
    after_loaded = None
    cut_done = None
    refused = []
    while after_loaded is None:
        await bench.step()
        assert bench.cycle - abort_cycle < 20000, f"{label}: the next job never started"
        if int(dut.job_done_valid.value) and int(dut.job_done_cut.value):
            cut_done = bench.cycle
        if released is None:
            if bench.cycle > abort_cycle + 2:
                for name in ("ch_tready", "re_tready"):
                    if not int(getattr(dut, name).value):
                        refused.append((bench.cycle, name))
            assert bench.next_job == 1, f"{label}: next job started during the flush"
            idle = not (bench.channel.beats or bench.res.beats)
            if idle:
                release_delay -= 1
                if release_delay < 0:
                    dut.flush_busy.value = 0
                    released = bench.cycle
        if bench.next_job == 2:
            after_loaded = bench.cycle
            bench.channel.load(traffic.streams[CHANNEL])
            bench.res.load(traffic.streams[RE])
    assert not refused, f"{label}: input held off during the flush at {refused[:4]}"
    assert cut_done is not None and released < cut_done <= after_loaded, (
        f"{label}: flush released at {released}, input ended at {cut_done}, next job at {after_loaded}"
    )
    assert bench.done_slots == [aborted.slot], f"{label}: done slots {bench.done_slots}"
    assert not bench.info_seen and not bench.ingest_faults, (
        f"{label}: the aborted job gave {len(bench.info_seen)} groups and faults {bench.ingest_faults}"
    )
    dut._log.info("%s: flush released at cycle %d, input ended at %d, next job started at %d",
                  label, released, cut_done, after_loaded)
    bench.done_slots.clear()

    # The next job runs as if the aborted one had never sent anything
    await bench.run(expected, bench.cycle + 40000, label)
    expected.check(bench, label)


@cocotb.test()
async def abort_flush(dut):
    """After an abort ingest drops every beat until the flush ends, and the reused ID is clean."""
    build = _build()
    rng = random.Random(cocotb.RANDOM_SEED + 6)
    bench = Bench(dut, build, rng, Knobs(stall_probability=0.0))
    await bench.start()
    for release_delay in (0, 30):
        bench.release_reset()
        await _abort_with_flush(dut, bench, rng, build, release_delay,
                                f"abort_flush, released {release_delay} cycles late")
        await bench.reset()


@cocotb.test()
async def overflow_fault_timing(dut):
    """A y overflow in the last RE of a 4-RB group raises INPUT_SAT before the group's first RE."""
    build = _build()
    params = BUILDS[build]
    nr = params["NR"]
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    traffic = Traffic(build, rng)
    job = traffic.job(layers=2, modulation=0, det_mode=1, k=8, sigma=16, rbs=4, groups=2)

    # A weak channel gives a large exponent, and one sample of RE 47 then overflows alone
    for group in range(job.groups):
        h_re = np.array([[1 - (r + l) % 3 for l in range(job.layers)] for r in range(nr)], np.int64)
        h_im = np.ones((nr, job.layers), np.int64)
        norm = fixed.normalize(h_re, h_im, job.sigma, job.modulation)
        shift = int(norm["e"]) + fixed.MOD_SHIFT[job.modulation]
        y_re = np.zeros((48, nr), np.int64)
        y_im = np.zeros((48, nr), np.int64)
        y_re[47, nr - 1] = 1 << (params["Y_W"] - 1 - shift)
        y_im[47, nr - 1] = -1
        assert y_re[47, nr - 1] < 32767
        for n in range(47):
            _, _, overflow = fixed.scale_y(y_re[n], y_im[n], norm["e"], job.modulation, params["Y_W"])
            assert overflow == 0
        _, _, overflow = fixed.scale_y(y_re[47], y_im[47], norm["e"], job.modulation, params["Y_W"])
        assert overflow == 1, "the stimulus must overflow in RE 47 only"
        traffic.streams[CHANNEL].append(Packet(
            CHANNEL, job.job_id, group, pack_samples(h_re.T.reshape(-1), h_im.T.reshape(-1)),
            traffic.channel_beats(job), (h_re, h_im)))
        traffic.streams[RE].append(Packet(
            RE, job.job_id, group, pack_samples(y_re.reshape(-1), y_im.reshape(-1)),
            traffic.re_beats(job), (y_re, y_im)))

    knobs = Knobs(valid_probability=1.0, qrd_ready_probability=1.0, stall_probability=0.0)
    bench, expected = await _run_traffic(dut, traffic, knobs, "overflow_fault_timing")
    assert len(bench.re_last_cycles) == job.groups

    # Only the RE issue's overflow rule raises these faults, once per group
    want = [(FAULT_INPUT_SAT, job.job_id, group) for group in range(job.groups)]
    assert bench.ingest_faults == want, f"faults {bench.ingest_faults}, expected {want}"
    for group in range(job.groups):
        beat = bench.re_last_cycles[group]
        fault = bench.ingest_fault_cycles[group]
        context = next(info["cycle"] for info in bench.info_seen if info["group"] == group)
        first_re = next(re["cycle"] for re in bench.re_seen if re["ctx"] == group and re["first"])
        dut._log.info("overflow_fault_timing: group %d, last RE beat at %d, fault at %d, "
                      "context at %d, first RE at %d", group, beat, fault, context, first_re)
        # Two cycles cover the ingest fault queue's registers behind the raise
        assert fault <= context + 2, f"group {group}: fault {fault - context} cycles after its context"
        assert fault < first_re, f"group {group}: fault at {fault}, after the first RE at {first_re}"
        assert fault - beat < 2000, f"group {group}: fault {fault - beat} cycles after the beat"


@cocotb.test()
async def read_error_mark_ignored(dut):
    """Without the DMA, groups whose packets carry a read-error mark are read as unmarked."""
    build = _build()
    assert not BUILDS[build]["DMA"], "this case is for a build without the DMA"
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    traffic = Traffic(build, rng)
    marked = set()
    for marks in ((True, False), (False, True), (True, True)):
        job = traffic.job(groups=4)
        for group in range(job.groups):
            channel_error, re_error = marks if group % 2 == 1 else (False, False)
            traffic.group(job, group, channel_error=channel_error, re_error=re_error)
            if channel_error or re_error:
                marked.add((job.job_id, group))
    traffic.full_job(traffic.job(groups=2))
    bench, expected = await _run_traffic(dut, traffic, Knobs(), "read_error_mark_ignored")

    # Every marked group must have been read, detected and issued like any other
    detected = {(info["job_id"], info["group"]) for info in bench.info_seen if not info["malformed"]}
    assert marked <= detected, f"marked groups {sorted(marked - detected)} were not read"
    assert not any(info["bus_error"] for info in bench.info_seen), "a group was marked with a read error"
    dut._log.info("read_error_mark_ignored: %d marked groups read and issued, %d REs", len(marked),
                  expected.re_total)


@cocotb.test()
async def abort_without_flush(dut):
    """Without the DMA an abort ends the job at once whatever the flush input, and later packets are strays."""
    build = _build()
    assert not BUILDS[build]["DMA"], "this case is for a build without the DMA"
    rng = random.Random(cocotb.RANDOM_SEED + 6)
    label = "abort_without_flush"
    bench = Bench(dut, build, rng, Knobs(stall_probability=0.0))
    await bench.start()
    bench.release_reset()

    # Group 1 of the aborted job sends its channel packet only, queued behind group 0
    aborted_traffic = Traffic(build, rng)
    aborted = aborted_traffic.job(job_id=5, groups=3)
    aborted_traffic.group(aborted, 0, channel_style="normal", re_style="normal")
    aborted_traffic.group(aborted, 1, re=False, channel_style="normal")

    # Give the next job another ID, because a left-over packet of job 5 would be AHEAD for it
    traffic = Traffic(build, rng)
    traffic.used_ids.add(aborted.job_id)
    after = traffic.job(groups=2)
    after.slot = 1
    traffic.full_job(after)
    expected = Expected(traffic)
    expected.ingest_faults = sorted(expected.ingest_faults + [(FAULT_PKT_STRAY, aborted.job_id, 1)])

    bench.jobs = [aborted, after]
    bench.channel.load(aborted_traffic.streams[CHANNEL])
    bench.res.load(aborted_traffic.streams[RE])
    abort_cycle = await _abort_in_re_payload(dut, bench, aborted.slot, label)
    re_left = len(bench.res.beats)
    dut._log.info("%s: abort at cycle %d with %d RE beats of group 0 still to send", label,
                  abort_cycle, re_left)

    # Hold the flush input high to the end, which an ingest with the DMA would wait for
    dut.flush_busy.value = 1

    # The job ends with done_cut, and none of its groups or faults are seen
    cut_done = None
    while bench.next_job < 2:
        await bench.step()
        assert bench.cycle - abort_cycle < 20000, f"{label}: the next job never started"
        if int(dut.job_done_valid.value) and int(dut.job_done_cut.value):
            cut_done = bench.cycle
    started = bench.cycle
    assert cut_done is not None and cut_done <= started, f"{label}: no cut done before the next job"
    assert bench.done_slots == [aborted.slot], f"{label}: done slots {bench.done_slots}"
    assert not bench.info_seen and not bench.ingest_faults, (
        f"{label}: the aborted job gave {len(bench.info_seen)} groups and faults {bench.ingest_faults}"
    )
    dut._log.info("%s: input ended at cycle %d, next job started at %d", label, cut_done, started)
    bench.done_slots.clear()
    bench.channel.load(traffic.streams[CHANNEL])
    bench.res.load(traffic.streams[RE])

    # The rest of group 0 leaves no trace, group 1 is one stray, and the next job is exact
    await bench.run(expected, bench.cycle + 40000, label)
    expected.check(bench, label)
    assert not bench.res.beats and not bench.channel.beats
    dut.flush_busy.value = 0


# Pytest entry points

CASES = [
    "random_jobs",
    "resync_cases",
    "sustained_rate",
    "reset_mid_packet",
    "context_and_credit_limits",
    "overflow_fault_timing",
]
DMA_ONLY = ["read_error_marks", "abort_flush"]
NO_DMA_ONLY = ["read_error_mark_ignored", "abort_without_flush"]


def _build_cases():
    for build, parameters in BUILDS.items():
        for testcase in CASES + (DMA_ONLY if parameters["DMA"] else NO_DMA_ONLY):
            yield pytest.param(build, testcase, id=f"{build}-{testcase}")


@pytest.mark.parametrize("build,testcase", list(_build_cases()))
def test_ingest(build, testcase):
    pmd_sim.run(
        toplevel="pmd_ingest_tb",
        sources=SOURCES,
        parameters=BUILDS[build],
        build_name=f"ingest_{build}",
        test_module="test_ingest",
        testcase=testcase,
        extra_env={"PMD_INGEST_BUILD": build},
    )

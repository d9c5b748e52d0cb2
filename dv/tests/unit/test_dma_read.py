"""DMA read side tests: descriptor ring fetch, group reads, read arbiter and fault merge."""

import os
import random
from collections import deque
from dataclasses import dataclass

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi.axi_channels import AxiARBus, AxiARSink, AxiRBus, AxiRSource, AxiRTransaction

import pmd_sim
from pmd_reset import check_reset_held

SOURCES = [
    "rtl/pmd_pkg.sv",
    "rtl/pmd_axi_if.sv",
    "rtl/pmd_axis_if.sv",
    "rtl/pmd_fault_if.sv",
    "rtl/pmd_job_if.sv",
    "rtl/pmd_flush_if.sv",
    "rtl/pmd_ring_if.sv",
    "rtl/pmd_dma_ar_if.sv",
    "rtl/pmd_dma_r_if.sv",
    "rtl/pmd_dma_stream_if.sv",
    "dv/macros/pmd_macros.f",
    "rtl/pmd_ram_1r1w_tile.sv",
    "rtl/pmd_ram_1r1w.sv",
    "rtl/pmd_dma_ring.sv",
    "rtl/pmd_dma_arbiter.sv",
    "rtl/pmd_dma_stream.sv",
    "rtl/pmd_dma_read.sv",
    "rtl/pmd_dma_fault_merge.sv",
    "rtl/pmd_dma_read_side.sv",
    "rtl/pmd_axi_read_port.sv",
    "dv/sva/pmd_ram_checker.sv",
    "dv/sva/pmd_unit_reset.sv",
    "dv/sva/pmd_ram_1r1w_bind.sv",
    "dv/sva/pmd_dma_read_burst_checker.sv",
    "dv/sva/pmd_dma_read_checker.sv",
    "dv/sva/pmd_dma_read_bind.sv",
    "dv/sva/pmd_dma_read_burst_bind.sv",
    "dv/sva/pmd_dma_ar_checker.sv",
    "dv/sva/pmd_dma_ar_bind.sv",
    "dv/sva/pmd_dma_ring_checker.sv",
    "dv/sva/pmd_dma_ring_bind.sv",
    "dv/sva/pmd_dma_arbiter_checker.sv",
    "dv/sva/pmd_dma_arbiter_bind.sv",
    "dv/sva/pmd_dma_fault_merge_checker.sv",
    "dv/sva/pmd_dma_fault_merge_bind.sv",
    "dv/tests/unit/pmd_dma_read_tb.sv",
]

# A gate-level run has no RTL hierarchy to probe
GATE_LEVEL = os.environ.get("PMD_GATE") == "1"

# Figures of the interface specification (CPE DMA)
NR = 8
SAMPLE_BYTES = 4
BEAT_BYTES = 16
BURST_MAX = 16
PAGE_BYTES = 4096
DESC_BYTES = 64
DESC_LEN = DESC_BYTES // BEAT_BYTES - 1
ID_DATA, ID_RING = 0, 1
RESP_OKAY, RESP_SLVERR = 0, 2
CHANNEL, RE = 0, 1
FAULT_BUS_ERROR = 11
FAULT_RING_FETCH = 12
RE_INTERVAL = 8
RE_BUFFER_RES = 512
RE_ROOM_SPARE = 3
RE_BEATS = NR * SAMPLE_BYTES // BEAT_BYTES
SLOTS = 4
CH_BUFFER_BEATS = 32
READS_OUTSTANDING = 8
CHANNELS_AHEAD = 2


def _chunks(data, size):
    return [data[i:i + size] for i in range(0, len(data), size)]


# Memory and a pipelined read slave


class Memory:
    """Sparse byte memory; beats listed in errors answer SLVERR."""

    def __init__(self, rng):
        self.rng = rng
        self.data = {}
        self.errors = set()

    def fill(self, address, size):
        for beat in range(address // BEAT_BYTES, (address + size + BEAT_BYTES - 1) // BEAT_BYTES):
            self.data[beat] = self.rng.getrandbits(8 * BEAT_BYTES).to_bytes(BEAT_BYTES, "little")

    def write(self, address, payload):
        assert address % BEAT_BYTES == 0 and len(payload) % BEAT_BYTES == 0
        for index, chunk in enumerate(_chunks(payload, BEAT_BYTES)):
            self.data[address // BEAT_BYTES + index] = bytes(chunk)

    def read(self, address, size):
        out = bytearray()
        for beat in range(address // BEAT_BYTES, (address + size) // BEAT_BYTES):
            out += self.data.get(beat, bytes(BEAT_BYTES))
        return bytes(out)

    def beat(self, address):
        key = address // BEAT_BYTES
        data = int.from_bytes(self.data.get(key, bytes(BEAT_BYTES)), "little")
        return data, RESP_SLVERR if key in self.errors else RESP_OKAY


class ReadSlave:
    """AXI4 read slave that answers every burst a fixed latency after its address.

    Bursts overlap freely, so the master's latency hiding shows. The data of
    both IDs is returned in request order.
    """

    def __init__(self, dut, memory, latency):
        self.dut = dut
        self.memory = memory
        self.latency = latency
        self.ar = AxiARSink(AxiARBus.from_prefix(dut, "m_axi"), dut.clk)
        self.r = AxiRSource(AxiRBus.from_prefix(dut, "m_axi"), dut.clk)
        self.scheduled = deque()
        self.requests = []
        self.violations = []
        self.cycle = 0
        cocotb.start_soon(self._serve())

    def throttle(self, rng, ar_busy, r_busy):
        def pattern(busy):
            while True:
                yield rng.random() < busy

        self.ar.set_pause_generator(pattern(ar_busy) if ar_busy else None)
        self.r.set_pause_generator(pattern(r_busy) if r_busy else None)

    def abandon(self):
        """Drop every burst not yet answered, as a memory system in reset does."""
        self.scheduled.clear()
        while not self.r.empty():
            self.r.queue.get_nowait()

    async def _serve(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            while not self.ar.empty():
                request = self.ar.recv_nowait()
                burst = {
                    "id": int(request.arid),
                    "addr": int(request.araddr),
                    "len": int(request.arlen),
                    "size": int(request.arsize),
                    "burst": int(request.arburst),
                    "cache": int(request.arcache),
                    "cycle": self.cycle,
                }
                self._check(burst)
                self.requests.append(burst)
                self.scheduled.append((self.cycle + self.latency, burst))
            while self.scheduled and self.scheduled[0][0] <= self.cycle:
                _, burst = self.scheduled.popleft()
                self.send(burst)

    def send(self, burst):
        for beat in range(burst["len"] + 1):
            data, resp = self.memory.beat(burst["addr"] + beat * BEAT_BYTES)
            self.r.send_nowait(AxiRTransaction(rid=burst["id"], rdata=data, rresp=resp,
                                               rlast=int(beat == burst["len"])))

    def _check(self, burst):
        first = burst["addr"]
        last = first + (burst["len"] + 1) * BEAT_BYTES - 1
        if burst["size"] != 4 or burst["burst"] != 1 or burst["cache"] != 3:
            self.violations.append(f"burst attributes {burst}")
        if first % BEAT_BYTES or burst["len"] >= BURST_MAX:
            self.violations.append(f"address or length {burst}")
        if first // PAGE_BYTES != last // PAGE_BYTES:
            self.violations.append(f"4 KB crossing {burst}")
        if burst["id"] not in (ID_DATA, ID_RING):
            self.violations.append(f"ID {burst}")


# Jobs and expected packets


@dataclass
class Job:
    job_id: int
    slot: int
    layers: int
    rbs: int
    groups: int
    channel_addr: int
    re_addr: int

    @property
    def channel_bytes(self):
        return self.layers * NR * SAMPLE_BYTES

    @property
    def re_bytes(self):
        return 12 * self.rbs * NR * SAMPLE_BYTES

    def address(self, kind, group):
        if kind == CHANNEL:
            return self.channel_addr + group * self.channel_bytes
        return self.re_addr + group * self.re_bytes

    def size(self, kind):
        return self.channel_bytes if kind == CHANNEL else self.re_bytes

    def ranges(self):
        return [(self.channel_addr, self.channel_addr + self.groups * self.channel_bytes),
                (self.re_addr, self.re_addr + self.groups * self.re_bytes)]


def expected_packet(memory, job, kind, group):
    """Header and payload of one packet, from the descriptor and memory."""
    address = job.address(kind, group)
    size = job.size(kind)
    payload = []
    error = False
    for beat in range(size // BEAT_BYTES):
        data, resp = memory.beat(address + beat * BEAT_BYTES)
        if resp != RESP_OKAY:
            data = 0
            error = True
        payload += [data & ((1 << 64) - 1), data >> 64]
    header = job.job_id | (group << 8) | (kind << 24) | (len(payload) << 32)
    return header, payload, error


class JobPool:
    """Job IDs, slots and non-overlapping buffers."""

    def __init__(self, rng, memory):
        self.rng = rng
        self.memory = memory
        self.next_id = 1
        self.next_slot = 0
        self.next_address = 0x10000

    def buffer(self, size, offset=None):
        if offset is None:
            offset = self.rng.randrange(0, PAGE_BYTES, BEAT_BYTES)
        base = (self.next_address + PAGE_BYTES - 1) // PAGE_BYTES * PAGE_BYTES + offset
        self.next_address = base + size + PAGE_BYTES
        self.memory.fill(base, size)
        return base

    def job(self, layers=None, rbs=None, groups=None, channel_offset=None, re_offset=None):
        rng = self.rng
        layers = layers or rng.randint(1, 8)
        rbs = rbs or rng.randint(2, 4)
        groups = groups or rng.randint(1, 4)
        job = Job(job_id=self.next_id & 0xFF, slot=self.next_slot, layers=layers, rbs=rbs,
                  groups=groups, channel_addr=0, re_addr=0)
        job.channel_addr = self.buffer(groups * job.channel_bytes, channel_offset)
        job.re_addr = self.buffer(groups * job.re_bytes, re_offset)
        self.next_id += 1
        self.next_slot = (self.next_slot + 1) % SLOTS
        return job


# Bench


class StreamSink:
    """Packet sink with its own tready pattern, sampled at the falling edge."""

    def __init__(self, dut, prefix, rng):
        self.dut = dut
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.rng = rng
        self.ready_probability = 1.0
        self.beats = []
        self.packets = []
        self.header_offered = None
        self.violations = []
        self.offered = None

    def step(self, cycle):
        ready = self.rng.random() < self.ready_probability
        self.tready.value = int(ready)
        valid = int(self.tvalid.value)
        if valid:
            beat = (int(self.tdata.value), int(self.tlast.value), int(self.tuser.value))
            if self.offered is not None and self.offered != beat:
                self.violations.append(f"cycle {cycle}: beat changed while offered")
            if not self.beats and self.header_offered is None:
                self.header_offered = cycle
            self.offered = beat
        elif self.offered is not None:
            self.violations.append(f"cycle {cycle}: tvalid dropped before the handshake")
        if valid and ready:
            self.offered = None
            data, last, user = beat
            if user and not last:
                self.violations.append(f"cycle {cycle}: tuser away from tlast")
            self.beats.append(data)
            if last:
                self.packets.append({
                    "header": self.beats[0],
                    "payload": self.beats[1:],
                    "error": bool(user),
                    "offered": self.header_offered,
                    "end": cycle,
                })
                self.beats = []
                self.header_offered = None


class Bench:
    def __init__(self, dut, rng, latency=16):
        self.dut = dut
        self.rng = rng
        self.memory = Memory(rng)
        self.pool = JobPool(rng, self.memory)
        self.slave = ReadSlave(dut, self.memory, latency)
        self.sinks = {CHANNEL: StreamSink(dut, "ch", rng), RE: StreamSink(dut, "re", rng)}
        self.cycle = 0
        self.faults = []
        self.r_beats = []
        self.starts = []
        self.aborts = []
        # Register file model
        self.ring = {"enable": 0, "base": 0, "size": 0, "tail": 0, "halted": 0}
        self.free_slots = SLOTS
        self.release_every = 1
        self.apb_submit = False
        self.submitted = []
        self.halts = []
        self.halt_seen = False
        self.write_faults = {}
        self.job_pulse = None
        self.abort_pulse = None
        self.abort_trigger = None
        self.read_side_valid = []
        self.flush_busy = {}
        self.ring_busy = {}
        self.head_clear = False
        self.re_room = RE_BUFFER_RES
        self.channels_held = 0

    async def start(self):
        dut = self.dut
        await check_reset_held(dut)
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        dut.rst_n.value = 0
        for name in ("ring_enable", "ring_base", "ring_size", "ring_tail", "ring_halted",
                     "ring_slot_free", "ring_submit_accept", "job_start_valid", "job_start_ready",
                     "job_id", "job_layers", "job_group_rbs", "job_group_count", "job_channel_addr",
                     "job_re_addr", "job_slot", "job_placeholder", "job_abort_valid",
                     "job_abort_slot", "ch_tready", "re_tready", "write_fault_valid", "ring_head_clear",
                     "write_fault_code", "write_fault_job_id", "write_fault_group_index"):
            getattr(dut, name).value = 0
        dut.re_room.value = self.re_room
        dut.channels_held.value = self.channels_held

        # Sample the outputs only after a rising edge in reset, because a clock that starts
        # at 1 falls at time zero, before any edge has reset the flops
        await RisingEdge(dut.clk)
        for _ in range(4):
            await self.step()
            self.check_reset_outputs()
        dut.rst_n.value = 1

    def check_reset_outputs(self):
        dut = self.dut
        assert int(dut.m_axi_arvalid.value) == 0, "arvalid in reset"
        assert int(dut.m_axi_rready.value) == 0, "rready in reset"

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut
        in_reset = not int(dut.rst_n.value)

        # Read data handshakes and faults
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
            self.r_beats.append((self.cycle, int(dut.m_axi_rid.value), int(dut.m_axi_rlast.value)))
        if not in_reset:
            assert int(dut.m_axi_rready.value) == 1, f"cycle {self.cycle}: rready low out of reset"
        if int(dut.fault_valid.value):
            self.faults.append((int(dut.fault_code.value), int(dut.fault_job_id.value),
                                int(dut.fault_group_index.value), self.cycle))
        if not GATE_LEVEL:
            self.read_side_valid.append(int(dut.u_read_side.ring_fault.valid.value) or
                                        int(dut.u_read_side.read_fault.valid.value))
        self.flush_busy[self.cycle] = int(dut.flush_busy.value)
        self.ring_busy[self.cycle] = int(dut.ring_busy.value)
        dut.ring_head_clear.value = int(self.head_clear)
        self.head_clear = False
        dut.re_room.value = self.re_room
        dut.channels_held.value = self.channels_held

        # Streams
        for sink in self.sinks.values():
            sink.step(self.cycle)

        # Job start and abort pulses, one cycle each
        dut.job_start_valid.value = 0
        dut.job_start_ready.value = 0
        dut.job_abort_valid.value = 0
        if self.job_pulse is not None:
            job = self.job_pulse
            dut.job_start_valid.value = 1
            dut.job_start_ready.value = 1
            dut.job_id.value = job.job_id
            dut.job_layers.value = job.layers
            dut.job_group_rbs.value = job.rbs
            dut.job_group_count.value = job.groups
            dut.job_channel_addr.value = job.channel_addr
            dut.job_re_addr.value = job.re_addr
            dut.job_slot.value = job.slot
            self.starts.append((self.cycle, job))
            self.job_pulse = None
        if self.abort_trigger is not None and self.abort_trigger[1]():
            self.abort_pulse = self.abort_trigger[0]
            self.abort_trigger = None
        if self.abort_pulse is not None:
            dut.job_abort_valid.value = 1
            dut.job_abort_slot.value = self.abort_pulse
            self.aborts.append((self.cycle, self.abort_pulse))
            self.abort_pulse = None

        # Write-side faults into the merge
        fault = self.write_faults.pop(self.cycle, None)
        dut.write_fault_valid.value = int(fault is not None)
        if fault is not None:
            dut.write_fault_code.value, dut.write_fault_job_id.value, \
                dut.write_fault_group_index.value = fault

        # Register file: firmware pops completions, frees slots, then halt and submit
        if self.release_every and self.free_slots < SLOTS and self.cycle % self.release_every == 0:
            self.free_slots += 1
        if self.halt_seen:
            self.ring["halted"] = 1
            self.halt_seen = False
        if int(dut.ring_halt.value):
            self.halts.append((self.cycle, int(dut.ring_head.value)))
            self.halt_seen = True
        accept = (int(dut.ring_submit_valid.value) and self.free_slots > 0 and not self.apb_submit
                  and not in_reset)
        dut.ring_submit_accept.value = int(accept)
        if accept:
            image = int(dut.ring_submit_image.value)
            self.submitted.append((self.cycle, int(dut.ring_head.value), image))
            self.free_slots -= 1
        for name, value in self.ring.items():
            getattr(dut, f"ring_{name}").value = value
        dut.ring_slot_free.value = int(self.free_slots > 0)

    async def run_until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            await self.step()
            assert self.cycle - start < limit, f"{what}: no progress in {limit} cycles"

    def check_protocol(self):
        violations = self.slave.violations + [v for s in self.sinks.values() for v in s.violations]
        assert not violations, "; ".join(violations[:5])

    # Job traffic as ingest takes it: the next job starts once the previous input is in

    async def run_jobs(self, jobs, limit=200000):
        for job in jobs:
            counts = {kind: len(self.sinks[kind].packets) for kind in (CHANNEL, RE)}
            self.job_pulse = job
            await self.step()
            await self.run_until(
                lambda: all(len(self.sinks[k].packets) >= counts[k] + job.groups for k in counts),
                limit, f"job {job.job_id}")

    def check_packets(self, jobs, first=None):
        """Compare every packet with the descriptor and memory, in order."""
        for kind in (CHANNEL, RE):
            packets = self.sinks[kind].packets[first[kind] if first else 0:]
            expected = [(job, group) for job in jobs for group in range(job.groups)]
            assert len(packets) == len(expected), \
                f"stream {kind}: {len(packets)} packets, expected {len(expected)}"
            for packet, (job, group) in zip(packets, expected):
                header, payload, error = expected_packet(self.memory, job, kind, group)
                where = f"stream {kind}, job {job.job_id}, group {group}"
                assert packet["header"] == header, \
                    f"{where}: header {packet['header']:#x}, expected {header:#x}"
                assert len(packet["payload"]) == len(payload), f"{where}: payload length"
                mismatch = [i for i, (a, b) in enumerate(zip(packet["payload"], payload)) if a != b]
                assert not mismatch, f"{where}: payload differs at beats {mismatch[:8]}"
                assert packet["error"] == error, f"{where}: tuser {packet['error']}, expected {error}"


def _bench(dut, latency=16, seed_offset=0):
    rng = random.Random(cocotb.RANDOM_SEED + seed_offset)
    return Bench(dut, rng, latency)


# Descriptor ring


def _descriptor(rng, job_id):
    words = [rng.getrandbits(32) for _ in range(16)]
    words[0] = (words[0] & ~0xFF) | job_id
    return b"".join(word.to_bytes(4, "little") for word in words)


async def _fill_ring(bench, base, size, count, written):
    """Write count descriptors at the tail and publish the new tail."""
    for _ in range(count):
        index = bench.ring["tail"]
        payload = _descriptor(bench.rng, len(written) & 0xFF)
        bench.memory.write(base + DESC_BYTES * (index % size), payload)
        written.append((index, payload))
        bench.ring["tail"] = (index + 1) % (2 * size)


async def _fetch_ring(bench, size, total, batch, release_every=1, tail_during_fetch=False):
    bench.release_every = release_every
    base = bench.pool.buffer(size * DESC_BYTES, offset=0)
    bench.ring.update(base=base, size=size, enable=1)
    written = []
    submitted_before = len(bench.submitted)
    tail_moves = 0
    while len(written) < total:
        pending = (bench.ring["tail"] - int(bench.dut.ring_head.value)) % (2 * size)
        room = min(size - pending, total - len(written), batch)
        if room > 0 and not (tail_during_fetch and pending):
            await _fill_ring(bench, base, size, room, written)
        await bench.step()
        # Publish one more entry while a descriptor read is in flight
        if tail_during_fetch and int(bench.dut.u_read_side.u_ring.state.value) == 1 and \
                len(written) < total and (bench.ring["tail"] - int(bench.dut.ring_head.value)) \
                % (2 * size) < size:
            await _fill_ring(bench, base, size, 1, written)
            tail_moves += 1
    await bench.run_until(lambda: len(bench.submitted) - submitted_before == total, 40 * total + 400,
                          "ring drain")
    for _ in range(20):
        await bench.step()
    bench.release_every = 1
    got = bench.submitted[submitted_before:]
    assert len(got) == total, f"{len(got)} descriptors entered, expected {total}"
    for (cycle, head, image), (index, payload) in zip(got, written):
        assert head == index, f"cycle {cycle}: descriptor entered at head {head}, expected {index}"
        assert image == int.from_bytes(payload, "little"), f"entry {index}: image differs"
    head = int(bench.dut.ring_head.value)
    assert head == bench.ring["tail"], f"RING_HEAD {head}, expected the tail {bench.ring['tail']}"
    ring_reads = [r for r in bench.slave.requests if r["id"] == ID_RING]
    for request in ring_reads[-total:]:
        assert request["len"] == DESC_LEN
        assert base <= request["addr"] < base + size * DESC_BYTES
    return tail_moves


def _one_ring_read_at_a_time(bench):
    """At most one descriptor read is in flight on the bus."""
    requests = [r["cycle"] for r in bench.slave.requests if r["id"] == ID_RING]
    lasts = [c for c, rid, last in bench.r_beats if rid == ID_RING and last]
    for index, cycle in enumerate(requests[1:], start=1):
        assert len([c for c in lasts if c < cycle]) >= index, \
            f"descriptor read {index} issued at cycle {cycle} before the previous one ended"


@cocotb.test()
async def ring_fetch(dut):
    """Ring sizes 1 and 256 with wrap, RING_TAIL written during a fetch, and slot back-pressure."""
    bench = _bench(dut, latency=6)
    await bench.start()

    # Size 1: every descriptor lands in entry 0, and the count wraps at 2
    await _fetch_ring(bench, size=1, total=5, batch=1)
    dut._log.info("ring_fetch: size 1, 5 descriptors entered, RING_HEAD %d",
                  int(dut.ring_head.value))

    # Size 256, more than twice round, with slots released slowly
    bench.ring.update(enable=0)
    await bench.step()
    bench.ring["tail"] = int(dut.ring_head.value)
    await _fetch_ring(bench, size=256, total=600, batch=40, release_every=3)
    dut._log.info("ring_fetch: size 256, 600 descriptors entered, RING_HEAD %d",
                  int(dut.ring_head.value))

    # RING_TAIL moves while a descriptor read is in flight
    moves = await _fetch_ring(bench, size=256, total=12, batch=1, tail_during_fetch=True)
    assert moves > 0, "no tail write landed during a descriptor read"
    dut._log.info("ring_fetch: %d tail writes during descriptor reads", moves)

    # An invalid size fetches nothing
    requests = len(bench.slave.requests)
    bench.ring.update(size=3, tail=(bench.ring["tail"] + 1) % 512)
    for _ in range(100):
        await bench.step()
    assert len(bench.slave.requests) == requests, "a descriptor was read with RING_SIZE 3"
    bench.ring.update(size=256, tail=int(dut.ring_head.value))

    # No free slot when the data arrives: the descriptor waits, the APB submit goes first
    base = bench.ring["base"]
    written = []
    await _fill_ring(bench, base, 256, 1, written)
    await bench.run_until(lambda: int(dut.u_read_side.u_ring.state.value) == 1, 100, "fetch start")
    bench.release_every = 0
    bench.free_slots = 0
    await bench.run_until(lambda: int(dut.ring_submit_valid.value), 200, "descriptor held")
    entered = len(bench.submitted)
    for _ in range(30):
        await bench.step()
    assert len(bench.submitted) == entered, "descriptor entered without a free slot"
    bench.apb_submit = True
    bench.free_slots = 1
    for _ in range(3):
        await bench.step()
    assert len(bench.submitted) == entered, "ring descriptor entered in an APB submit cycle"
    bench.apb_submit = False
    await bench.run_until(lambda: len(bench.submitted) == entered + 1, 20, "held descriptor")
    assert bench.submitted[-1][2] == int.from_bytes(written[0][1], "little")

    # Clearing RING_ENABLE during a read still enters that descriptor, then stops
    bench.release_every = 1
    bench.free_slots = SLOTS
    await _fill_ring(bench, base, 256, 3, written)
    await bench.run_until(lambda: int(dut.u_read_side.u_ring.state.value) == 1, 100, "fetch start")
    bench.ring["enable"] = 0
    for _ in range(200):
        await bench.step()
    assert len(bench.submitted) == entered + 2, "RING_ENABLE clear did not stop after one read"
    bench.ring["enable"] = 1
    await bench.run_until(lambda: len(bench.submitted) == entered + 4, 400, "ring restart")

    _one_ring_read_at_a_time(bench)
    bench.check_protocol()
    assert not bench.faults and not bench.halts, f"unexpected faults {bench.faults}"


async def _three_entries(bench, size, written, wait=0):
    """Fetch three descriptors, the first held off the slot for wait cycles after its data."""
    dut = bench.dut
    base = bench.pool.buffer(size * DESC_BYTES, offset=0)
    bench.ring.update(base=base, size=size, enable=1)
    bench.apb_submit = wait > 0
    await _fill_ring(bench, base, size, 3, written)
    await bench.run_until(lambda: int(dut.ring_submit_valid.value), 2000, "first descriptor")
    for _ in range(wait):
        await bench.step()
    bench.apb_submit = False
    await bench.run_until(lambda: len(bench.submitted) == 3, 4000, "three entries")
    for _ in range(20):
        await bench.step()
    return base


@cocotb.test()
async def ring_busy(dut):
    """RING_CTRL.BUSY spans each descriptor read and its wait for a slot, and clears when idle."""
    bench = _bench(dut, latency=20, seed_offset=9)
    await bench.start()
    await _three_entries(bench, 8, [], wait=30)
    requests = [r["cycle"] for r in bench.slave.requests if r["id"] == ID_RING]
    entries = [cycle for cycle, _, _ in bench.submitted]
    assert len(requests) == 3 and entries[0] - requests[0] > 30, "the first descriptor did not wait"
    for request, entry in zip(requests, entries):
        low = [c for c in range(request - 1, entry + 1) if not bench.ring_busy[c]]
        assert not low, f"BUSY clear at cycles {low[:4]} between the read at {request} and its entry"
    idle = [c for c in range(entries[-1] + 1, bench.cycle + 1) if bench.ring_busy[c]]
    assert not idle, f"BUSY set at cycles {idle[:4]} with the ring empty"
    bench.check_protocol()
    dut._log.info("ring_busy: BUSY from the reads at %s to the entries at %s", requests, entries)


@cocotb.test()
async def ring_head_clear(dut):
    """A head clear with the ring stopped sets RING_HEAD to zero, and the fetch restarts at entry 0."""
    bench = _bench(dut, latency=20, seed_offset=10)
    await bench.start()
    size = 8
    written = []
    base = await _three_entries(bench, size, written)
    bench.ring["enable"] = 0
    await bench.step()
    assert int(dut.ring_head.value) == 3
    bench.head_clear = True
    await bench.step()
    await bench.step()
    assert int(dut.ring_head.value) == 0, f"RING_HEAD {int(dut.ring_head.value)} after the clear"

    # Firmware then writes RING_TAIL, and the fetch starts again from entry 0
    bench.ring["tail"] = 0
    await _fill_ring(bench, base, size, 2, written)
    bench.ring["enable"] = 1
    await bench.run_until(lambda: len(bench.submitted) == 5, 4000, "entries after the clear")
    heads = [head for _, head, _ in bench.submitted[3:]]
    assert heads == [0, 1], f"entries at heads {heads} after the clear"
    for (_, _, image), (_, payload) in zip(bench.submitted[3:], written[3:]):
        assert image == int.from_bytes(payload, "little"), "descriptor image differs after the clear"
    addresses = [r["addr"] for r in bench.slave.requests if r["id"] == ID_RING][3:]
    assert addresses == [base, base + DESC_BYTES], f"reads at {[hex(a) for a in addresses]}"
    bench.check_protocol()
    dut._log.info("ring_head_clear: RING_HEAD cleared and the ring restarted at entry 0")

@cocotb.test()
async def ring_read_error(dut):
    """An error on a descriptor beat halts the ring; clearing HALTED reads the entry again."""
    bench = _bench(dut, latency=10, seed_offset=1)
    await bench.start()
    size = 8
    base = bench.pool.buffer(size * DESC_BYTES, offset=0)
    bench.ring.update(base=base, size=size, enable=1)
    written = []
    await _fill_ring(bench, base, size, 5, written)
    failing = 2
    bench.memory.errors.add((base + failing * DESC_BYTES + 3 * BEAT_BYTES) // BEAT_BYTES)

    await bench.run_until(lambda: bench.halts, 400, "halt")
    halt_cycle, head = bench.halts[0]
    assert head == failing, f"halted at RING_HEAD {head}, expected {failing}"
    assert len(bench.submitted) == failing, f"{len(bench.submitted)} entered before the halt"
    for _ in range(50):
        await bench.step()
    assert int(dut.ring_head.value) == failing
    ring_reads = [r for r in bench.slave.requests if r["id"] == ID_RING]
    assert len(ring_reads) == failing + 1, "a descriptor was read while halted"
    assert [f[:3] for f in bench.faults] == [(FAULT_RING_FETCH, 0, failing)], bench.faults

    # Repair the entry and clear HALTED
    bench.memory.errors.clear()
    bench.ring["halted"] = 0
    await bench.run_until(lambda: len(bench.submitted) == 5, 400, "refetch")
    for (cycle, head, image), (index, payload) in zip(bench.submitted, written):
        assert head == index and image == int.from_bytes(payload, "little"), f"entry {index}"
    _one_ring_read_at_a_time(bench)
    bench.check_protocol()


@cocotb.test()
async def fault_merge(dut):
    """A ring fault meets write-side faults: nothing is lost and the lower code goes first."""
    bench = _bench(dut, latency=10, seed_offset=2)
    await bench.start()
    size = 4
    base = bench.pool.buffer(size * DESC_BYTES, offset=0)
    written = []
    await _fill_ring(bench, base, size, 1, written)
    bench.memory.errors.add((base + 3 * BEAT_BYTES) // BEAT_BYTES)

    # Find the cycle of the ring fault on a first run, then replay it with write faults
    bench.ring.update(base=base, size=size, enable=1)
    start = bench.cycle
    await bench.run_until(lambda: bench.faults, 400, "ring fault")
    ring_offset = next(i for i, v in enumerate(bench.read_side_valid) if v) + 1 - start
    dut._log.info("fault_merge: the read-side fault reaches the merge %d cycles after enable",
                  ring_offset)
    bench.dut.rst_n.value = 0
    bench.slave.abandon()
    bench.ring.update(enable=0, halted=0, tail=0)
    for _ in range(3):
        await bench.step()
    bench.dut.rst_n.value = 1
    bench.faults.clear()
    bench.read_side_valid.clear()
    await bench.step()
    await _fill_ring(bench, base, size, 1, written)
    bench.ring.update(enable=1)
    start = bench.cycle
    injected = []
    for delta in (-3, -1, 0, 2, 3):
        fault = (FAULT_BUS_ERROR if delta != 2 else 3, 0x40 + delta + 3, delta + 3)
        bench.write_faults[start + ring_offset + delta] = fault
        injected.append(fault)
    await bench.run_until(lambda: len(bench.faults) == len(injected) + 1, 400, "merged faults")
    for _ in range(10):
        await bench.step()
    seen = [f[:3] for f in bench.faults]
    assert len(seen) == len(injected) + 1, seen
    assert [f for f in seen if f[0] != FAULT_RING_FETCH] == injected, "write-side order lost"
    ring_position = seen.index((FAULT_RING_FETCH, 0, 0))
    # The write fault of the same cycle has the lower code, so it leaves first
    same_cycle = injected[2]
    assert seen.index(same_cycle) < ring_position, f"order {seen}"
    dut._log.info("fault_merge: order %s", [f[0] for f in seen])
    bench.check_protocol()


# Group reads


@cocotb.test()
async def group_reads(dut):
    """Random jobs with throttled AR and R channels and random stream back-pressure."""
    bench = _bench(dut, latency=24, seed_offset=3)
    await bench.start()
    bench.slave.throttle(bench.rng, ar_busy=0.5, r_busy=0.3)
    for sink in bench.sinks.values():
        sink.ready_probability = 0.6
    jobs = [bench.pool.job() for _ in range(8)]
    jobs.append(bench.pool.job(layers=8, rbs=4, groups=3))
    jobs.append(bench.pool.job(layers=1, rbs=2, groups=6))
    await bench.run_jobs(jobs)
    bench.check_packets(jobs)
    bench.check_protocol()
    assert not bench.faults, bench.faults
    dut._log.info("group_reads: %d jobs, %d packets per stream, %d bursts", len(jobs),
                  len(bench.sinks[RE].packets), len(bench.slave.requests))


@cocotb.test()
async def read_errors(dut):
    """An error beat in a channel burst and in RE bursts: zero data, tuser on tlast, one fault."""
    bench = _bench(dut, latency=20, seed_offset=4)
    await bench.start()
    job = bench.pool.job(layers=4, rbs=4, groups=3)
    memory = bench.memory
    memory.errors.add((job.address(CHANNEL, 0) + 2 * BEAT_BYTES) // BEAT_BYTES)
    memory.errors.add((job.address(RE, 1) + 20 * BEAT_BYTES) // BEAT_BYTES)
    memory.errors.add((job.address(RE, 1) + 70 * BEAT_BYTES) // BEAT_BYTES)
    memory.errors.add((job.address(RE, 2) + 95 * BEAT_BYTES) // BEAT_BYTES)
    await bench.run_jobs([job])
    for _ in range(20):
        await bench.step()
    bench.check_packets([job])
    faults = [f[:3] for f in bench.faults]
    expected = [(FAULT_BUS_ERROR, job.job_id, 0), (FAULT_BUS_ERROR, job.job_id, 1),
                (FAULT_BUS_ERROR, job.job_id, 2)]
    assert faults == expected, f"faults {faults}, expected {expected}"
    errors = [[p["error"] for p in bench.sinks[kind].packets] for kind in (CHANNEL, RE)]
    assert errors == [[True, False, False], [False, True, True]], errors
    bench.check_protocol()


def _channel_reads(bench, job, group):
    address = job.address(CHANNEL, group)
    return [r for r in bench.slave.requests if r["id"] == ID_DATA and r["addr"] == address]


async def _paced_at(bench, job, group, needed, what):
    """Hold the RE room one RE short of needed and check that the channel of group is not
    read, then give that RE and check that it is."""
    dut = bench.dut
    bench.re_room = needed - 1
    for _ in range(300):
        await bench.step()
    assert not _channel_reads(bench, job, group), f"{what}: channel read with {needed - 1} REs of room"
    bench.re_room = needed
    await bench.run_until(lambda: _channel_reads(bench, job, group), 40, f"{what}: channel read")
    dut._log.info("channel_paced: %s read with %d REs of room, not with %d", what, needed, needed - 1)


@cocotb.test()
async def channel_paced(dut):
    """A group's channel is read only once the RE buffer has room for its REs, the RE beats
    that the DMA holds and the spare REs."""
    bench = _bench(dut, latency=12, seed_offset=9)
    bench.re_room = 0
    await bench.start()
    bench.sinks[RE].ready_probability = 0.0
    job = bench.pool.job(layers=8, rbs=2, groups=2, channel_offset=0, re_offset=0)
    group_res = 12 * job.rbs
    bench.job_pulse = job

    # Nothing is held at the first group
    await _paced_at(bench, job, 0, group_res + RE_ROOM_SPARE, "group 0")

    # The RE packet of group 0 stays whole in the stream buffer, as ingest takes nothing
    held = group_res * RE_BEATS
    first, end = job.address(RE, 0), job.address(RE, 1)
    requested = lambda: sum(  # noqa: E731
        r["len"] + 1 for r in bench.slave.requests if r["id"] == ID_DATA and first <= r["addr"] < end
    )
    await bench.run_until(lambda: requested() == held, 200, "RE bursts of group 0")
    needed = -(-held // RE_BEATS) + group_res + RE_ROOM_SPARE
    await _paced_at(bench, job, 1, needed, "group 1")

    bench.sinks[RE].ready_probability = 1.0
    bench.re_room = RE_BUFFER_RES
    await bench.run_until(lambda: len(bench.sinks[RE].packets) == job.groups, 2000, "both RE packets")
    bench.check_packets([job])
    bench.check_protocol()
    assert not bench.faults, bench.faults


def _burst_plan(job):
    """Bursts of a job in issue order: at most 16 beats, within the packet and the 4 KB page."""
    plan = []
    for group in range(job.groups):
        for kind in (CHANNEL, RE):
            address = job.address(kind, group)
            left = job.size(kind) // BEAT_BYTES
            first = True
            while left:
                beats = min(BURST_MAX, left, (PAGE_BYTES - address % PAGE_BYTES) // BEAT_BYTES)
                plan.append({"kind": kind, "group": group, "first": first, "addr": address,
                             "beats": beats})
                address += beats * BEAT_BYTES
                left -= beats
                first = False
    return plan


class CountLog:
    """Per-cycle record of channels_held, the AR channel and the channel sink.

    Cycle n is the bench step at falling edge n. An input driven there is sampled at the
    next rising edge, and an output seen there was set at the rising edge before it.
    """

    def __init__(self, bench):
        self.bench = bench
        self.held = {}
        self.offers = {}
        self.ends = {}
        self.payload = {}
        self.ar_stalls = []

    async def tick(self):
        bench = self.bench
        dut = bench.dut
        sink = bench.sinks[CHANNEL]
        held = bench.channels_held
        packets = len(sink.packets)
        await bench.step()
        n = bench.cycle
        self.held[n] = held
        self.ends[n] = len(sink.packets) - packets
        self.payload[n] = sum(len(p["payload"]) for p in sink.packets) + max(len(sink.beats) - 1, 0)

        # Every address is taken in the cycle it is offered, so one cycle is one burst
        if int(dut.m_axi_arvalid.value):
            if not int(dut.m_axi_arready.value):
                self.ar_stalls.append(n)
            self.offers[n] = (int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value),
                              int(dut.m_axi_arlen.value) + 1)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    def offered(self, address):
        return [n for n, (_, addr, _) in self.offers.items() if addr == address]


def _check_channel_count(log, job, start_cycle):
    """Check every burst of job against the channel count rule, from the log.

    The count is rebuilt from the bench's own records: a channel packet counts from the
    cycle after its first burst's decision, which is the cycle its address is offered,
    until the cycle after its tlast handshake. A burst offered in cycle c was decided in
    cycle c - 1, because the engine registers its address.
    """
    bench = log.bench
    dut = bench.dut
    assert not log.ar_stalls, f"arready low at cycles {log.ar_stalls[:4]}"
    plan = _burst_plan(job)
    offers = sorted(log.offers.items())
    assert [(rid, addr, beats) for _, (rid, addr, beats) in offers] == \
        [(ID_DATA, burst["addr"], burst["beats"]) for burst in plan], "bursts differ from the plan"
    first, last = min(log.held), max(log.held)
    for burst, (cycle, _) in zip(plan, offers):
        burst["decided"] = cycle - 1

    # Running totals by cycle
    firsts, ends, ch_beats, data_offers, data_lasts = {}, {}, {}, {}, {}
    offered_first = {b["decided"] + 1 for b in plan if b["kind"] == CHANNEL and b["first"]}
    ch_offers = {b["decided"] + 1: b["beats"] for b in plan if b["kind"] == CHANNEL}
    lasts = [c for c, rid, is_last in bench.r_beats if rid == ID_DATA and is_last]
    totals = [0, 0, 0, 0, 0]
    for n in range(first, last + 1):
        totals[0] += n in offered_first
        totals[1] += log.ends[n]
        totals[2] += ch_offers.get(n, 0)
        totals[3] += n in log.offers
        totals[4] += lasts.count(n)
        firsts[n], ends[n], ch_beats[n], data_offers[n], data_lasts[n] = totals

    def packets(n):
        return firsts[n] - ends.get(n - 1, 0)

    def total(n):
        return log.held[n] + packets(n)

    def ready(n, beats):
        in_flight = data_offers[n] - data_lasts.get(n - 2, 0)
        room = CH_BUFFER_BEATS - (ch_beats[n] - log.payload.get(n - 1, 0) // 2)
        return in_flight < READS_OUTSTANDING and room >= beats

    # No channel packet starts at or above the limit, and each starts in the first cycle
    # below it once nothing else holds it
    late, early, exact, held_cycles = [], [], [], 0
    previous = None
    for burst in plan:
        decided = burst["decided"]
        if burst["kind"] == CHANNEL and burst["first"]:
            if total(decided) >= CHANNELS_AHEAD:
                early.append((burst["group"], decided, log.held[decided], packets(decided)))

            # A burst is sized in the cycle after the previous issue and issued at the
            # earliest in the next. One cycle more is left as margin.
            window = start_cycle + 4 if previous is None else previous["decided"] + 3
            ready_from = next((n for n in range(window, decided + 1) if ready(n, burst["beats"])),
                              None)
            if ready_from is not None:
                expected = next((n for n in range(ready_from, decided + 1)
                                 if total(n) < CHANNELS_AHEAD), None)
                if expected is not None and expected != decided:
                    late.append((burst["group"], expected, decided))
                elif expected is not None and expected > ready_from:
                    held_cycles += expected - ready_from
                    exact.append((burst["group"], ready_from, decided))
        previous = burst
    assert not early, f"channel packets started at the limit (group, cycle, held, packets): {early}"
    assert not late, f"channel packets started late (group, expected, decided): {late}"

    # RE bursts and a split channel packet's second burst go at or above the limit
    re_over = [b for b in plan if b["kind"] == RE and total(b["decided"]) >= CHANNELS_AHEAD]
    later_over = [b for b in plan
                  if b["kind"] == CHANNEL and not b["first"] and total(b["decided"]) >= CHANNELS_AHEAD]
    dut._log.info("channel_count: %d channel packets held by the count alone for %d cycles, "
                  "each started in the first cycle below the limit: %s", len(exact), held_cycles,
                  [(group, decided) for group, _, decided in exact])
    dut._log.info("channel_count: %d RE bursts and %d later channel bursts issued at or above "
                  "the limit", len(re_over), len(later_over))
    assert len(exact) >= 4, f"only {len(exact)} channel packets were held by the count alone"
    assert re_over, "no RE burst was issued at or above the limit"
    assert later_over, "no later channel burst was issued at or above the limit"


@cocotb.test()
async def channel_count(dut):
    """A channel packet's first burst waits while the channel packets queued or sent plus
    channels_held reach 2, and goes in the first cycle below that. RE bursts and the later
    bursts of a channel packet split at a 4 KB page do not wait."""
    bench = _bench(dut, latency=12, seed_offset=11)
    log = CountLog(bench)
    channel = bench.sinks[CHANNEL]
    bench.channels_held = 2
    await bench.start()
    channel.ready_probability = 0.0

    # Group 2's channel packet crosses a 4 KB page, 8 beats on each side
    job = bench.pool.job(layers=8, rbs=2, groups=6, channel_offset=PAGE_BYTES - 640, re_offset=0)
    plan = _burst_plan(job)
    assert [b["beats"] for b in plan if b["kind"] == CHANNEL and b["group"] == 2] == [8, 8]

    def requested(kind, group):
        return [n for b in plan if b["kind"] == kind and b["group"] == group
                for n in log.offered(b["addr"])]

    # Two groups held ahead of the QRD: nothing is read
    bench.job_pulse = job
    await log.tick()
    start_cycle = bench.cycle
    await log.run(120)
    assert not log.offers, "a burst was read with channels_held at 2"
    dut._log.info("channel_count: channels_held 2, no read in 120 cycles")

    # One held: group 0 is read, and group 1 waits behind its unsent packet
    bench.channels_held = 1
    await log.run(150)
    assert len(requested(CHANNEL, 0)) == 1 and len(requested(RE, 0)) == 3, "group 0 not read"
    assert not requested(CHANNEL, 1), "group 1 read with one packet and one channel held"
    dut._log.info("channel_count: channels_held 1, group 0 read, group 1 held")

    # None held: group 1 is read, and group 2 waits behind two packets
    bench.channels_held = 0
    await log.run(150)
    assert requested(CHANNEL, 1) and len(requested(RE, 1)) == 3, "group 1 not read"
    assert not requested(CHANNEL, 2), "group 2 read with two packets unsent"
    dut._log.info("channel_count: channels_held 0, group 1 read, group 2 held")

    # Send group 0's packet only: group 2 is read whole, its second burst at the limit
    channel.ready_probability = 1.0
    while not channel.packets:
        await log.tick()
    channel.ready_probability = 0.0
    await log.run(150)
    assert len(requested(CHANNEL, 2)) == 2 and len(requested(RE, 2)) == 3, "group 2 not read"
    assert not requested(CHANNEL, 3), "group 3 read with two packets unsent"
    dut._log.info("channel_count: group 0 sent, group 2 read in two bursts, group 3 held")

    # Three held and every packet sent: group 3 waits with the buffer empty
    bench.channels_held = 3
    channel.ready_probability = 1.0
    await log.run(200)
    assert len(channel.packets) == 3, "channel packets of groups 1 and 2 not sent"
    assert not requested(CHANNEL, 3), "group 3 read with channels_held at 3"
    dut._log.info("channel_count: channels_held 3, group 3 held with nothing queued")

    # One held, then none, to the end of the job
    bench.channels_held = 1
    await log.run(150)
    assert requested(CHANNEL, 3), "group 3 not read"
    bench.channels_held = 0
    limit = bench.cycle + 3000
    while len(bench.sinks[RE].packets) < job.groups or len(channel.packets) < job.groups:
        await log.tick()
        assert bench.cycle < limit, "job not finished"
    await log.run(20)

    _check_channel_count(log, job, start_cycle)
    bench.check_packets([job])

    # Abort a job whose first channel waits on the count: nothing of it is read, and the
    # next job runs once channels_held falls
    counts = {kind: len(bench.sinks[kind].packets) for kind in (CHANNEL, RE)}
    requests = len(bench.slave.requests)
    aborted = bench.pool.job(layers=4, rbs=3, groups=2)
    after = bench.pool.job(layers=2, rbs=2, groups=3)
    bench.channels_held = 2
    bench.job_pulse = aborted
    await log.run(60)
    bench.abort_pulse = aborted.slot
    await bench.step()
    abort_cycle = bench.cycle
    await bench.step()
    assert bench.flush_busy[abort_cycle + 1], "no drain after the abort"
    await bench.run_until(lambda: not int(dut.flush_busy.value), 50, "drain after the abort")
    bench.job_pulse = after
    await bench.step()
    for _ in range(100):
        await bench.step()
    assert len(bench.slave.requests) == requests, "the next job read with channels_held at 2"
    bench.channels_held = 1
    await bench.run_until(lambda: all(len(bench.sinks[k].packets) == counts[k] + after.groups
                                      for k in counts), 3000, "job after the abort")
    stray = [r for r in bench.slave.requests[requests:]
             if any(lo <= r["addr"] < hi for lo, hi in aborted.ranges())]
    assert not stray, f"reads of the aborted job: {stray[:2]}"
    bench.check_packets([after], counts)
    dut._log.info("channel_count: job aborted while its channel waited, next job read after it")
    bench.check_protocol()
    assert not bench.faults, bench.faults


@cocotb.test()
async def page_splits(dut):
    """Buffers that start just below a 4 KB boundary split their bursts there."""
    bench = _bench(dut, latency=12, seed_offset=5)
    await bench.start()
    jobs = [
        bench.pool.job(layers=8, rbs=4, groups=3, channel_offset=PAGE_BYTES - 48,
                       re_offset=PAGE_BYTES - 16),
        bench.pool.job(layers=3, rbs=2, groups=5, channel_offset=PAGE_BYTES - 96,
                       re_offset=PAGE_BYTES - 400),
    ]
    await bench.run_jobs(jobs)
    bench.check_packets(jobs)
    bench.check_protocol()
    ends = [r for r in bench.slave.requests
            if (r["addr"] + (r["len"] + 1) * BEAT_BYTES) % PAGE_BYTES == 0 and r["len"] + 1 < BURST_MAX]
    assert len(ends) >= 4, "no short burst ended on a 4 KB boundary"
    dut._log.info("page_splits: %d bursts cut at a 4 KB boundary", len(ends))


async def _measure_rate(bench, latency):
    dut = bench.dut
    bench.slave.latency = latency
    groups = 24
    job = bench.pool.job(layers=8, rbs=2, groups=groups)
    peak = 0

    async def watch():
        nonlocal peak
        while True:
            await FallingEdge(dut.clk)
            peak = max(peak, int(dut.u_read_side.u_read.inflight_count.value))

    watcher = cocotb.start_soon(watch())
    first = {kind: len(bench.sinks[kind].packets) for kind in (CHANNEL, RE)}
    await bench.run_jobs([job])
    watcher.cancel()
    bench.check_packets([job], first)
    bench.check_protocol()
    ends = [p["end"] for p in bench.sinks[RE].packets[first[RE]:]]
    skip = 4
    per_group = (ends[-1] - ends[skip - 1]) / (groups - skip)
    target = 12 * job.rbs * RE_INTERVAL
    dut._log.info(
        "sustained_rate: read latency %d, %.1f cycles per 2-RB 8-layer group (target %d), "
        "%d bursts in flight at most", latency, per_group, target, peak)
    assert per_group <= target, f"{per_group:.1f} cycles per group, target {target}"
    assert peak > 4, f"only {peak} bursts in flight"


@cocotb.test()
async def sustained_rate(dut):
    """Read latency 64 and 128 with the sinks always ready: one group per 192 cycles or better."""
    bench = _bench(dut, seed_offset=6)
    await bench.start()
    await _measure_rate(bench, 64)
    await _measure_rate(bench, 128)


async def _abort_case(bench, job, after, trigger, what):
    """Abort job when trigger() holds, start the next job at once, and check both."""
    dut = bench.dut
    first = {kind: len(bench.sinks[kind].packets) for kind in (CHANNEL, RE)}
    requests_before = len(bench.slave.requests)
    bench.job_pulse = job
    await bench.step()
    bench.abort_trigger = (job.slot, trigger)
    await bench.run_until(lambda: bench.abort_trigger is None, 20000, f"{what}: trigger")
    abort_cycle = bench.aborts[-1][0]
    bench.job_pulse = after
    await bench.step()
    await bench.run_until(lambda: not int(dut.flush_busy.value), 20000, f"{what}: drain")
    flush_end = bench.cycle
    last_old_beat = max(cycle for cycle, rid, _ in bench.r_beats if rid == ID_DATA)
    await bench.run_until(lambda: all(len(bench.sinks[k].packets) > first[k] and
                                      bench.sinks[k].packets[-1]["header"] & 0xFF == after.job_id
                                      and (bench.sinks[k].packets[-1]["header"] >> 8) & 0xFFFF
                                      == after.groups - 1 for k in first),
                          40000, f"{what}: next job")
    for _ in range(50):
        await bench.step()
    bench.check_protocol()

    # No read of the aborted job after the abort. The bench's cycle n ends at rising edge
    # n + 1, and the slave counts a request at the edge after its address handshake. The
    # abort is taken at edge abort_cycle + 1, and an address already offered then must stay
    # until its handshake, so such a burst shows by abort_cycle + 2.
    requests = bench.slave.requests[requests_before:]
    old_ranges = job.ranges()

    def old(request):
        return any(lo <= request["addr"] < hi for lo, hi in old_ranges)

    late = [r for r in requests if r["id"] == ID_DATA and r["cycle"] > abort_cycle + 2 and old(r)]
    assert not late, f"{what}: reads of the aborted job after the abort: {late[:3]}"

    # The last beat of the aborted job is taken at edge last_old_beat + 1, and the next job's
    # first address handshake must come after it
    new_reads = [r["cycle"] for r in requests if r["id"] == ID_DATA and not old(r)]
    assert new_reads and min(new_reads) - 1 > last_old_beat + 1, \
        f"{what}: next job read before the drain ended"

    # Packets of the aborted job: only those begun by the abort, each whole, with the data
    # of the beats that were read and zero for the beats never requested
    requested = set()
    for request in requests:
        if request["id"] == ID_DATA:
            for beat in range(request["len"] + 1):
                requested.add(request["addr"] + beat * BEAT_BYTES)
    filled = 0
    for kind in (CHANNEL, RE):
        packets = bench.sinks[kind].packets[first[kind]:]
        cut = [p for p in packets if p["header"] & 0xFF == job.job_id]
        rest = [p for p in packets if p["header"] & 0xFF == after.job_id]
        assert len(cut) + len(rest) == len(packets)
        assert len(cut) < job.groups, f"{what}: stream {kind}: the aborted job was not cut"
        for group, packet in enumerate(cut):
            where = f"{what}: stream {kind} group {group}"
            header, payload, _ = expected_packet(bench.memory, job, kind, group)
            assert packet["header"] == header, f"{where}: header"
            assert len(packet["payload"]) == len(payload), f"{where}: length"
            address = job.address(kind, group)
            unread = [i for i in range(len(payload))
                      if address + (i // 2) * BEAT_BYTES not in requested]
            fill = [0 if i in unread else value for i, value in enumerate(payload)]
            mismatch = [i for i, (a, b) in enumerate(zip(packet["payload"], fill)) if a != b]
            assert not mismatch, f"{where}: payload differs at {mismatch[:8]}"
            assert packet["offered"] <= abort_cycle + 1, \
                f"{where}: header offered at {packet['offered']}, abort at {abort_cycle}"
            if unread:
                filled += 1
                dut._log.info("%s: stream %d group %d ends with %d zero beats", what, kind,
                              group, len(unread))
        dut._log.info("%s: stream %d carried %d of %d packets of the aborted job", what, kind,
                      len(cut), job.groups)
    bench.check_packets([after], {k: len(bench.sinks[k].packets) - after.groups for k in first})

    # The flush holds ingest off from the cycle after the abort until the last packet begun
    # has ended and the last read issued for the job has arrived
    last_cut_beat = max((p["end"] for kind in (CHANNEL, RE)
                         for p in bench.sinks[kind].packets[first[kind]:]
                         if p["header"] & 0xFF == job.job_id), default=abort_cycle)
    held_until = max(last_cut_beat, last_old_beat)
    low = [c for c in range(abort_cycle + 1, held_until + 1) if not bench.flush_busy[c]]
    assert not low, f"{what}: flush low at cycles {low[:5]} before the job's input was complete"
    assert flush_end > held_until, f"{what}: flush ended at {flush_end}, input ended at {held_until}"
    dut._log.info("%s: flush from cycle %d to %d, last beat of the aborted job at %d", what,
                  abort_cycle + 1, flush_end, held_until)
    return filled


@cocotb.test()
async def abort_mid_job(dut):
    """An abort ends the reads, completes the packets begun, drops the rest, then the next job runs."""
    bench = _bench(dut, latency=40, seed_offset=8)
    await bench.start()
    for sink in bench.sinks.values():
        sink.ready_probability = 0.7

    # Abort in the middle of an RE packet, with its later bursts not yet issued
    job = bench.pool.job(layers=6, rbs=4, groups=8)
    after = bench.pool.job(layers=2, rbs=3, groups=3)
    filled = await _abort_case(
        bench, job, after,
        lambda: len(bench.sinks[RE].packets) >= 2 and bench.sinks[RE].beats, "mid_packet")
    assert filled, "no packet was cut before all of its reads were issued"

    # Abort in a cycle in which a burst is ready to issue, with the begun packet's data
    # still in flight
    bench.slave.latency = 100
    job = bench.pool.job(layers=8, rbs=4, groups=6)
    after = bench.pool.job(layers=1, rbs=2, groups=2)
    first_re = len(bench.sinks[RE].packets)
    await _abort_case(
        bench, job, after,
        lambda: len(bench.sinks[RE].packets) > first_re and bench.sinks[RE].beats and
        int(dut.u_read_side.u_read.issue.value) == 1, "burst_ready")

    # Abort while the RE stream waits for data of its begun packet that is still in flight
    stream = dut.u_read_side.u_read.u_re_stream

    def waiting():
        return (int(stream.state.value) == 2 and int(stream.beat_valid.value) == 0 and
                int(stream.write_pointer.value) == int(stream.read_pointer.value) and
                int(stream.fetch_left.value) > 0 and int(stream.reserved.value) > 0)

    job = bench.pool.job(layers=4, rbs=4, groups=4)
    after = bench.pool.job(layers=3, rbs=2, groups=2)
    await _abort_case(bench, job, after, waiting, "data_in_flight")


def _bursts_in_flight(bench):
    """Data bursts in flight, from the read engine, or from the port on a netlist."""
    if not GATE_LEVEL:
        return int(bench.dut.u_read_side.u_read.inflight_count.value)
    requested = sum(request["id"] == ID_DATA for request in bench.slave.requests)
    ended = sum(rid == ID_DATA and last for _, rid, last in bench.r_beats)
    return requested - ended


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with bursts in flight; late responses are ignored and the first cycle after reset works."""
    bench = _bench(dut, latency=60, seed_offset=9)
    await bench.start()
    job = bench.pool.job(layers=8, rbs=4, groups=6)
    size = 4
    base = bench.pool.buffer(size * DESC_BYTES, offset=0)
    bench.ring.update(base=base, size=size, enable=1)
    written = []
    await _fill_ring(bench, base, size, 2, written)
    bench.job_pulse = job
    await bench.step()
    await bench.run_until(lambda: len(bench.sinks[CHANNEL].packets) >= 1 and
                          _bursts_in_flight(bench) >= 3, 5000, "traffic")
    stale = [r for r in bench.slave.requests if r["id"] == ID_DATA][-1]

    # Reset for three cycles; the memory abandons its bursts and the registers clear
    dut.rst_n.value = 0
    bench.slave.abandon()
    bench.ring.update(enable=0, base=0, size=0, tail=0, halted=0)
    bench.free_slots = SLOTS
    for _ in range(3):
        await bench.step()
        bench.check_reset_outputs()
    for sink in bench.sinks.values():
        sink.beats, sink.offered, sink.header_offered = [], None, None
    bench.ring.update(base=base, size=size)

    # A stale burst answers after reset, and a job starts in the first cycle
    after = bench.pool.job(layers=5, rbs=2, groups=4)
    counts = {kind: len(bench.sinks[kind].packets) for kind in (CHANNEL, RE)}
    bench.slave.send({**stale, "len": 1})
    bench.slave.send({"id": ID_RING, "addr": base, "len": 0})
    dut.rst_n.value = 1
    bench.job_pulse = after
    await bench.step()
    assert int(dut.m_axi_rready.value) == 1, "rready low in the first cycle after reset"
    await bench.run_until(lambda: all(len(bench.sinks[k].packets) >= counts[k] + after.groups
                                      for k in counts), 20000, "job after reset")
    for _ in range(100):
        await bench.step()
    bench.check_packets([after], counts)
    assert int(dut.ring_head.value) == 0
    assert not bench.faults, bench.faults

    # The ring works again from its first entry
    bench.submitted.clear()
    written = []
    bench.ring.update(enable=1)
    await _fill_ring(bench, base, size, 3, written)
    await bench.run_until(lambda: len(bench.submitted) == 3, 400, "ring after reset")
    for (cycle, head, image), (index, payload) in zip(bench.submitted, written):
        assert head == index and image == int.from_bytes(payload, "little"), f"entry {index}"
    bench.check_protocol()


# Pytest entry point

TESTCASES = ["ring_fetch", "ring_read_error", "fault_merge", "group_reads", "read_errors",
             "page_splits", "sustained_rate", "abort_mid_job", "reset_mid_traffic",
             "ring_busy", "ring_head_clear", "channel_paced", "channel_count"]


@pytest.mark.parametrize("testcase", TESTCASES)
def test_dma_read(testcase):
    pmd_sim.run(
        toplevel="pmd_dma_read_tb",
        sources=SOURCES,
        build_name="dma_read",
        test_module="test_dma_read",
        testcase=testcase,
    )

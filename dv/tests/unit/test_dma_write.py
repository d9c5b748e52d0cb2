"""DMA write engine tests, with a small AXI write slave as memory."""

import dataclasses
import random

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiWriteBus
from cocotbext.axi.axi_channels import AxiAWSink, AxiBSource, AxiBTransaction, AxiWSink

import pmd_sim
from pmd_reset import check_reset_held
from pmd_model.packets import Status, llrs_to_beats

PERIOD_NS = 10
SLOTS = 4
RES_PER_RB = 12
BEAT_BYTES = 16
PAGE_BYTES = 4096
BURST_MAX = 16
WRITES_OUTSTANDING = 8
OKAY = 0
SLVERR = 2

GRP_OK = 0
GRP_MALFORMED = 1
GRP_ABORTED = 2
GRP_BUS_ERROR = 3
FAULT_BUS_ERROR = 11

BITS = {0: 2, 1: 4, 2: 6}


def group_stride(rbs, layers, modulation):
    """Bytes from one group's LLRs to the next: the LLRs padded to 16 bytes, then the status block."""
    llr_bytes = RES_PER_RB * rbs * layers * BITS[modulation]
    return BEAT_BYTES * -(-llr_bytes // BEAT_BYTES) + BEAT_BYTES


@dataclasses.dataclass
class Job:
    slot: int
    job_id: int
    layers: int
    modulation: int
    rbs: int
    group_count: int
    llr_addr: int

    @property
    def res(self):
        return RES_PER_RB * self.rbs

    @property
    def stride(self):
        return group_stride(self.rbs, self.layers, self.modulation)

    def base(self, group_index):
        return self.llr_addr + group_index * self.stride


@dataclasses.dataclass
class Group:
    job: Job
    index: int
    beats: list
    status: Status
    kbest: bool = False

    @property
    def code(self):
        return self.status.code

    @property
    def job_last(self):
        return self.index == self.job.group_count - 1


class TargetError(Exception):
    pass


class Memory:
    """Byte-addressed memory of 16-byte words. A write to a poisoned word raises."""

    def __init__(self):
        self.words = {}
        self.poisoned = set()
        self.write_counts = {}

    def write(self, address, data):
        if address in self.poisoned:
            raise TargetError(f"write to poisoned word {address:#x}")
        self.words[address] = bytes(data)
        self.write_counts[address] = self.write_counts.get(address, 0) + 1


class WriteSlave:
    """AXI write slave on the cocotbext-axi channel classes.

    Responses leave in order, each no earlier than latency cycles after the
    burst's last beat, and not while hold is set. A burst with a beat to a
    poisoned word gets SLVERR. Reset abandons a partial burst, and responses
    already due are still sent after reset, as from a memory that answers
    late.
    """

    def __init__(self, dut, memory, latency=4):
        self.dut = dut
        self.memory = memory
        self.latency = latency
        self.hold = False
        self.cycle = 0
        self.errors = []
        bus = AxiWriteBus.from_prefix(dut, "m_axi")
        self.aw = AxiAWSink(bus.aw, dut.clk)
        self.w = AxiWSink(bus.w, dut.clk)
        self.b = AxiBSource(bus.b, dut.clk)
        for channel in (self.aw, self.w, self.b):
            channel.log.setLevel("WARNING")
        self.responses = []
        self.bursts = []
        self._process = cocotb.start_soon(self._take_bursts())
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._respond())

    def throttle(self, rng, ready_fraction):
        def pauses():
            while True:
                yield rng.random() > ready_fraction

        self.aw.set_pause_generator(pauses())
        self.w.set_pause_generator(pauses())
        self.b.set_pause_generator(pauses())

    def reset(self):
        """Abandon the burst in progress and any address or data not yet used."""
        self._process.cancel()
        self.aw.clear()
        self.w.clear()
        self._process = cocotb.start_soon(self._take_bursts())

    async def _count(self):
        in_reset = False
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if not int(self.dut.rst_n.value) and not in_reset:
                self.reset()
            in_reset = not int(self.dut.rst_n.value)

    async def _take_bursts(self):
        while True:
            aw = await self.aw.recv()
            address = int(aw.awaddr)
            length = int(aw.awlen) + 1
            self._check(int(aw.awid) == 0, f"awid {int(aw.awid)}")
            self._check(int(aw.awsize) == 4, f"awsize {int(aw.awsize)}")
            self._check(int(aw.awburst) == 1, f"awburst {int(aw.awburst)}")
            self._check(length <= BURST_MAX, f"burst of {length} beats")
            self._check(address % BEAT_BYTES == 0, f"unaligned address {address:#x}")
            self._check(
                address // PAGE_BYTES == (address + length * BEAT_BYTES - 1) // PAGE_BYTES,
                f"burst at {address:#x} of {length} beats crosses 4 KB",
            )
            response = OKAY
            for beat in range(length):
                w = await self.w.recv()
                self._check(int(w.wstrb) == 0xFFFF, f"wstrb {int(w.wstrb):#x}")
                self._check(int(w.wlast) == (beat == length - 1), f"wlast on beat {beat} of {length}")
                data = int(w.wdata).to_bytes(BEAT_BYTES, "little")
                try:
                    self.memory.write(address + beat * BEAT_BYTES, data)
                except TargetError:
                    response = SLVERR
            self.bursts.append((address, length, response))
            self.responses.append((self.cycle + self.latency, response))

    async def _respond(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.responses and not self.hold and self.responses[0][0] <= self.cycle:
                _, response = self.responses.pop(0)
                await self.b.send(AxiBTransaction(bid=0, bresp=response))

    def _check(self, condition, message):
        if not condition:
            self.errors.append(message)


class Bench:
    """Core side of the write engine: job starts, LLR stream and status pulses."""

    def __init__(self, dut, seed, latency=4):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = Memory()
        self.slave = WriteSlave(dut, self.memory, latency)
        self.cycle = 0
        self.items = []
        self.retired = []
        self.faults = []
        self.accepted = []
        self.b_cycles = []
        self.aw_cycles = []
        self.pending_errors = []
        self.stall_cycles = 0
        self.offered_cycles = 0
        self.gap_fraction = 0.0
        self.reset_cycles = 0
        self.cycle_started = None
        self.offering = False
        self.held_stalls = 0
        self.reset_valid_errors = []
        self.bready_after_reset = []
        self.groups = []
        self.status_pulse = None
        self.pending_slots = [0] * SLOTS
        self._idle()
        dut.rst_n.value = 0
        Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._monitor())

    def _idle(self):
        dut = self.dut
        dut.start_valid.value = 0
        dut.start_slot.value = 0
        dut.start_placeholder.value = 0
        dut.start_job_id.value = 0
        dut.start_layers.value = 0
        dut.start_modulation.value = 0
        dut.start_group_rbs.value = 0
        dut.start_group_count.value = 0
        dut.start_llr_addr.value = 0
        dut.llr_tvalid.value = 0
        dut.llr_tdata.value = 0
        dut.llr_tlast.value = 0
        dut.llr_tuser_status.value = 0
        dut.llr_tuser_slot.value = 0
        dut.llr_tuser_group_index.value = 0
        dut.status_valid.value = 0
        dut.status_slot.value = 0
        dut.status_code.value = 0
        dut.status_job_last.value = 0
        dut.status_kbest.value = 0
        dut.status_re_count.value = 0

    async def reset(self, cycles=4):
        """Hold rst_n low for some cycles. Queued items start in the first cycle after it."""
        self.reset_cycles = cycles
        while self.reset_cycles or not int(self.dut.rst_n.value):
            await FallingEdge(self.dut.clk)

    # Queue the core's actions, one item a cycle at most
    def start(self, job, placeholder=False):
        self.items.append(("start", job, placeholder))

    def idle(self, cycles):
        self.items.extend([("idle",)] * cycles)

    def send(self, group):
        self.groups.append(group)
        for beat in group.beats:
            self.items.append(("beat", group, beat, False))
        self.items.append(("beat", group, group.status.word(), True))

    async def _drive(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.reset_cycles:
                self.reset_cycles -= 1
                self.offering = False
                self.status_pulse = None
                self._idle()
                dut.rst_n.value = 0
                continue
            dut.rst_n.value = 1
            dut.start_valid.value = 0
            dut.status_valid.value = 0
            if self.status_pulse is not None:
                group = self.status_pulse
                self.status_pulse = None
                dut.status_valid.value = 1
                dut.status_slot.value = group.job.slot
                dut.status_code.value = group.code
                dut.status_job_last.value = int(group.job_last and group.code != GRP_ABORTED)
                dut.status_kbest.value = int(group.kbest)
                dut.status_re_count.value = group.job.res
            if not self.items:
                dut.llr_tvalid.value = 0
                continue
            item = self.items[0]
            if item[0] == "idle":
                self.items.pop(0)
                dut.llr_tvalid.value = 0
                continue
            if item[0] == "start":
                _, job, placeholder = self.items.pop(0)
                self.cycle_started = self.cycle
                dut.start_valid.value = 1
                dut.start_slot.value = job.slot
                dut.start_placeholder.value = int(placeholder)
                dut.start_job_id.value = job.job_id
                dut.start_layers.value = job.layers
                dut.start_modulation.value = job.modulation
                dut.start_group_rbs.value = job.rbs
                dut.start_group_count.value = job.group_count
                dut.start_llr_addr.value = job.llr_addr
                dut.llr_tvalid.value = 0
                continue
            _, group, word, status = item
            if not self.offering and self.rng.random() < self.gap_fraction:
                dut.llr_tvalid.value = 0
                continue
            self.offering = True
            dut.llr_tvalid.value = 1
            dut.llr_tdata.value = word
            dut.llr_tlast.value = int(status)
            dut.llr_tuser_status.value = int(status)
            dut.llr_tuser_slot.value = group.job.slot
            dut.llr_tuser_group_index.value = group.index
            await ReadOnly()
            self.offered_cycles += 1
            if int(dut.llr_tready.value):
                # The test may have dropped the queue while this beat was offered
                if self.items and self.items[0] is item:
                    self.items.pop(0)
                self.offering = False
                if status:
                    self.accepted.append((self.cycle, group))
                    self.status_pulse = group
            elif status and group.job_last:
                self.held_stalls += 1
            else:
                self.stall_cycles += 1
            await RisingEdge(dut.clk)

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            # The LLR stream comes from the packer inside the block, so its ready is free in reset
            if int(dut.rst_n.value) == 0:
                for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_bready"):
                    if int(getattr(dut, name).value):
                        self.reset_valid_errors.append((self.cycle, name))
                self.pending_slots = [0] * SLOTS
                continue
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.b_cycles.append(self.cycle)
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.aw_cycles.append((self.cycle, int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value)))
            if int(dut.status_valid.value):
                self.pending_slots[int(dut.status_slot.value)] += 1
            pending = int(dut.retired_pending.value)
            for slot in range(SLOTS):
                if bool(pending >> slot & 1) != (self.pending_slots[slot] > 0):
                    self.pending_errors.append((self.cycle, slot, pending))
            if int(dut.retired_valid.value):
                slot = int(dut.retired_slot.value)
                self.retired.append(
                    (
                        self.cycle,
                        slot,
                        int(dut.retired_code.value),
                        int(dut.retired_job_last.value),
                        int(dut.retired_kbest.value),
                        int(dut.retired_re_count.value),
                    )
                )
                self.pending_slots[slot] -= 1
            if int(dut.fault_valid.value):
                self.faults.append(
                    (int(dut.fault_code.value), int(dut.fault_job_id.value), int(dut.fault_group_index.value))
                )

    async def drain(self, limit=20000):
        """Wait until every queued item is sent and every group has retired."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if not self.items and len(self.retired) >= len(self.groups) and not self.slave.responses:
                for _ in range(20):
                    await FallingEdge(self.dut.clk)
                return
        raise AssertionError(f"watchdog: {len(self.retired)} of {len(self.groups)} groups retired after {limit} cycles")

    def make_group(self, job, index, code=GRP_OK, data_beats=None):
        """Random LLRs of one group, and its status word."""
        llrs = np.array([self.rng.randrange(-127, 128) for _ in range(job.res * job.layers * BITS[job.modulation])])
        beats = llrs_to_beats(llrs)
        if data_beats is not None:
            beats = beats[:data_beats]
        ok = code == GRP_OK
        status = Status(
            code=code,
            flags=self.rng.randrange(256) if ok else 0,
            job_id=job.job_id,
            group_index=index,
            exponent=self.rng.randrange(16) if ok else 0,
            input_sat_count=self.rng.randrange(256) if ok else 0,
            llr_sat_count=self.rng.randrange(4096) if ok else 0,
        )
        return Group(job, index, beats, status, kbest=ok and self.rng.random() < 0.5)

    def expected(self, group, llr_error=False, block_error=False):
        """Memory words and retired record of a group, from the specification."""
        data = b"".join(beat.to_bytes(8, "little") for beat in group.beats)
        data += bytes(-len(data) % BEAT_BYTES)
        base = group.job.base(group.index)
        words = {base + offset: data[offset : offset + BEAT_BYTES] for offset in range(0, len(data), BEAT_BYTES)}
        code = group.code
        block_code = GRP_BUS_ERROR if llr_error and code != GRP_ABORTED else code
        word = (group.status.word() & ~0xF) | block_code
        words[base + group.job.stride - BEAT_BYTES] = word.to_bytes(8, "little") + bytes(8)
        retired_code = GRP_BUS_ERROR if (llr_error or block_error) and code != GRP_ABORTED else code
        retired = (
            group.job.slot,
            retired_code,
            int(group.job_last and group.code != GRP_ABORTED),
            int(group.kbest and retired_code == GRP_OK),
            group.job.res,
        )
        return words, retired

    def check(self, errors=None):
        """Compare memory, retired groups and faults with the specification."""
        errors = errors or {}
        assert not self.slave.errors, f"AXI slave saw: {self.slave.errors[:5]}"
        assert not self.reset_valid_errors, f"activity in reset: {self.reset_valid_errors[:5]}"
        assert not self.pending_errors, f"pending differs: {self.pending_errors[:5]}"
        expected_words = {}
        expected_retired = []
        expected_faults = []
        for group in self.groups:
            llr_error, block_error = errors.get((group.job.job_id, group.index), (False, False))
            words, retired = self.expected(group, llr_error, block_error)
            expected_words.update(words)
            expected_retired.append(retired)
            if llr_error or block_error:
                expected_faults.append((FAULT_BUS_ERROR, group.job.job_id, group.index))
        stored = {address: self.memory.words.get(address) for address in expected_words}
        wrong = [address for address in expected_words if address not in self.memory.poisoned and stored[address] != expected_words[address]]
        extra = sorted(set(self.memory.words) - set(expected_words))
        repeated = [address for address, count in self.memory.write_counts.items() if count > 1]
        if wrong or extra:
            self.dut._log.info("bursts: %s", [(hex(a), n, r) for a, n, r in self.slave.bursts])
        assert not wrong, f"{len(wrong)} words differ, first at {wrong[0]:#x}: {stored[wrong[0]]} != {expected_words[wrong[0]]}"
        assert not extra, f"{len(extra)} unexpected words written, first at {extra[0]:#x}"
        assert not repeated, f"words written twice: {[hex(a) for a in repeated[:4]]}"
        got = [record[1:] for record in self.retired]
        assert got == expected_retired, f"retired {got[:6]}, expected {expected_retired[:6]}"
        # Faults follow the response order, which interleaves neighbouring groups
        assert sorted(self.faults) == sorted(expected_faults), f"faults {self.faults}, expected {expected_faults}"
        self.dut._log.info(
            "checked %d groups, %d words, %d faults", len(self.groups), len(expected_words), len(expected_faults)
        )


def job_groups(bench, job, indices=None):
    indices = range(job.group_count) if indices is None else indices
    return [bench.make_group(job, index) for index in indices]


async def started(dut, seed, latency=4):
    await check_reset_held(dut)
    bench = Bench(dut, seed, latency)
    await bench.reset()
    return bench


@cocotb.test()
async def llr_layout(dut):
    """Every modulation and layer count, both group sizes at the edges."""
    bench = await started(dut, 1)
    address = 0x1000_0000
    job_id = 0
    for modulation in (0, 1, 2):
        for layers in range(1, 9):
            rbs = 2 if (layers + modulation) % 2 else 3 + (layers % 2)
            job = Job(job_id % SLOTS, job_id, layers, modulation, rbs, 3, address)
            bench.start(job)
            bench.idle(4)
            for group in job_groups(bench, job):
                bench.send(group)
            address += job.group_count * job.stride + 0x40
            job_id += 1
            dut._log.info("queued job %d: %d layers, Q %d, %d RBs", job.job_id, layers, BITS[modulation], rbs)
    await bench.drain(60000)
    bench.check()


@cocotb.test()
async def large_group_index(dut):
    """Group indices near the top, from an address whose low half carries."""
    bench = await started(dut, 2)
    job = Job(2, 0x5A, 8, 2, 4, 65535, 0x0000_0012_FFFF_0000)
    bench.start(job)
    bench.idle(4)
    for index in (0, 1, 40000, 65533, 65534):
        bench.send(bench.make_group(job, index))
    await bench.drain()
    top = job.base(65534)
    dut._log.info("last group at %#x", top)
    assert top >> 32 != job.llr_addr >> 32, "the test address must carry into the high half"
    bench.check()


@cocotb.test()
async def page_splits(dut):
    """Groups that start just below a 4 KB boundary are split at it."""
    bench = await started(dut, 3)
    for slot, offset in enumerate((0xFF0, 0xF80, 0xE10)):
        job = Job(slot, 0x10 + slot, 8, 2, 2, 3, 0x2000_0000 + 0x10000 * slot + offset)
        bench.start(job)
        bench.idle(2)
        for group in job_groups(bench, job):
            bench.send(group)
    await bench.drain()
    crossings = sum(
        1
        for address, length, _ in bench.slave.bursts
        if (address + length * BEAT_BYTES) % PAGE_BYTES == 0 and length < BURST_MAX
    )
    dut._log.info("%d bursts end short at a 4 KB boundary", crossings)
    assert crossings >= 3
    bench.check()


@cocotb.test()
async def held_responses(dut):
    """With every response held back, no group retires and the job's last status beat stays offered."""
    bench = await started(dut, 4)
    job = Job(1, 0x21, 4, 1, 2, 3, 0x3000_0000)
    bench.start(job)
    bench.idle(4)
    for group in job_groups(bench, job):
        bench.send(group)
    bench.slave.hold = True
    for _ in range(400):
        await FallingEdge(dut.clk)
    assert not bench.retired, "a group retired with its responses held"
    assert len(bench.accepted) == 2, f"{len(bench.accepted)} status beats taken, the last must stay offered"
    assert int(dut.llr_tvalid.value) and not int(dut.llr_tready.value)
    bench.slave.hold = False
    await bench.drain()
    last_block = job.base(2) + job.stride - BEAT_BYTES
    block_cycle = next(cycle for cycle, address, _ in bench.aw_cycles if address == last_block)
    last_accept = bench.accepted[-1][0]
    last_retire = bench.retired[-1][0]
    dut._log.info("last status block at %d, beat taken at %d, retired at %d", block_cycle, last_accept, last_retire)
    assert block_cycle < last_accept < last_retire
    assert max(bench.b_cycles) < last_accept, "the last beat was taken before its response"
    bench.check()


@cocotb.test()
async def write_errors(dut):
    """SLVERR on an LLR burst, on a status block, and on both words of an ABORTED group."""
    bench = await started(dut, 5)
    job = Job(0, 0x31, 2, 0, 2, 5, 0x4000_0000)
    bench.start(job)
    bench.idle(4)
    groups = job_groups(bench, job)
    aborted = bench.make_group(job, 3, code=GRP_ABORTED, data_beats=4)
    groups[3] = aborted
    groups[4] = bench.make_group(job, 4, code=GRP_MALFORMED)
    for group in groups:
        bench.send(group)
    memory = bench.memory
    memory.poisoned.add(job.base(1) + BEAT_BYTES)
    memory.poisoned.add(job.base(1) + 2 * BEAT_BYTES)
    memory.poisoned.add(job.base(2) + job.stride - BEAT_BYTES)
    memory.poisoned.add(job.base(3))
    memory.poisoned.add(job.base(3) + job.stride - BEAT_BYTES)
    memory.poisoned.add(job.base(4) + job.stride - BEAT_BYTES)
    await bench.drain()
    bench.check({(0x31, 1): (True, False), (0x31, 2): (False, True), (0x31, 3): (True, True), (0x31, 4): (False, True)})


@cocotb.test()
async def aborted_groups(dut):
    """A group closed by an abort after some beats, then lone ABORTED status beats."""
    bench = await started(dut, 6)
    job = Job(3, 0x41, 8, 2, 2, 6, 0x5000_0000)
    bench.start(job)
    bench.idle(4)
    bench.send(bench.make_group(job, 0))
    bench.send(bench.make_group(job, 1, code=GRP_ABORTED, data_beats=37))
    bench.send(bench.make_group(job, 2, code=GRP_ABORTED, data_beats=0))
    bench.send(bench.make_group(job, 3, code=GRP_ABORTED, data_beats=0))
    follow = Job(0, 0x42, 1, 0, 2, 2, 0x5100_0000)
    bench.start(follow)
    bench.idle(2)
    for group in job_groups(bench, follow):
        bench.send(group)
    await bench.drain()
    bench.check()


@cocotb.test()
async def throttled_channels(dut):
    """Random ready on AW, W and B, random gaps on the LLR stream, several slots interleaved in time."""
    bench = await started(dut, 7, latency=20)
    bench.slave.throttle(random.Random(70), 0.4)
    bench.gap_fraction = 0.3
    rng = bench.rng
    address = 0x6000_0FC0
    for job_id in range(8):
        job = Job(job_id % SLOTS, 0x50 + job_id, rng.randint(1, 8), rng.randrange(3), rng.randint(2, 4), 4, address)
        address += job.group_count * job.stride + 0x30
        bench.start(job)
        for group in job_groups(bench, job):
            bench.send(group)
    await bench.drain(100000)
    dut._log.info("%d stall cycles of %d offered", bench.stall_cycles, bench.offered_cycles)
    bench.check()


@cocotb.test()
async def address_held(dut):
    """AWREADY held low while 18-word groups arrive, so that their short bursts fill the burst
    queue, then WREADY held low while the addresses are taken, so that the write queue fills."""
    bench = await started(dut, 11)

    def pauses(cycles):
        for _ in range(cycles):
            yield True
        while True:
            yield False

    bench.slave.aw.set_pause_generator(pauses(800))
    bench.slave.w.set_pause_generator(pauses(1200))
    job = Job(0, 0x71, 4, 0, 3, 4, 0x5000_0000)
    bench.start(job)
    for group in job_groups(bench, job):
        bench.send(group)
    await bench.drain()
    dut._log.info("%d stall cycles of %d offered with AWREADY low for 800 cycles", bench.stall_cycles, bench.offered_cycles)
    assert bench.stall_cycles > 0, "the LLR stream never waited, so the buffer never filled behind the held address channel"
    bench.check()


@cocotb.test()
async def reset_mid_burst(dut):
    """Reset with bursts in flight, late responses after it, then a new job."""
    bench = await started(dut, 8, latency=60)
    job = Job(0, 0x61, 8, 2, 4, 4, 0x7000_0000)
    bench.start(job)
    for group in job_groups(bench, job):
        bench.send(group)
    # Wait for a write burst half sent while earlier responses are still due
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if len(bench.slave.responses) >= 2 and int(dut.m_axi_wvalid.value) and not int(dut.m_axi_wlast.value):
            break
    late = len(bench.slave.responses)
    dut._log.info("reset with %d responses still to come", late)
    assert late > 0, "the reset must come with responses outstanding"
    bench.items.clear()
    await bench.reset(3)

    # Let the late responses arrive out of reset, then start over
    bench.memory.words.clear()
    bench.memory.write_counts.clear()
    bench.groups.clear()
    bench.retired.clear()
    bench.accepted.clear()
    for _ in range(80):
        await FallingEdge(dut.clk)
    assert not bench.slave.responses, "late responses were not taken"
    assert not bench.retired and not bench.faults and not bench.memory.words
    job = Job(1, 0x62, 3, 1, 2, 3, 0x7100_0000)
    bench.start(job)
    for group in job_groups(bench, job):
        bench.send(group)
    await bench.drain()
    bench.check()


@cocotb.test()
async def first_cycle_after_reset(dut):
    """A job start in the first cycle after reset and its first beat in the next."""
    await check_reset_held(dut)
    bench = Bench(dut, 9)
    job = Job(2, 0x71, 2, 1, 2, 2, 0x7800_0000)
    bench.start(job)
    for group in job_groups(bench, job):
        bench.send(group)
    await bench.reset()
    assert bench.cycle_started is not None
    await bench.drain()
    bench.check()


@cocotb.test()
async def sustained_rate(dut):
    """8 layers, 64-QAM, 2-RB groups back to back at one beat a cycle, responses 64 cycles late."""
    bench = await started(dut, 10, latency=64)
    job = Job(0, 0x81, 8, 2, 2, 12, 0x8000_0000)
    bench.start(job)
    bench.idle(4)
    for group in job_groups(bench, job):
        bench.send(group)
    await bench.drain()
    beats = sum(len(group.beats) + 1 for group in bench.groups)
    interval = (bench.accepted[-2][0] - bench.accepted[0][0]) / (len(bench.groups) - 2)
    dut._log.info(
        "%d beats, %d stall cycles, last status beat held %d cycles, one group every %.1f cycles",
        beats,
        bench.stall_cycles,
        bench.held_stalls,
        interval,
    )
    assert bench.stall_cycles == 0, f"{bench.stall_cycles} stall cycles before the job's last status beat"
    assert interval <= len(bench.groups[0].beats) + 1
    bench.check()


CASES = [
    "llr_layout",
    "large_group_index",
    "page_splits",
    "held_responses",
    "write_errors",
    "aborted_groups",
    "throttled_channels",
    "address_held",
    "reset_mid_burst",
    "first_cycle_after_reset",
    "sustained_rate",
]

SOURCES = [
    "rtl/pmd_pkg.sv",
    "rtl/pmd_axi_if.sv",
    "rtl/pmd_axis_if.sv",
    "rtl/pmd_fault_if.sv",
    "rtl/pmd_job_if.sv",
    "rtl/pmd_status_if.sv",
    "rtl/pmd_dma_group_if.sv",
    "rtl/pmd_dma_burst_if.sv",
    "rtl/pmd_dma_buffer_if.sv",
    "dv/macros/pmd_macros.f",
    "rtl/pmd_ram_1r1w_tile.sv",
    "rtl/pmd_ram_1r1w.sv",
    "rtl/pmd_dma_write_fifo.sv",
    "rtl/pmd_dma_write_pack.sv",
    "rtl/pmd_dma_write_burst.sv",
    "rtl/pmd_dma_write_track.sv",
    "rtl/pmd_dma_write.sv",
    "rtl/pmd_axi_write_port.sv",
    "dv/sva/pmd_ram_checker.sv",
    "dv/sva/pmd_unit_reset.sv",
    "dv/sva/pmd_ram_1r1w_bind.sv",
    "dv/sva/pmd_axi_checker.sv",
    "dv/sva/pmd_dma_write_checker.sv",
    "dv/sva/pmd_dma_write_bind.sv",
    "dv/sva/pmd_dma_write_fifo_checker.sv",
    "dv/sva/pmd_dma_write_fifo_bind.sv",
    "dv/sva/pmd_dma_aw_checker.sv",
    "dv/sva/pmd_dma_aw_bind.sv",
    "dv/tests/unit/pmd_dma_write_tb.sv",
]


@pytest.mark.parametrize("testcase", CASES)
def test_dma_write(testcase):
    pmd_sim.run(
        toplevel="pmd_dma_write_tb",
        sources=SOURCES,
        test_module="test_dma_write",
        build_name="dma_write",
        testcase=testcase,
    )

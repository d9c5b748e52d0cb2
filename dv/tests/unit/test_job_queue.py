"""Job queue tests, through the register file as firmware sees it."""

import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import pmd_sim
from ctrl_bench import (
    ABORT,
    ABORT_STATUS,
    COMPLETION,
    COMPLETION_LEVEL,
    FAULT_CAPTURE,
    FAULT_COUNT,
    IRQ_CLEAR,
    IRQ_COMPLETION,
    IRQ_ENABLE,
    IRQ_FAULT,
    IRQ_STATUS,
    IRQ_SUBMIT_OVERFLOW,
    JOB_SUBMIT,
    JOB_WORD,
    STAT_JOBS,
    STATUS,
    ApbPort,
    idle_apb,
    reset,
    start_clock,
)
from pmd_reset import check_reset_held
from pmd_model.queue_model import (
    FAULT_ABORTED,
    FAULT_DESC_DUP_ID,
    FAULT_DESC_FIELD,
    GRP_ABORTED,
    GRP_BUS_ERROR,
    GRP_MALFORMED,
    GRP_OK,
    JOB_ABORTED,
    JOB_DESC_ERROR,
    JOB_OK,
    SLOTS,
    Descriptor,
    JobQueueModel,
    record_word,
)


def _cpe():
    return os.environ.get("PMD_CPE") == "1"


def _dma():
    return os.environ.get("PMD_DMA") == "1"


class Monitor:
    """Record the queue's outputs every cycle, numbered by rising edges."""

    def __init__(self, dut):
        self.dut = dut
        self.edges = 0
        self.faults = []
        self.starts = []
        self.job_aborts = []
        self.pushes = 0
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._sample())

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edges += 1

    async def _sample(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value) == 0:
                continue
            cycle = self.edges
            if int(dut.fault_valid.value):
                self.faults.append((cycle, int(dut.fault_code.value), int(dut.fault_job_id.value)))
            if int(dut.start_valid.value) and int(dut.start_ready.value):
                job_id = int(dut.start_desc.value) >> (len(dut.start_desc) - 8)
                self.starts.append((cycle, int(dut.start_slot.value), job_id))
            if int(dut.job_abort_valid.value):
                self.job_aborts.append((cycle, int(dut.job_abort_slot.value)))
            self.pushes += int(dut.completion_push.value)

    def clear(self):
        self.faults.clear()
        self.starts.clear()
        self.job_aborts.clear()


class QueueBench:
    """Firmware, ingest and packer around the register file and job queue."""

    def __init__(self, dut, cpe):
        self.dut = dut
        self.cpe = cpe
        self.nr = 8 if cpe else 4
        self.apb = ApbPort(dut)
        self.model = JobQueueModel(self.nr, cpe)
        self.monitor = Monitor(dut)
        self.staged = [0] * 16
        self.slot_job = {}
        self.groups_sent = {}
        self.at_ingest = None
        self.expected_faults = []
        self.expected_job_aborts = []
        self.records = []

    def quiet(self):
        dut = self.dut
        idle_apb(dut)
        dut.start_ready.value = 0
        dut.done_valid.value = 0
        dut.done_slot.value = 0
        dut.status_valid.value = 0
        dut.status_slot.value = 0
        dut.status_code.value = 0
        dut.status_job_last.value = 0
        dut.status_kbest.value = 0
        dut.status_re_count.value = 0
        dut.done_cut.value = 0
        dut.slot_busy.value = 0
        dut.status_pending.value = 0
        dut.last_offered.value = 0
        dut.last_offered_slot.value = 0

    def reset_state(self):
        self.model = JobQueueModel(self.nr, self.cpe)
        self.staged = [0] * 16
        self.slot_job = {}
        self.groups_sent = {}
        self.at_ingest = None
        self.expected_faults = []
        self.expected_job_aborts = []
        self.monitor.clear()

    def mark(self, store):
        """Return a hook that notes the access cycle."""

        def hook():
            store.append(self.monitor.edges)

        return hook

    # Firmware side

    async def stage(self, words):
        for index, word in enumerate(words):
            if self.staged[index] != word:
                await self.apb.write(JOB_WORD + 4 * index, word)
                self.staged[index] = word

    async def submit(self, descriptor):
        """Stage and submit a descriptor; return the model's verdict (None when refused)."""
        words = descriptor.words()
        await self.stage(words)
        verdict = self.model.submit(words)
        cycle = []
        await self.apb.write(JOB_SUBMIT, 1, error=int(verdict is None), during=self.mark(cycle))
        if verdict:
            self.expected_faults.append((cycle[0] + 1, verdict, descriptor.job_id))
        return verdict

    async def abort(self, job_id, last_beat=None, during=None):
        """Write ABORT and check ABORT_STATUS; return whether it was found.

        last_beat is (slot, offset): the slot's last group status is reported
        offset cycles after the access cycle of the write. The packer reports a
        beat a cycle after its handshake, so offset 1 is a beat that left in the
        cycle of the write, which is too late for the abort.
        """
        job = offset = None
        if last_beat is not None:
            slot, offset = last_beat
            job = self.slot_job[slot]
            if offset <= 0:
                self.model.group_status(job, GRP_OK, True)
        found, running_job = self.model.abort(job_id, job if offset == 1 else None)
        if job is not None and offset >= 1:
            self.model.group_status(job, GRP_OK, True)
        cycle = []

        def hook(position):
            def drive():
                self.quiet_status()
                if position == 0:
                    cycle.append(self.monitor.edges)
                    if during is not None:
                        during()
                if position == offset:
                    self.drive_status(last_beat[0], GRP_OK, True)

            return drive

        await self.apb.write(ABORT, job_id, setup=hook(-1), during=hook(0), after=hook(1))
        status = await self.apb.read(ABORT_STATUS, setup=hook(2), during=hook(3), after=hook(4))

        # The answer comes a cycle after the write, and its events a cycle later
        if found:
            self.expected_faults.append((cycle[0] + 2, FAULT_ABORTED, job_id))
        if running_job is not None:
            slot = next(slot for slot, held in self.slot_job.items() if held is running_job)
            self.expected_job_aborts.append((cycle[0] + 2, slot))
        expected = 1 | int(found) << 1 | job_id << 8
        assert status == expected, f"ABORT_STATUS {status:#x}, expected {expected:#x}"
        return found

    async def pop(self):
        expected = self.model.pop()
        value = await self.apb.read(COMPLETION)
        assert value == expected, f"COMPLETION {value:#010x}, expected {expected:#010x}"
        if value:
            self.records.append(value)
        return value

    async def check_state(self):
        """Compare the level, slots, ingest busy, pending jobs and the event logs with the model."""
        dut = self.dut
        level = await self.apb.read(COMPLETION_LEVEL)
        assert level == self.model.level(), f"COMPLETION_LEVEL {level}, expected {self.model.level()}"
        status = await self.apb.read(STATUS)
        slots = (status >> 4) & 0x7
        assert slots == self.model.slots_used(), f"slots in use {slots}, expected {self.model.slots_used()}"
        busy = (status >> 12) & 1
        assert busy == int(self.at_ingest is not None), f"ingest busy {busy}"
        await ReadOnly()
        pending = int(dut.pending_valid.value)
        ids = int(dut.pending_id.value)
        dut_ids = sorted((ids >> (8 * slot)) & 0xFF for slot in range(SLOTS) if pending >> slot & 1)
        assert dut_ids == self.model.pending_ids(), f"pending {dut_ids}, expected {self.model.pending_ids()}"
        assert self.monitor.faults == self.expected_faults, (
            f"faults {self.monitor.faults}, expected {self.expected_faults}"
        )
        assert self.monitor.job_aborts == self.expected_job_aborts, (
            f"aborts towards ingest {self.monitor.job_aborts}, expected {self.expected_job_aborts}"
        )
        await FallingEdge(dut.clk)

    # Ingest side

    async def start_job(self):
        """Accept the presented job for one cycle and check it against the model; return it or None."""
        dut = self.dut
        expected = self.model.next_start()

        # Placeholders ahead of the job are stepped over at one a cycle
        for _ in range(SLOTS):
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.start_valid.value):
                break
        valid = int(dut.start_valid.value)
        assert valid == int(expected is not None), (
            f"start_valid {valid}, expected job {expected.job_id if expected else None}"
        )
        if not valid:
            await FallingEdge(dut.clk)
            return None
        assert int(dut.start_placeholder.value) == 0
        job_id = int(dut.start_desc.value) >> (len(dut.start_desc) - 8)
        assert job_id == expected.job_id, f"job {job_id} offered, expected {expected.job_id}"
        slot = int(dut.start_slot.value)
        await FallingEdge(dut.clk)
        dut.start_ready.value = 1
        await FallingEdge(dut.clk)
        dut.start_ready.value = 0
        job = self.model.start()
        self.slot_job[slot] = job
        self.groups_sent[slot] = 0
        self.at_ingest = slot
        return job

    async def finish_input(self):
        """Report the job at ingest as finished."""
        if self.at_ingest is None:
            return
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.done_valid.value = 1
        dut.done_slot.value = self.at_ingest
        await FallingEdge(dut.clk)
        dut.done_valid.value = 0
        self.at_ingest = None

    # Packer side

    def oldest_running(self):
        running = self.model.running()
        if not running:
            return None, None
        job = running[0]
        slot = next(slot for slot, held in self.slot_job.items() if held is job)
        return slot, job

    def drive_status(self, slot, code, last):
        dut = self.dut
        dut.status_valid.value = 1
        dut.status_slot.value = slot
        dut.status_code.value = code
        dut.status_job_last.value = int(last)
        dut.status_kbest.value = 0
        dut.status_re_count.value = 12

    def quiet_status(self):
        self.dut.status_valid.value = 0
        self.dut.status_job_last.value = 0

    async def send_group(self, code=GRP_OK, last=None):
        """Send one group status of the oldest running job; return the job or None."""
        slot, job = self.oldest_running()
        if job is None:
            return None
        if last is None:
            last = self.groups_sent[slot] + 1 >= job.group_count or job.aborted
        if job.aborted:
            code = GRP_ABORTED
        await FallingEdge(self.dut.clk)
        self.drive_status(slot, code, last)
        self.model.group_status(job, code, last)
        self.groups_sent[slot] += 1
        await FallingEdge(self.dut.clk)
        self.quiet_status()
        if last and self.at_ingest == slot:
            self.at_ingest = None
            await self.finish_input_of(slot)
        if last:
            await self.settle()
        return job

    async def settle(self):
        """Wait while records that became ready are pushed, one a cycle."""
        for _ in range(SLOTS):
            await FallingEdge(self.dut.clk)

    async def finish_input_of(self, slot):
        dut = self.dut
        dut.done_valid.value = 1
        dut.done_slot.value = slot
        await FallingEdge(dut.clk)
        dut.done_valid.value = 0

    async def run_to_completion(self):
        """Start and finish every queued job, then pop every record."""
        for _ in range(64):
            if await self.start_job() is None and self.oldest_running()[1] is None:
                break
            while self.oldest_running()[1] is not None:
                await self.send_group()
        await FallingEdge(self.dut.clk)
        while self.model.jobs:
            assert await self.pop(), "queue holds jobs but no record can be popped"


def valid_descriptor(rng, job_id, cpe):
    nr = 8 if cpe else 4
    descriptor = Descriptor(
        job_id=job_id,
        layers=rng.randint(1, nr),
        modulation=rng.randrange(3),
        k=rng.randint(1, 16),
        det_mode=rng.randrange(3),
        bank=rng.getrandbits(1),
        sigma=rng.getrandbits(20),
        gain=rng.getrandbits(12),
        clip=rng.randint(1, 127),
        group_rbs=rng.randint(2 if cpe else 1, 4),
        group_count=rng.randint(1, 3),
        reserved=[rng.getrandbits(32) for _ in range(6)],
    )
    if cpe:
        descriptor.channel_addr = rng.getrandbits(60) << 4
        descriptor.re_addr = rng.getrandbits(60) << 4
        descriptor.llr_addr = rng.getrandbits(60) << 4
    return descriptor


def field_errors(cpe):
    """Return (name, change) pairs that each break one field rule."""
    nr = 8 if cpe else 4
    cases = [
        ("layers 0", {"layers": 0}),
        ("layers above NR", {"layers": nr + 1}),
        ("modulation 3", {"modulation": 3}),
        ("k 0", {"k": 0}),
        ("k 17", {"k": 17}),
        ("k 31", {"k": 31}),
        ("det_mode 3", {"det_mode": 3}),
        ("clip 0", {"clip": 0}),
        ("group_rbs 0", {"group_rbs": 0}),
        ("group_rbs 5", {"group_rbs": 5}),
        ("group_rbs 7", {"group_rbs": 7}),
        ("group_count 0", {"group_count": 0}),
    ]
    if nr < 15:
        cases.append(("layers 15", {"layers": 15}))
    if cpe:
        cases += [
            ("group_rbs 1", {"group_rbs": 1}),
            ("channel_addr misaligned", {"channel_addr": 0x1008}),
            ("re_addr misaligned", {"re_addr": 0x2004}),
            ("llr_addr misaligned", {"llr_addr": 0x3001}),
        ]
    return cases


async def start_bench(dut):
    cpe = _cpe()
    bench = QueueBench(dut, cpe)
    bench.quiet()
    await check_reset_held(dut)
    dut.rst_n.value = 0
    start_clock(dut)
    await reset(dut)
    return bench


@cocotb.test()
async def in_order_random(dut):
    """Random submits, aborts, starts, group statuses and pops against the queue model."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = await start_bench(dut)
    await bench.apb.write(IRQ_ENABLE, IRQ_COMPLETION)
    counts = dict.fromkeys(["submits", "refused", "rejected", "aborts", "found", "starts", "groups", "pops"], 0)

    for step in range(3000):
        action = rng.choices(["submit", "pop", "abort", "start", "group", "check"], weights=[4, 4, 1, 3, 8, 1])[0]
        if action == "submit":
            descriptor = valid_descriptor(rng, rng.randrange(12), bench.cpe)
            if rng.random() < 0.15:
                name, change = rng.choice(field_errors(bench.cpe))
                for key, value in change.items():
                    setattr(descriptor, key, value)
            verdict = await bench.submit(descriptor)
            counts["submits"] += 1
            counts["refused"] += verdict is None
            counts["rejected"] += bool(verdict)
            if verdict is None:
                assert await bench.apb.read(STATUS) & 1, "SUBMIT_OVERFLOW not set by a refused submit"
                await bench.apb.write(STATUS, 1)
        elif action == "pop":
            counts["pops"] += bool(await bench.pop())
        elif action == "abort":
            held = [job.job_id for job in bench.model.jobs]
            job_id = rng.choice(held) if held and rng.random() < 0.8 else rng.randrange(256)
            counts["aborts"] += 1
            counts["found"] += await bench.abort(job_id)
        elif action == "start":
            if bench.at_ingest is None:
                counts["starts"] += await bench.start_job() is not None
            elif rng.random() < 0.5:
                await bench.finish_input()
        elif action == "group":
            # Only the DMA reports read errors
            codes = [GRP_OK, GRP_MALFORMED, GRP_ABORTED, GRP_BUS_ERROR][: 4 if _dma() else 3]
            code = rng.choices(codes, weights=[20, 3, 1, 1][: len(codes)])[0]
            counts["groups"] += await bench.send_group(code) is not None
        else:
            await bench.check_state()
            irq = int(dut.irq.value)
            assert irq == int(bench.model.level() != 0), f"irq {irq} with {bench.model.level()} records"
        if step % 500 == 499:
            dut._log.info("%d steps: %s", step + 1, counts)

    # Drain everything and compare the totals
    await bench.run_to_completion()
    await bench.check_state()
    jobs = await bench.apb.read(STAT_JOBS)
    assert jobs == len(bench.records), f"STAT_JOBS {jobs}, {len(bench.records)} records popped"
    assert counts["refused"] > 5 and counts["rejected"] > 20 and counts["found"] > 10
    dut._log.info("done: %s, %d records popped", counts, len(bench.records))


@cocotb.test()
async def full_queue_refuses_submit(dut):
    """A submit with four slots taken and no pops returns PSLVERR, sets the sticky bit and changes nothing else."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = await start_bench(dut)
    await bench.apb.write(IRQ_ENABLE, IRQ_SUBMIT_OVERFLOW)

    # Fill the slots, one placeholder among them
    for job_id in range(4):
        descriptor = valid_descriptor(rng, job_id + 1, bench.cpe)
        if job_id == 2:
            descriptor.clip = 0
        assert await bench.submit(descriptor) in (0, FAULT_DESC_FIELD)
    await bench.start_job()
    await bench.check_state()
    before = {offset: await bench.apb.read(offset) for offset in [COMPLETION_LEVEL, FAULT_CAPTURE, STATUS]}
    offered = int(dut.start_desc.value)
    pending = int(dut.pending_valid.value)

    # Refused submit of a new, valid job
    extra = valid_descriptor(rng, 9, bench.cpe)
    assert await bench.submit(extra) is None
    await bench.check_state()
    status = await bench.apb.read(STATUS)
    assert status == before[STATUS] | 1, f"STATUS {status:#x}, expected {before[STATUS] | 1:#x}"
    assert await bench.apb.read(COMPLETION_LEVEL) == before[COMPLETION_LEVEL]
    assert await bench.apb.read(FAULT_CAPTURE) == before[FAULT_CAPTURE]
    assert await bench.apb.read(IRQ_STATUS) & IRQ_SUBMIT_OVERFLOW
    assert int(dut.irq.value) == 1, "irq not raised by SUBMIT_OVERFLOW"
    assert int(dut.start_desc.value) == offered and int(dut.pending_valid.value) == pending
    for index, word in enumerate(extra.words()):
        assert await bench.apb.read(JOB_WORD + 4 * index) == word, "staging word changed by a refused submit"

    # A second refused submit keeps the bit, and a clear ends it
    assert await bench.submit(extra) is None
    await bench.apb.write(STATUS, 1)
    await bench.apb.write(IRQ_CLEAR, IRQ_SUBMIT_OVERFLOW)
    assert await bench.apb.read(STATUS) & 1 == 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 0

    # Complete the first job and pop it, then the submit goes through
    await bench.send_group(last=True)
    await bench.pop()
    assert await bench.submit(extra) == 0
    await bench.check_state()
    await bench.run_to_completion()
    await bench.check_state()
    dut._log.info("records %s", [f"{record:#x}" for record in bench.records])


@cocotb.test()
async def placeholders_complete_in_order(dut):
    """Rejected descriptors keep their place and complete DESC_ERROR in order, with their faults a cycle after submit."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = await start_bench(dut)
    cases = 0

    # Every field rule alone, behind a running job
    for name, change in field_errors(bench.cpe):
        running = valid_descriptor(rng, 0x40, bench.cpe)
        running.group_count = 2
        assert await bench.submit(running) == 0
        await bench.start_job()
        bad = valid_descriptor(rng, 0x41, bench.cpe)
        for key, value in change.items():
            setattr(bad, key, value)
        assert await bench.submit(bad) == FAULT_DESC_FIELD, name
        after = valid_descriptor(rng, 0x42, bench.cpe)
        assert await bench.submit(after) == 0
        await bench.check_state()

        # The placeholder waits for the running job's record
        assert await bench.apb.read(COMPLETION_LEVEL) == 0, f"{name}: record pushed ahead of the running job"
        await bench.send_group()
        await bench.send_group()
        await bench.check_state()
        assert await bench.pop() == record_word(JOB_OK, 0x40, 0)
        assert await bench.pop() == record_word(JOB_DESC_ERROR, 0x41, 0), name
        await bench.run_to_completion()
        await bench.check_state()
        cases += 1

    # Duplicate IDs: of a running job, of a placeholder, and with a bad field too
    first = valid_descriptor(rng, 0x10, bench.cpe)
    first.group_count = 3
    assert await bench.submit(first) == 0
    await bench.start_job()
    dup = valid_descriptor(rng, 0x10, bench.cpe)
    assert await bench.submit(dup) == FAULT_DESC_DUP_ID
    other = valid_descriptor(rng, 0x11, bench.cpe)
    other.group_count = 1
    assert await bench.submit(other) == 0
    both = valid_descriptor(rng, 0x10, bench.cpe)
    both.k = 0
    assert await bench.submit(both) == FAULT_DESC_FIELD
    await bench.check_state()
    capture = await bench.apb.read(FAULT_CAPTURE)
    assert capture == 1 | FAULT_DESC_FIELD << 4 | 0x41 << 8, f"first fault not kept: {capture:#x}"
    assert await bench.apb.read(FAULT_COUNT + 4 * FAULT_DESC_DUP_ID) == 1
    assert await bench.apb.read(IRQ_STATUS) & IRQ_FAULT

    # Ingest sees only the accepted jobs, in order
    await bench.send_group(GRP_MALFORMED)
    await bench.send_group()
    await bench.send_group()
    await bench.start_job()
    await bench.send_group()
    await bench.check_state()
    records = [await bench.pop() for _ in range(4)]
    expected = [
        record_word(2, 0x10, 1),
        record_word(JOB_DESC_ERROR, 0x10, 0),
        record_word(JOB_OK, 0x11, 0),
        record_word(JOB_DESC_ERROR, 0x10, 0),
    ]
    assert records == expected, f"records {[hex(r) for r in records]}"
    started = [job_id for _, _, job_id in bench.monitor.starts]
    assert started[-2:] == [0x10, 0x11], f"started {started}"
    await bench.check_state()
    dut._log.info("%d field cases and the duplicate ID cases checked", cases)


@cocotb.test()
async def abort_cases(dut):
    """Aborts of queued, offered and running jobs, and aborts that meet the last status beat."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = await start_bench(dut)

    def submit_job(job_id, groups=2):
        descriptor = valid_descriptor(rng, job_id, bench.cpe)
        descriptor.group_count = groups
        return bench.submit(descriptor)

    # Queued job behind a running one becomes an ABORTED placeholder
    await submit_job(1)
    await bench.start_job()
    await submit_job(2)
    await submit_job(3)
    assert await bench.abort(2)
    await bench.check_state()
    assert not bench.monitor.job_aborts, "queued abort passed to ingest"
    await bench.send_group()
    await bench.send_group()
    started = await bench.start_job()
    assert started.job_id == 3, "aborted job was offered to ingest"
    await bench.send_group()
    await bench.send_group()
    await bench.check_state()
    assert [await bench.pop() for _ in range(3)] == [
        record_word(JOB_OK, 1, 0),
        record_word(JOB_ABORTED, 2, 0),
        record_word(JOB_OK, 3, 0),
    ]

    # Running job: abort goes to ingest and the job completes ABORTED at its last status
    await submit_job(4, groups=3)
    await bench.start_job()
    await bench.send_group()
    assert await bench.abort(4)
    await bench.check_state()
    assert await bench.abort(4) is False, "second abort of a running job found"
    await bench.send_group(last=True)
    await bench.check_state()
    assert await bench.pop() == record_word(JOB_ABORTED, 4, 1)

    # A beat that left in the cycle of the write, or earlier, makes the abort too late
    for job_id, offset in [(5, 1), (6, 0), (7, -1)]:
        await submit_job(job_id)
        await bench.start_job()
        await bench.send_group()
        slot, _ = bench.oldest_running()
        assert await bench.abort(job_id, last_beat=(slot, offset)) is False, f"offset {offset}"
        bench.at_ingest = None
        await bench.finish_input_of(slot)
        await bench.check_state()
        assert await bench.pop() == record_word(JOB_OK, job_id, 0)

    # A beat that leaves a cycle after the write is too early to escape it
    await submit_job(8)
    await bench.start_job()
    await bench.send_group()
    slot, _ = bench.oldest_running()
    assert await bench.abort(8, last_beat=(slot, 2))
    bench.at_ingest = None
    await bench.finish_input_of(slot)
    await bench.check_state()
    assert await bench.pop() == record_word(JOB_ABORTED, 8, 0)

    # Unknown IDs, placeholders and popped jobs are not found
    assert await bench.abort(7) is False
    assert await bench.abort(0x99) is False
    bad = valid_descriptor(rng, 0x18, bench.cpe)
    bad.det_mode = 3
    await bench.submit(bad)
    assert await bench.abort(0x18) is False
    await bench.check_state()
    assert await bench.pop() == record_word(JOB_DESC_ERROR, 0x18, 0)

    # The offered job is withdrawn by an abort, also in the cycle ingest would take it
    await submit_job(9)
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.start_valid.value) == 1
    assert await bench.abort(9)
    await ReadOnly()
    assert int(dut.start_valid.value) == 0, "aborted job still offered"
    await submit_job(10)

    def ready():
        dut.start_ready.value = 1

    before = len(bench.monitor.starts)
    assert await bench.abort(10, during=ready)
    dut.start_ready.value = 0
    assert len(bench.monitor.starts) == before, "job started in the cycle of its abort"
    await bench.check_state()
    assert [await bench.pop() for _ in range(2)] == [record_word(JOB_ABORTED, 9, 0), record_word(JOB_ABORTED, 10, 0)]
    assert await bench.apb.read(FAULT_COUNT + 4 * FAULT_ABORTED) == 5
    await bench.check_state()
    dut._log.info("abort cases checked, %d aborts towards ingest", len(bench.monitor.job_aborts))


@cocotb.test()
async def cut_job_waits_for_status_in_flight(dut):
    """A job cut by an abort completes only after its last group status has left the block."""
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    bench = await start_bench(dut)
    descriptor = valid_descriptor(rng, 0x21, bench.cpe)
    descriptor.group_count = 4
    await bench.submit(descriptor)
    job = await bench.start_job()
    await bench.send_group()
    slot, _ = bench.oldest_running()
    assert await bench.abort(0x21)
    await bench.check_state()

    # Ingest ends the input while one group still holds a context
    await FallingEdge(dut.clk)
    dut.slot_busy.value = 1 << slot
    dut.done_valid.value = 1
    dut.done_slot.value = slot
    dut.done_cut.value = 1
    await FallingEdge(dut.clk)
    dut.done_valid.value = 0
    dut.done_cut.value = 0
    bench.at_ingest = None

    # The context is freed as the ABORTED beat leaves the core, but its status
    # block is still on its way to memory
    await FallingEdge(dut.clk)
    dut.slot_busy.value = 0
    dut.status_pending.value = 1 << slot
    pushes = bench.monitor.pushes
    for _ in range(40):
        await FallingEdge(dut.clk)
    assert bench.monitor.pushes == pushes, "record pushed while a status of the job was pending"
    await bench.check_state()
    dut._log.info("cut job held for 40 cycles while slot %d had a status pending", slot)

    # The retired pulse comes with the pending bit still set, which clears after it
    bench.drive_status(slot, GRP_ABORTED, False)
    bench.model.group_status(job, GRP_ABORTED, False)
    await FallingEdge(dut.clk)
    bench.quiet_status()
    dut.status_pending.value = 0
    bench.model.input_cut(job)
    await bench.settle()
    assert bench.monitor.pushes == pushes + 1, "record not pushed after the last status left"
    await bench.check_state()
    assert await bench.pop() == record_word(JOB_ABORTED, 0x21, 1)
    await bench.check_state()


@cocotb.test()
async def cut_job_ignores_pending_input(dut):
    """Without the DMA a job cut by an abort completes once its contexts are free, whatever the pending input."""
    assert not _dma(), "this case is for a build without the DMA"
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    bench = await start_bench(dut)
    descriptor = valid_descriptor(rng, 0x21, bench.cpe)
    descriptor.group_count = 4
    await bench.submit(descriptor)
    job = await bench.start_job()
    await bench.send_group()
    slot, _ = bench.oldest_running()
    assert await bench.abort(0x21)
    await bench.check_state()

    # Ingest ends the input while one group still holds a context
    await FallingEdge(dut.clk)
    dut.slot_busy.value = 1 << slot
    dut.done_valid.value = 1
    dut.done_slot.value = slot
    dut.done_cut.value = 1
    await FallingEdge(dut.clk)
    dut.done_valid.value = 0
    dut.done_cut.value = 0
    bench.at_ingest = None
    dut.status_pending.value = (1 << SLOTS) - 1
    pushes = bench.monitor.pushes
    for _ in range(10):
        await FallingEdge(dut.clk)
    assert bench.monitor.pushes == pushes, "record pushed while a context of the job was held"

    # The context is freed with the status of its ABORTED beat, and the pending input stays set
    dut.slot_busy.value = 0
    bench.drive_status(slot, GRP_ABORTED, False)
    bench.model.group_status(job, GRP_ABORTED, False)
    await FallingEdge(dut.clk)
    bench.quiet_status()
    bench.model.input_cut(job)
    await bench.settle()
    assert bench.monitor.pushes == pushes + 1, "record not pushed after the last context was freed"
    dut.status_pending.value = 0
    await bench.check_state()
    assert await bench.pop() == record_word(JOB_ABORTED, 0x21, 1)
    await bench.check_state()
    dut._log.info("cut job in slot %d recorded with the pending input set on every slot", slot)


@cocotb.test()
async def abort_after_last_beat_left(dut):
    """An abort between a job's last status beat leaving the core and its retired pulse is too late."""
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    bench = await start_bench(dut)
    descriptor = valid_descriptor(rng, 0x42, bench.cpe)
    descriptor.group_count = 2
    await bench.submit(descriptor)
    job = await bench.start_job()
    await bench.send_group()
    slot, _ = bench.oldest_running()
    await bench.finish_input_of(slot)
    bench.at_ingest = None

    # Offer the last status beat for a few cycles, then let it leave the core
    await FallingEdge(dut.clk)
    dut.last_offered.value = 1
    dut.last_offered_slot.value = slot
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.last_offered.value = 0
    dut.status_pending.value = 1 << slot
    bench.model.last_beat_left(job)

    # Abort while the status block is still on its way to memory
    for _ in range(2):
        await FallingEdge(dut.clk)
    assert await bench.abort(0x42) is False, "abort after the last beat left was found"

    # The retired pulse follows, and the job completes with its own status
    await FallingEdge(dut.clk)
    bench.drive_status(slot, GRP_OK, True)
    bench.model.group_status(job, GRP_OK, True)
    await FallingEdge(dut.clk)
    bench.quiet_status()
    dut.status_pending.value = 0
    await bench.settle()
    await bench.check_state()
    assert await bench.pop() == record_word(JOB_OK, 0x42, 0)
    await bench.check_state()
    dut._log.info("abort between the last beat and its retired pulse reported not found")


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A reset during traffic empties the queue, the first cycle after it takes an access, and jobs run again."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = await start_bench(dut)
    await bench.apb.write(IRQ_ENABLE, 0xF)
    for job_id in range(1, 4):
        await bench.submit(valid_descriptor(rng, job_id, bench.cpe))
    await bench.start_job()
    await bench.send_group(last=True)
    await bench.start_job()
    await bench.check_state()
    assert int(dut.irq.value) == 1

    # Reset while a status beat and an APB write are in flight
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.pwrite.value = 1
    dut.paddr.value = JOB_SUBMIT
    dut.pwdata.value = 1
    dut.pstrb.value = 0xF
    slot, _ = bench.oldest_running()
    bench.drive_status(slot, GRP_OK, True)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await ReadOnly()
    assert int(dut.pready.value) == 0 and int(dut.irq.value) == 0
    await FallingEdge(dut.clk)
    bench.quiet_status()
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.start_valid.value) == 0 and int(dut.pending_valid.value) == 0
    assert int(dut.job_abort_valid.value) == 0 and int(dut.fault_valid.value) == 0

    # Read STATUS in the first cycle after reset
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.pwrite.value = 0
    dut.paddr.value = STATUS
    dut.penable.value = 1
    await ReadOnly()
    assert int(dut.pready.value) == 1 and int(dut.prdata.value) == 0
    await FallingEdge(dut.clk)
    idle_apb(dut)
    bench.reset_state()

    # The queue is empty and works again
    assert await bench.apb.read(COMPLETION) == 0
    await bench.check_state()
    for job_id in [1, 2, 3, 4]:
        assert await bench.submit(valid_descriptor(rng, job_id, bench.cpe)) == 0, "ID still held after reset"
    await bench.run_to_completion()
    await bench.check_state()
    assert [record & 0xFF0F for record in bench.records[-4:]] == [record_word(0, n, 0) & 0xFF0F for n in [1, 2, 3, 4]]
    dut._log.info("reset in mid-traffic checked")


BUILDS = {
    "handset": {"CPE": 0, "DMA": 1},
    "handset_nodma": {"CPE": 0, "DMA": 0},
    "cpe": {"CPE": 1, "DMA": 1},
}
DMA_ONLY = ["cut_job_waits_for_status_in_flight", "abort_after_last_beat_left"]
NO_DMA_ONLY = ["cut_job_ignores_pending_input"]


def _cases(dma):
    """Every cocotb test of this file that applies to the build."""
    kind = type(in_order_random)
    names = [name for name, value in globals().items() if isinstance(value, kind)]
    excluded = NO_DMA_ONLY if dma else DMA_ONLY
    return [name for name in names if name not in excluded]


@pytest.mark.parametrize("build", list(BUILDS))
def test_job_queue(build):
    parameters = BUILDS[build]
    name = ("cpe" if parameters["CPE"] else "hs") + ("" if parameters["DMA"] else "_nodma")
    pmd_sim.run(
        toplevel="pmd_job_queue_tb",
        sources=[
            "rtl/pmd_pkg.sv",
            "rtl/pmd_ctrl_if.sv",
            "rtl/pmd_abort_if.sv",
            "rtl/pmd_job_if.sv",
            "rtl/pmd_table_if.sv",
            "rtl/pmd_ring_if.sv",
            "rtl/pmd_status_if.sv",
            "rtl/pmd_fault_if.sv",
            "rtl/pmd_desc_check.sv",
            "rtl/pmd_job_queue.sv",
            "rtl/pmd_regs.sv",
            "dv/sva/pmd_regs_checker.sv",
            "dv/sva/pmd_regs_bind.sv",
            "dv/sva/pmd_job_queue_checker.sv",
            "dv/sva/pmd_job_queue_bind.sv",
            "dv/tests/unit/pmd_job_queue_tb.sv",
        ],
        build_name=f"job_queue_{name}",
        parameters=parameters,
        testcase=_cases(parameters["DMA"]),
        test_module="test_job_queue",
        extra_env={"PMD_CPE": str(parameters["CPE"]), "PMD_DMA": str(parameters["DMA"])},
    )

"""Register file tests."""

import dataclasses
import os
import random
import re
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import ctrl_bench
import pmd_sim
from ctrl_bench import (
    ABORT,
    ABORT_STATUS,
    BUILD,
    COMPLETION,
    COMPLETION_LEVEL,
    CTRL,
    FAULT_CAPTURE,
    FAULT_COUNT,
    ID,
    ID_VALUE,
    IRQ_CLEAR,
    IRQ_ENABLE,
    IRQ_FAULT,
    IRQ_RING_HALT,
    IRQ_STATUS,
    IRQ_SUBMIT_OVERFLOW,
    JOB_SUBMIT,
    JOB_WORD,
    LABEL,
    RING_BASE_HI,
    RING_BASE_LO,
    RING_CTRL,
    RING_HEAD,
    RING_SIZE,
    RING_TAIL,
    STAT_CLEAR,
    STAT_GROUPS_KBEST,
    STAT_GROUPS_LMMSE,
    STAT_JOBS,
    STAT_RES,
    STATUS,
    THRESHOLD,
    VERSION,
    ApbPort,
    apb_host,
    idle_apb,
    mapped_words,
    merge,
    reset,
    start_clock,
    table_words,
)
from pmd_model import cpe as cpe_model
from pmd_model import fixed
from pmd_model import packets as pk
from pmd_reset import check_reset_held

SOURCES = 4
FAULT_CODES = 16
RELEASE_MAJOR = 1
RELEASE_MINOR = 0


def _cpe():
    return os.environ.get("PMD_CPE") == "1"


def _live_sources():
    """Fault sources that the build counts, the DMA source last."""
    return SOURCES if os.environ.get("PMD_DMA") == "1" else SOURCES - 1


def _build_value(cpe):
    nr, layers = (8, 8) if cpe else (4, 4)
    return pk.build_word(nr, layers, int(cpe))


def _quiet_inputs(dut):
    idle_apb(dut)
    dut.submit_accept.value = 1
    dut.abort_done.value = 0
    dut.abort_found.value = 0
    dut.completion_push.value = 0
    dut.completion.value = 0
    dut.completion_level.value = 0
    dut.slots_used.value = 0
    dut.ingest_busy.value = 0
    dut.threshold_bank.value = 0
    dut.threshold_mod.value = 0
    dut.threshold_bucket.value = 0
    dut.label_bank.value = 0
    dut.label_mod.value = 0
    dut.ring_head.value = 0
    dut.ring_halt.value = 0
    dut.ring_busy.value = 0
    dut.fault_valid.value = 0
    dut.fault_code.value = 0
    dut.fault_job_id.value = 0
    dut.fault_group.value = 0
    dut.status_valid.value = 0
    dut.status_slot.value = 0
    dut.status_code.value = 0
    dut.status_job_last.value = 0
    dut.status_kbest.value = 0
    dut.status_re_count.value = 0
    dut.status_pending.value = 0
    dut.ring_submit_valid.value = 0
    dut.ring_submit_image.value = 0


async def _start(dut):
    await check_reset_held(dut)
    _quiet_inputs(dut)
    dut.rst_n.value = 0
    start_clock(dut)
    await reset(dut)


def _reset_value(offset, cpe):
    if offset == ID:
        return ID_VALUE
    if offset == BUILD:
        return _build_value(cpe)
    if offset == VERSION:
        return RELEASE_MAJOR << 8 | RELEASE_MINOR
    return 0


@cocotb.test()
async def register_map_after_reset(dut):
    """Every word reads its reset value, and unmapped words return PSLVERR."""
    cpe = _cpe()
    await _start(dut)
    host = apb_host(dut)
    mapped = mapped_words(cpe)
    tables = set(table_words(THRESHOLD)) | set(table_words(LABEL))
    checked = 0

    # Read every word of the 4 KB space
    for offset in range(0, 0x1000, 4):
        error = offset not in mapped
        value = int.from_bytes(await host.read(offset, error_expected=error), "little")
        if error:
            assert value == 0, f"unmapped {offset:#05x} read {value:#x}"
        elif offset not in tables:
            expected = _reset_value(offset, cpe)
            assert value == expected, f"{offset:#05x} reset value {value:#x}, expected {expected:#x}"
        checked += 1
        if checked % 256 == 0:
            dut._log.info("%d words read", checked)

    # Write ones to every unmapped word, which must change nothing
    for offset in range(0, 0x1000, 4):
        if offset not in mapped:
            await host.write(offset, 0xFFFFFFFF, error_expected=True)
    for offset in sorted(mapped - tables):
        if offset == COMPLETION:
            continue
        value = int.from_bytes(await host.read(offset), "little")
        assert value == _reset_value(offset, cpe), f"{offset:#05x} changed by unmapped writes: {value:#x}"
    dut._log.info("%d mapped and %d unmapped words checked", len(mapped), 1024 - len(mapped))

    # Read the release number past a write, which VERSION ignores without PSLVERR
    await host.write(VERSION, 0xFFFFFFFF)
    version = int.from_bytes(await host.read(VERSION), "little")
    major, minor = version >> 8 & 0xFF, version & 0xFF
    assert version >> 16 == 0, f"VERSION reads {version:#x}, bits 31:16 not zero"
    assert (major, minor) == (RELEASE_MAJOR, RELEASE_MINOR), f"VERSION reads release {major}.{minor}"
    dut._log.info("VERSION reads release %d.%d", major, minor)


@cocotb.test()
async def read_write_with_strobes(dut):
    """RW registers and tables keep strobed bytes, and the look-up ports follow the tables."""
    cpe = _cpe()
    rng = random.Random(cocotb.RANDOM_SEED)
    await _start(dut)
    host = apb_host(dut)

    # Writable fields of each RW word
    masks = {CTRL: 0x3 if cpe else 0x1, IRQ_ENABLE: 0xF}
    masks.update({JOB_WORD + 4 * index: 0xFFFFFFFF for index in range(16)})
    masks.update({offset: 0xFFFFFFFF for offset in table_words(THRESHOLD)})
    for offset in table_words(LABEL):
        masks[offset] = 0xFFFFFF if offset & 4 else 0xFFFFFFFF
    if cpe:
        masks.update({RING_BASE_LO: 0xFFFFFFC0, RING_BASE_HI: 0xFFFFFFFF, RING_SIZE: 0x1FF, RING_TAIL: 0x1FF})

    # Tables are not reset, so load them whole first
    expected = {offset: 0 for offset in masks}
    for offset in table_words(THRESHOLD) + table_words(LABEL):
        data = rng.getrandbits(32)
        await host.write(offset, data)
        expected[offset] = data & masks[offset]

    for step in range(600):
        offset = rng.choice(sorted(masks))
        data = rng.getrandbits(32)
        strobe = rng.randrange(16)
        await host.write(offset, data, strb=strobe)
        expected[offset] = merge(expected[offset], data, strobe) & masks[offset]
        if rng.random() < 0.3:
            check = rng.choice(sorted(masks))
            value = int.from_bytes(await host.read(check), "little")
            assert value == expected[check], f"{check:#05x} read {value:#x}, expected {expected[check]:#x}"
        if step % 200 == 199:
            dut._log.info("%d strobed writes", step + 1)

    for offset in sorted(masks):
        value = int.from_bytes(await host.read(offset), "little")
        assert value == expected[offset], f"{offset:#05x} read {value:#x}, expected {expected[offset]:#x}"

    # Look up every table entry through the read ports
    await FallingEdge(dut.clk)
    for bank in range(2):
        for mod in range(4):
            dut.label_bank.value = bank
            dut.label_mod.value = mod
            for bucket in range(8):
                dut.threshold_bank.value = bank
                dut.threshold_mod.value = mod
                dut.threshold_bucket.value = bucket
                await ReadOnly()
                if mod < 3:
                    word = expected[THRESHOLD + 0x20 * bank + 8 * mod + 4 * (bucket // 4)]
                    byte = (word >> (8 * (bucket % 4))) & 0xFF
                    axis = expected[LABEL + 0x20 * bank + 8 * mod]
                    bit_map = expected[LABEL + 0x20 * bank + 8 * mod + 4]
                else:
                    byte = axis = bit_map = 0
                assert int(dut.threshold.value) == byte, f"threshold bank {bank} mod {mod} bucket {bucket}"
                assert int(dut.axis_label.value) == axis, f"axis labels bank {bank} mod {mod}"
                assert int(dut.bit_map.value) == bit_map, f"bit map bank {bank} mod {mod}"
                await FallingEdge(dut.clk)

    # Outputs follow CTRL and the ring registers
    assert int(dut.kbest_clk_force.value) == expected[CTRL] & 1
    if cpe:
        assert int(dut.ring_enable.value) == expected[CTRL] >> 1 & 1
        assert int(dut.ring_base.value) == expected[RING_BASE_HI] << 32 | expected[RING_BASE_LO]
        assert int(dut.ring_size.value) == expected[RING_SIZE]
        assert int(dut.ring_tail.value) == expected[RING_TAIL]
    else:
        assert int(dut.ring_enable.value) == 0 and int(dut.ring_base.value) == 0
    dut._log.info("%d registers and %d table entries checked", len(masks), 2 * 3 * 8)


@cocotb.test()
async def submit_abort_and_pop_commands(dut):
    """JOB_SUBMIT, ABORT and COMPLETION reach the queue in the access cycle only."""
    rng = random.Random(cocotb.RANDOM_SEED)
    await _start(dut)
    apb = ApbPort(dut)
    image = [rng.getrandbits(32) for _ in range(16)]
    for index, word in enumerate(image):
        await apb.write(JOB_WORD + 4 * index, word)
    checks = 0
    for data, strobe, accept, fires in [(1, 0xF, 1, 1), (0, 0xF, 1, 0), (1, 0xE, 1, 0), (3, 0x1, 1, 1), (1, 0xF, 0, 1)]:
        dut.submit_accept.value = accept
        await FallingEdge(dut.clk)
        task = cocotb.start_soon(apb.write(JOB_SUBMIT, data, strobe=strobe, error=int(fires and not accept)))
        pulses = []
        image_ok = True
        for _ in range(4):
            await ReadOnly()
            pulses.append(int(dut.submit_valid.value))
            if int(dut.submit_valid.value):
                staged = int(dut.submit_image.value)
                image_ok = all((staged >> (32 * index)) & 0xFFFFFFFF == word for index, word in enumerate(image))
            await FallingEdge(dut.clk)
        await task
        assert sum(pulses) == fires, f"submit data {data} strobe {strobe:#x}: {sum(pulses)} pulses"
        assert image_ok, "submitted image differs from the staging words"
        overflow = await apb.read(STATUS) & 1
        assert overflow == int(fires and not accept), f"SUBMIT_OVERFLOW {overflow}"
        irq_status = await apb.read(IRQ_STATUS)
        assert bool(irq_status & IRQ_SUBMIT_OVERFLOW) == bool(fires and not accept)
        await apb.write(STATUS, 1)
        await apb.write(IRQ_CLEAR, IRQ_SUBMIT_OVERFLOW)
        checks += 1
    dut.submit_accept.value = 1

    # Abort: the ID goes out with the write, and the queue's answer a cycle later is latched
    for job_id, found, strobe, fires in [(0x5A, 1, 0xF, 1), (0x11, 0, 0x1, 1), (0x22, 1, 0xE, 0)]:
        before = await apb.read(ABORT_STATUS)
        await FallingEdge(dut.clk)
        task = cocotb.start_soon(apb.write(ABORT, job_id, strobe=strobe))
        pulses = 0
        for _ in range(5):
            await ReadOnly()
            answer = int(dut.abort_valid.value)
            if answer:
                pulses += 1
                assert int(dut.abort_id.value) == job_id
            await FallingEdge(dut.clk)
            dut.abort_done.value = answer
            dut.abort_found.value = found if answer else 0
        await task
        assert pulses == fires
        status = await apb.read(ABORT_STATUS)
        expected = (1 | found << 1 | job_id << 8) if fires else before
        assert status == expected, f"ABORT_STATUS {status:#x}, expected {expected:#x}"
        checks += 1

    # Pop only when the head record is valid
    for record, level in [(0x00031A51, 2), (0, 0), (0x12345671, 1)]:
        dut.completion.value = record
        dut.completion_level.value = level
        await FallingEdge(dut.clk)
        task = cocotb.start_soon(apb.read(COMPLETION))
        pulses = 0
        for _ in range(4):
            await ReadOnly()
            pulses += int(dut.completion_pop.value)
            await FallingEdge(dut.clk)
        value = await task
        assert value == record and pulses == (record & 1), f"COMPLETION {value:#x}, {pulses} pops"
        assert await apb.read(COMPLETION_LEVEL) == level
        irq_status = await apb.read(IRQ_STATUS)
        assert bool(irq_status & 1) == (level != 0), "COMPLETION cause does not follow the level"
        checks += 1

    # A write to COMPLETION is ignored and pops nothing
    dut.completion.value = 0x00031A51
    dut.completion_level.value = 1
    await FallingEdge(dut.clk)
    task = cocotb.start_soon(apb.write(COMPLETION, 0xFFFFFFFF))
    for _ in range(4):
        await ReadOnly()
        assert int(dut.completion_pop.value) == 0, "write to COMPLETION popped a record"
        await FallingEdge(dut.clk)
    await task
    dut._log.info("%d command cases checked", checks + 1)


class FaultModel:
    """Fault capture, counters and interrupt causes as the register table defines them."""

    def __init__(self, sources=SOURCES):
        self.sources = sources
        self.capture = 0
        self.counts = [0] * FAULT_CODES
        self.causes = 0
        self.enable = 0
        self.irq_next = 0

    def cycle(self, events, write):
        """Advance one clock; events is a list of (source, code, job, group), write is (offset, data, strobe) or None."""
        offset, data, strobe = write if write else (None, 0, 0)
        events = [event for event in events if event[0] < self.sources]
        clear_capture = offset == FAULT_CAPTURE and strobe & 1 and data & 1
        if events and (not self.capture & 1 or clear_capture):
            _, code, job, group = min(events, key=lambda event: (event[1], event[0]))
            self.capture = 1 | code << 4 | job << 8 | group << 16
        elif clear_capture:
            self.capture = 0
        for _, code, _, _ in events:
            self.counts[code] = min(self.counts[code] + 1, 0xFFFF)
        if offset is not None and FAULT_COUNT <= offset < FAULT_COUNT + 64 and strobe & 0x3:
            self.counts[(offset - FAULT_COUNT) // 4] = 0
        irq = self.irq_next
        self.irq_next = int(self.causes & self.enable != 0)
        if events:
            self.causes |= IRQ_FAULT
        elif offset == IRQ_CLEAR and strobe & 1:
            self.causes &= ~(data & IRQ_FAULT)
        if offset == IRQ_ENABLE and strobe & 1:
            self.enable = data & 0xF
        return irq

    def read(self, offset):
        if offset == FAULT_CAPTURE:
            return self.capture
        if offset == IRQ_STATUS:
            return self.causes
        return self.counts[(offset - FAULT_COUNT) // 4]


@cocotb.test()
async def faults_and_interrupts_random(dut):
    """Random faults from every source against capture, counters, causes and irq, with clears in the same cycles."""
    rng = random.Random(cocotb.RANDOM_SEED)
    await _start(dut)
    model = FaultModel(_live_sources())
    access = None
    phase = 0
    counters = {"same_cycle_clears": 0, "multi_fault_cycles": 0, "reads": 0, "events": 0}
    await FallingEdge(dut.clk)

    for cycle in range(6000):
        # Draw this cycle's faults
        events = []
        if rng.random() < 0.3:
            for source in rng.sample(range(SOURCES), rng.randint(1, 3)):
                events.append((source, rng.randint(1, 12), rng.getrandbits(8), rng.getrandbits(16)))
        valid = code = job = group = 0
        for source, fault_code, fault_job, fault_group in events:
            valid |= 1 << source
            code |= fault_code << (4 * source)
            job |= fault_job << (8 * source)
            group |= fault_group << (16 * source)
        dut.fault_valid.value = valid
        dut.fault_code.value = code
        dut.fault_job_id.value = job
        dut.fault_group.value = group

        # Step the APB master, one access at a time
        write = None
        in_read_only = False
        if phase == 0 and rng.random() < 0.5:
            kind = rng.random()
            if kind < 0.2:
                access = (True, FAULT_CAPTURE, rng.choice([1, 0, 0xFFFFFFFF]), rng.choice([0xF, 0x1, 0xE]))
            elif kind < 0.4:
                access = (True, FAULT_COUNT + 4 * rng.randrange(16), rng.getrandbits(32), rng.choice([0xF, 0x1, 0x2, 0xC]))
            elif kind < 0.55:
                access = (True, IRQ_CLEAR, rng.choice([IRQ_FAULT, 0xF, 0]), rng.choice([0xF, 0x1, 0xE]))
            elif kind < 0.6:
                access = (True, IRQ_ENABLE, rng.getrandbits(4), 0xF)
            else:
                access = (False, rng.choice([FAULT_CAPTURE, IRQ_STATUS, FAULT_COUNT + 4 * rng.randrange(16)]), 0, 0)
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(access[0])
            dut.paddr.value = access[1]
            dut.pwdata.value = access[2]
            dut.pstrb.value = access[3]
            phase = 1
        elif phase == 1:
            dut.penable.value = 1
            phase = 2
            if access[0]:
                write = access[1:]
                counters["same_cycle_clears"] += any(event[0] < model.sources for event in events)
            else:
                await ReadOnly()
                in_read_only = True
                value = int(dut.prdata.value)
                expected = model.read(access[1])
                assert value == expected, f"cycle {cycle}: {access[1]:#05x} read {value:#x}, expected {expected:#x}"
                counters["reads"] += 1
        elif phase == 2:
            idle_apb(dut)
            phase = 0

        # Compare irq before the edge, then apply the edge to the model
        if not in_read_only:
            await ReadOnly()
        expected_irq = model.cycle(events, write)
        assert int(dut.irq.value) == expected_irq, f"cycle {cycle}: irq {int(dut.irq.value)}, expected {expected_irq}"
        live = [event for event in events if event[0] < model.sources]
        counters["multi_fault_cycles"] += len(live) > 1
        counters["events"] += len(live)
        await FallingEdge(dut.clk)
        if cycle % 2000 == 1999:
            dut._log.info("%d cycles: %s", cycle + 1, counters)

    dut.fault_valid.value = 0
    idle_apb(dut)
    apb = ApbPort(dut)
    for code in range(FAULT_CODES):
        value = await apb.read(FAULT_COUNT + 4 * code)
        assert value == model.counts[code], f"FAULT_COUNT{code} {value}, expected {model.counts[code]}"
    assert counters["same_cycle_clears"] > 20 and counters["multi_fault_cycles"] > 100
    dut._log.info("done: %s", counters)


@cocotb.test()
async def fault_counter_saturates(dut):
    """A counter stops at 0xFFFF, and a write in the cycle of an increment leaves zero."""
    await _start(dut)
    apb = ApbPort(dut)
    await FallingEdge(dut.clk)

    # Raise code 9 on every source until the counter must saturate
    live = _live_sources()
    dut.fault_valid.value = (1 << SOURCES) - 1
    dut.fault_code.value = sum(9 << (4 * source) for source in range(SOURCES))
    cycles = 0xFFFF // live + 10
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        if cycle % 5000 == 4999:
            dut._log.info("%d cycles of faults", cycle + 1)
    value = await apb.read(FAULT_COUNT + 4 * 9)
    assert value == 0xFFFF, f"saturated counter reads {value:#x}"

    # Write while the increments continue, then count one more cycle
    await apb.write(FAULT_COUNT + 4 * 9, 0)
    await FallingEdge(dut.clk)
    dut.fault_valid.value = 0
    value = await apb.read(FAULT_COUNT + 4 * 9)
    assert value == live, f"counter after clear and one more cycle of faults reads {value}"
    capture = await apb.read(FAULT_CAPTURE)
    assert capture & 1 and (capture >> 4) & 0xF == 9
    dut._log.info("counter saturated after %d cycles and cleared", cycles)


@cocotb.test()
async def statistics_random(dut):
    """Statistics count OK groups by detector, REs and pushed records, and STAT_CLEAR wins over a count."""
    rng = random.Random(cocotb.RANDOM_SEED)
    await _start(dut)
    expected = {STAT_GROUPS_LMMSE: 0, STAT_GROUPS_KBEST: 0, STAT_RES: 0, STAT_JOBS: 0}
    access = None
    phase = 0
    clears_with_counts = 0
    await FallingEdge(dut.clk)

    for cycle in range(4000):
        valid = rng.random() < 0.4
        code = rng.choice([0, 0, 0, 1, 2, 3])
        kbest = rng.getrandbits(1)
        re_count = rng.randint(0, 48)
        push = rng.random() < 0.2
        dut.status_valid.value = int(valid)
        dut.status_code.value = code
        dut.status_kbest.value = kbest
        dut.status_re_count.value = re_count
        dut.status_slot.value = rng.randrange(4)
        dut.status_job_last.value = rng.getrandbits(1)
        dut.completion_push.value = int(push)

        clear = False
        if phase == 0 and rng.random() < 0.3:
            if rng.random() < 0.1:
                access = (True, STAT_CLEAR, rng.choice([1, 0]), rng.choice([0xF, 0x2]))
            else:
                access = (False, rng.choice(sorted(expected)), 0, 0)
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(access[0])
            dut.paddr.value = access[1]
            dut.pwdata.value = access[2]
            dut.pstrb.value = access[3]
            phase = 1
        elif phase == 1:
            dut.penable.value = 1
            phase = 2
            if access[0]:
                clear = bool(access[2] & 1 and access[3] & 1)
                clears_with_counts += clear and (valid or push)
            else:
                await ReadOnly()
                value = int(dut.prdata.value)
                assert value == expected[access[1]], f"cycle {cycle}: {access[1]:#05x} {value}, expected {expected[access[1]]}"
        elif phase == 2:
            idle_apb(dut)
            phase = 0

        # Apply the edge
        if clear:
            expected = dict.fromkeys(expected, 0)
        else:
            if valid and code == 0:
                expected[STAT_GROUPS_KBEST if kbest else STAT_GROUPS_LMMSE] += 1
            if valid:
                expected[STAT_RES] += re_count
            if push:
                expected[STAT_JOBS] += 1
        await FallingEdge(dut.clk)
        if cycle % 2000 == 1999:
            dut._log.info("%d cycles: %s", cycle + 1, expected)

    dut.status_valid.value = 0
    dut.completion_push.value = 0
    idle_apb(dut)
    apb = ApbPort(dut)
    for offset, value in expected.items():
        assert await apb.read(offset) == value, f"{offset:#05x} final value"
    assert clears_with_counts > 0
    dut._log.info("statistics match, %d clears met a count", clears_with_counts)


@cocotb.test()
async def reset_first_access_and_mid_traffic(dut):
    """PREADY is low in reset, the first cycle after reset takes an access, and a reset clears every control register."""
    cpe = _cpe()
    await _start(dut)
    apb = ApbPort(dut)

    # Load control state
    await apb.write(CTRL, 0x3)
    await apb.write(IRQ_ENABLE, 0xF)
    await apb.write(JOB_WORD, 0x12345678)
    dut.submit_accept.value = 0
    await apb.write(JOB_SUBMIT, 1, error=1)
    dut.submit_accept.value = 1
    dut.fault_valid.value = 1
    dut.fault_code.value = 3
    await FallingEdge(dut.clk)
    dut.fault_valid.value = 0
    await apb.write(ABORT, 0x44)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.irq.value) == 1, "irq not raised before the reset"

    # Reset in the middle of an access
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.pwrite.value = 1
    dut.paddr.value = JOB_WORD + 4
    dut.pwdata.value = 0xDEADBEEF
    dut.pstrb.value = 0xF
    dut.rst_n.value = 0
    await ReadOnly()
    assert int(dut.irq.value) == 0, "irq high in the first reset cycle"
    for _ in range(3):
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        await ReadOnly()
        assert int(dut.pready.value) == 0, "pready high in reset"
        assert int(dut.pslverr.value) == 0 and int(dut.irq.value) == 0

    # Access phase in the first cycle after reset
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.penable.value = 1
    dut.pwrite.value = 0
    dut.paddr.value = ID
    await ReadOnly()
    assert int(dut.pready.value) == 1, "pready low in the first cycle after reset"
    assert int(dut.prdata.value) == ID_VALUE
    await FallingEdge(dut.clk)
    idle_apb(dut)

    # Every control register is back to its reset value
    for offset in [CTRL, STATUS, IRQ_ENABLE, IRQ_STATUS, ABORT_STATUS, FAULT_CAPTURE, JOB_WORD, JOB_WORD + 4]:
        value = await apb.read(offset)
        assert value == 0, f"{offset:#05x} reads {value:#x} after reset"
    for code in range(FAULT_CODES):
        assert await apb.read(FAULT_COUNT + 4 * code) == 0
    assert int(dut.kbest_clk_force.value) == 0 and int(dut.irq.value) == 0

    # A write in the first cycle after another reset takes effect
    await reset(dut, cycles=2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.psel.value = 1
    dut.pwrite.value = 1
    dut.paddr.value = IRQ_ENABLE
    dut.pwdata.value = 0x5
    dut.pstrb.value = 0xF
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.penable.value = 1
    await ReadOnly()
    assert int(dut.pready.value) == 1 and int(dut.pslverr.value) == 0
    await FallingEdge(dut.clk)
    idle_apb(dut)
    assert await apb.read(IRQ_ENABLE) == 0x5, "write in the first cycle after reset lost"
    if cpe:
        assert await apb.read(RING_SIZE) == 0
    dut._log.info("reset checks passed")


@cocotb.test()
async def ring_registers_and_halt(dut):
    """Ring registers exist only in the CPE build, and a halt sets HALTED and RING_HALT over a clear."""
    cpe = _cpe()
    await _start(dut)
    apb = ApbPort(dut)
    dut.ring_head.value = 0x1A5

    if not cpe:
        for offset in [RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_HEAD, RING_TAIL, RING_CTRL]:
            assert await apb.read(offset, error=1) == 0
            await apb.write(offset, 0xFFFFFFFF, error=1)
        dut.ring_halt.value = 1
        await FallingEdge(dut.clk)
        dut.ring_halt.value = 0
        assert await apb.read(IRQ_STATUS) & IRQ_RING_HALT == 0
        assert int(dut.ring_halted.value) == 0
        dut._log.info("handset: ring registers unmapped, halt ignored")
        return

    assert await apb.read(RING_HEAD) == 0x1A5
    await apb.write(RING_HEAD, 0, error=0)
    assert await apb.read(RING_HEAD) == 0x1A5, "RING_HEAD is read-only"

    # Halt pulse
    await FallingEdge(dut.clk)
    dut.ring_halt.value = 1
    await FallingEdge(dut.clk)
    dut.ring_halt.value = 0
    assert await apb.read(RING_CTRL) == 1
    assert await apb.read(IRQ_STATUS) & IRQ_RING_HALT
    assert int(dut.ring_halted.value) == 1

    # Halt in the cycle of the clears keeps both set
    def halt():
        dut.ring_halt.value = 1

    def quiet():
        dut.ring_halt.value = 0

    await apb.write(RING_CTRL, 1, during=halt, after=quiet)
    assert await apb.read(RING_CTRL) == 1, "HALTED cleared in the cycle of a halt"
    await apb.write(IRQ_CLEAR, IRQ_RING_HALT, during=halt, after=quiet)
    assert await apb.read(IRQ_STATUS) & IRQ_RING_HALT, "RING_HALT cleared in the cycle of a halt"

    # Plain clears
    await apb.write(RING_CTRL, 1)
    await apb.write(IRQ_CLEAR, IRQ_RING_HALT)
    assert await apb.read(RING_CTRL) == 0
    assert await apb.read(IRQ_STATUS) & IRQ_RING_HALT == 0
    dut._log.info("CPE: ring registers and halt checked")


def _image_value(words):
    return sum(word << (32 * index) for index, word in enumerate(words))


class RingSource:
    """Offer descriptors as the DMA does, each held until the cycle it enters a slot.

    It also answers every ABORT a cycle after its write, as the job queue does,
    and logs per cycle what reached the queue.
    """

    def __init__(self, dut, staged):
        self.dut = dut
        self.staged = _image_value(staged)
        self.waiting = []
        self.cycle = 0
        self.log = []
        self.offered_at = {}
        self.task = cocotb.start_soon(self._run())

    def offer(self, words):
        """Queue a descriptor, driven at once when nothing else is offered."""
        self.waiting.append(_image_value(words))
        self.dut.ring_submit_valid.value = 1
        self.dut.ring_submit_image.value = self.waiting[0]

    async def _run(self):
        dut = self.dut
        accepted = False
        abort_seen = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if accepted:
                self.waiting.pop(0)
            dut.abort_done.value = abort_seen
            dut.abort_found.value = 0
            dut.ring_submit_valid.value = int(bool(self.waiting))
            if self.waiting:
                dut.ring_submit_image.value = self.waiting[0]
            await ReadOnly()
            if int(dut.ring_submit_valid.value):
                self.offered_at.setdefault(int(dut.ring_submit_image.value), self.cycle)
            accepted = bool(int(dut.ring_submit_accept.value))
            abort_seen = int(dut.abort_valid.value)
            entered = None
            if int(dut.submit_valid.value) and int(dut.submit_accept.value):
                image = int(dut.submit_image.value)
                entered = "apb" if image == self.staged else image
            self.log.append({
                "cycle": self.cycle,
                "entered": entered,
                "ring_accept": int(accepted),
                "abort": abort_seen,
                "abort_done": int(dut.abort_done.value),
                "slot_free": int(dut.ring_slot_free.value),
                "offered": int(dut.ring_submit_valid.value),
            })

    def entries(self):
        return [(entry["cycle"], entry["entered"]) for entry in self.log if entry["entered"] is not None]


@cocotb.test()
async def ring_submit_meets_apb(dut):
    """A ring descriptor enters after a JOB_SUBMIT of the same cycle, and never beside an APB command."""
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    cpe = _cpe()
    await _start(dut)
    apb = ApbPort(dut)
    staged = [rng.getrandbits(32) for _ in range(16)]
    for index, word in enumerate(staged):
        await apb.write(JOB_WORD + 4 * index, word)
    images = [[rng.getrandbits(32) for _ in range(16)] for _ in range(4)]
    values = [_image_value(words) for words in images]
    ring = RingSource(dut, staged)

    if not cpe:
        ring.offer(images[0])
        for _ in range(20):
            await FallingEdge(dut.clk)
        ring.task.cancel()
        dut.ring_submit_valid.value = 0
        assert ring.entries() == [], f"handset entered ring descriptors {ring.entries()}"
        assert all(not entry["slot_free"] and not entry["ring_accept"] for entry in ring.log)
        dut._log.info("handset: ring submit path ignored for %d cycles", len(ring.log))
        return

    # Alone, a descriptor enters in the cycle it is offered
    ring.offer(images[0])
    for _ in range(4):
        await FallingEdge(dut.clk)
    assert ring.entries() == [(ring.offered_at[values[0]], values[0])], f"entries {ring.entries()}"
    dut._log.info("ring descriptor entered alone")

    # Offered in the access cycle of a JOB_SUBMIT: the APB image enters first
    start = len(ring.log)
    await apb.write(JOB_SUBMIT, 1, during=lambda: ring.offer(images[1]))
    for _ in range(4):
        await FallingEdge(dut.clk)
    entries = [entry for entry in ring.log[start:] if entry["entered"] is not None]
    assert [entry["entered"] for entry in entries] == ["apb", values[1]], f"entries {entries}"
    assert entries[0]["ring_accept"] == 0 and entries[1]["ring_accept"] == 1
    assert entries[1]["cycle"] > entries[0]["cycle"]
    dut._log.info("JOB_SUBMIT entered in cycle %d, the ring descriptor in cycle %d", entries[0]["cycle"],
                  entries[1]["cycle"])

    # With no slot free the descriptor waits, then enters once one is
    dut.submit_accept.value = 0
    start = len(ring.log)
    ring.offer(images[2])
    for _ in range(12):
        await FallingEdge(dut.clk)
    waited = ring.log[start:]
    assert all(entry["entered"] is None and not entry["slot_free"] and not entry["ring_accept"] for entry in waited)
    assert waited[-1]["offered"] == 1, "descriptor withdrawn while waiting"
    dut.submit_accept.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
    assert [entry["entered"] for entry in ring.log[start:] if entry["entered"] is not None] == [values[2]]
    assert ring.log[-1]["slot_free"] == 1
    dut._log.info("ring descriptor waited %d cycles for a free slot", len(waited))

    # Offered in the access cycle of an ABORT: it enters after the abort is judged
    start = len(ring.log)
    await apb.write(ABORT, 0x33, during=lambda: ring.offer(images[3]))
    for _ in range(6):
        await FallingEdge(dut.clk)
    window = ring.log[start:]
    entered = [entry for entry in window if entry["entered"] is not None]
    assert [entry["entered"] for entry in entered] == [values[3]], f"entries {entered}"
    assert not entered[0]["abort"] and not entered[0]["abort_done"], "ring descriptor entered beside an abort"
    abort_cycle = next(entry["cycle"] for entry in window if entry["abort"])
    assert entered[0]["cycle"] >= abort_cycle + 2
    dut._log.info("ABORT written in cycle %d, the ring descriptor entered in cycle %d", abort_cycle,
                  entered[0]["cycle"])
    ring.task.cancel()


@cocotb.test()
async def ring_busy(dut):
    """RING_CTRL.BUSY is bit 1, read-only, follows the DMA and sits beside HALTED."""
    cpe = _cpe()
    await _start(dut)
    apb = ApbPort(dut)
    error = 0 if cpe else 1
    await FallingEdge(dut.clk)
    dut.ring_busy.value = 1
    assert await apb.read(RING_CTRL, error=error) == (2 if cpe else 0)
    await apb.write(RING_CTRL, 3, error=error)
    assert await apb.read(RING_CTRL, error=error) == (2 if cpe else 0), "BUSY changed by a write"
    await FallingEdge(dut.clk)
    dut.ring_halt.value = 1
    await FallingEdge(dut.clk)
    dut.ring_halt.value = 0
    assert await apb.read(RING_CTRL, error=error) == (3 if cpe else 0)
    dut.ring_busy.value = 0
    assert await apb.read(RING_CTRL, error=error) == (1 if cpe else 0)
    await apb.write(RING_CTRL, 1, error=error)
    assert await apb.read(RING_CTRL, error=error) == 0
    dut._log.info("%s: RING_CTRL.BUSY checked", "CPE" if cpe else "handset")


@cocotb.test()
async def ring_head_clear(dut):
    """Every write of RING_BASE_LO, RING_BASE_HI or RING_SIZE clears RING_HEAD once."""
    cpe = _cpe()
    await _start(dut)
    apb = ApbPort(dut)
    clears = []
    cycle = 0

    async def watch():
        nonlocal cycle
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.ring_head_clear.value):
                clears.append(cycle)

    watcher = cocotb.start_soon(watch())
    error = 0 if cpe else 1

    # Base and size writes clear the head, whatever their strobes, and other ring writes do not
    writes = [(RING_BASE_LO, 0x1000, 0xF, 1), (RING_BASE_HI, 0x2, 0xF, 1), (RING_SIZE, 8, 0xF, 1),
              (RING_SIZE, 8, 0x0, 1), (RING_BASE_LO, 0, 0x2, 1), (RING_TAIL, 3, 0xF, 0),
              (RING_CTRL, 1, 0xF, 0), (RING_HEAD, 0, 0xF, 0)]
    for offset, data, strobe, clear in writes:
        before = len(clears)
        await apb.write(offset, data, strobe=strobe, error=error)
        await apb.read(offset, error=error)
        want = clear if cpe else 0
        assert len(clears) - before == want, (
            f"write {offset:#05x} strobe {strobe:#x}: {len(clears) - before} head clears, expected {want}"
        )
    watcher.cancel()
    dut._log.info("%s: %d head clears from %d ring writes", "CPE" if cpe else "handset", len(clears),
                  len(writes))

@cocotb.test()
async def dma_fault_source_ignored(dut):
    """Without the DMA its fault source changes no capture, counter, cause or irq."""
    assert _live_sources() < SOURCES, "this case is for a build without the DMA"
    rng = random.Random(cocotb.RANDOM_SEED + 8)
    await _start(dut)
    apb = ApbPort(dut)
    await apb.write(IRQ_ENABLE, 0xF)
    dma = SOURCES - 1

    # Every code on the DMA source alone, BUS_ERROR and RING_FETCH among them
    await FallingEdge(dut.clk)
    for code in range(1, FAULT_CODES):
        dut.fault_valid.value = 1 << dma
        dut.fault_code.value = code << (4 * dma)
        dut.fault_job_id.value = rng.getrandbits(8) << (8 * dma)
        dut.fault_group.value = rng.getrandbits(16) << (16 * dma)
        await ReadOnly()
        assert int(dut.irq.value) == 0, f"irq raised after a DMA fault, code {code}"
        await FallingEdge(dut.clk)
    dut.fault_valid.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 0, "irq raised by DMA faults"
    assert await apb.read(FAULT_CAPTURE) == 0, "a DMA fault was captured"
    assert await apb.read(IRQ_STATUS) & IRQ_FAULT == 0, "a DMA fault set the FAULT cause"
    for code in range(FAULT_CODES):
        value = await apb.read(FAULT_COUNT + 4 * code)
        assert value == 0, f"FAULT_COUNT{code} reads {value} after DMA faults only"

    # Beside an ingest fault with a higher code, the ingest fault is captured and counted alone
    await FallingEdge(dut.clk)
    dut.fault_valid.value = 1 << 1 | 1 << dma
    dut.fault_code.value = 5 << 4 | 11 << (4 * dma)
    dut.fault_job_id.value = 0x3C << 8 | 0x77 << (8 * dma)
    dut.fault_group.value = 0x0123 << 16 | 0x4567 << (16 * dma)
    await FallingEdge(dut.clk)
    dut.fault_valid.value = 0
    capture = await apb.read(FAULT_CAPTURE)
    assert capture == 1 | 5 << 4 | 0x3C << 8 | 0x0123 << 16, f"FAULT_CAPTURE {capture:#x}"
    assert await apb.read(FAULT_COUNT + 4 * 5) == 1
    assert await apb.read(FAULT_COUNT + 4 * 11) == 0, "the DMA fault beside it was counted"
    assert await apb.read(IRQ_STATUS) & IRQ_FAULT
    dut._log.info("DMA source ignored for %d codes alone and beside an ingest fault", FAULT_CODES - 1)


BUILDS = {
    "handset": {"CPE": 0, "DMA": 1},
    "handset_nodma": {"CPE": 0, "DMA": 0},
    "cpe": {"CPE": 1, "DMA": 1},
}
NO_DMA_ONLY = ["dma_fault_source_ignored"]


def _cases(dma):
    """Every cocotb test of this file that applies to the build."""
    kind = type(register_map_after_reset)
    names = [name for name, value in globals().items() if isinstance(value, kind)]
    return [name for name in names if dma == 0 or name not in NO_DMA_ONLY]


@pytest.mark.parametrize("build", list(BUILDS))
def test_regs(build):
    parameters = BUILDS[build]
    name = ("cpe" if parameters["CPE"] else "hs") + ("" if parameters["DMA"] else "_nodma")
    pmd_sim.run(
        toplevel="pmd_regs_tb",
        sources=[
            "rtl/pmd_pkg.sv",
            "rtl/pmd_ctrl_if.sv",
            "rtl/pmd_table_if.sv",
            "rtl/pmd_ring_if.sv",
            "rtl/pmd_status_if.sv",
            "rtl/pmd_fault_if.sv",
            "rtl/pmd_regs.sv",
            "dv/sva/pmd_regs_checker.sv",
            "dv/sva/pmd_regs_bind.sv",
            "dv/tests/unit/pmd_regs_tb.sv",
        ],
        build_name=f"regs_{name}",
        parameters=parameters,
        testcase=_cases(parameters["DMA"]),
        test_module="test_regs",
        extra_env={"PMD_CPE": str(parameters["CPE"]), "PMD_DMA": str(parameters["DMA"])},
    )


REGISTERS = (
    "ID", "BUILD", "CTRL", "STATUS", "IRQ_ENABLE", "IRQ_STATUS", "IRQ_CLEAR", "VERSION", "JOB_SUBMIT", "ABORT",
    "ABORT_STATUS", "COMPLETION", "COMPLETION_LEVEL", "FAULT_CAPTURE", "STAT_GROUPS_LMMSE", "STAT_GROUPS_KBEST",
    "STAT_RES", "STAT_JOBS", "STAT_CLEAR", "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "RING_HEAD", "RING_TAIL",
    "RING_CTRL",
)  # fmt: skip
MODULATION_NAMES = {"qpsk": "MOD_QPSK", "16qam": "MOD_QAM16", "64qam": "MOD_QAM64"}
DESCRIPTOR_FIELDS = {
    "job_id": "DESC_JOB_ID", "layers": "DESC_LAYERS", "modulation": "DESC_MOD", "k": "DESC_K",
    "det_mode": "DESC_DET_MODE", "bank": "DESC_BANK", "sigma": "DESC_SIGMA", "gain": "DESC_GAIN",
    "clip": "DESC_CLIP", "group_rbs": "DESC_RBS", "group_count": "DESC_GROUPS",
}  # fmt: skip
DESCRIPTOR_ADDRESSES = {"channel_addr": "DESC_CHANNEL_ADDR", "re_addr": "DESC_RE_ADDR", "llr_addr": "DESC_LLR_ADDR"}
STATUS_WORD_FIELDS = {
    "code": "GROUP_CODE", "flags": "GROUP_FLAGS", "job_id": "GROUP_ID", "group_index": "GROUP_INDEX",
    "exponent": "GROUP_EXP", "input_sat_count": "GROUP_IN_SAT", "llr_sat_count": "GROUP_LLR_SAT",
}  # fmt: skip
COMPLETION_FIELDS = {"valid": "COMPLETION_VALID", "code": "COMPLETION_CODE", "job_id": "COMPLETION_ID",
                     "bad_groups": "COMPLETION_BAD"}  # fmt: skip
CAPTURE_FIELDS = {"valid": "FAULT_VALID", "code": "FAULT_CODE", "job_id": "FAULT_ID", "group_index": "FAULT_GROUP"}
ABORT_STATUS_FIELDS = {"done": "ABORT_STATUS_DONE", "found": "ABORT_STATUS_FOUND", "job_id": "ABORT_STATUS_ID"}


class HeaderExpectation:
    """Values of the register header's defines, taken from the model."""

    def __init__(self):
        self.values = {}
        self.required = []

    def constant(self, name, value):
        assert self.values.setdefault(name, value) == value, f"PMD_{name} given two values"
        self.required.append((name,))

    def field(self, prefix, mask):
        """A field is found in the header by its mask, or a one-bit field by its bare name."""
        assert mask and (mask >> _lowest(mask)) & ((mask >> _lowest(mask)) + 1) == 0, f"{prefix} not contiguous"
        names = {f"{prefix}_SHIFT": _lowest(mask), f"{prefix}_MASK": mask}
        if mask & (mask - 1) == 0:
            names[prefix] = mask
        for name, value in names.items():
            assert self.values.setdefault(name, value) == value, f"PMD_{name} given two values"
        self.required.append(tuple(name for name in names if not name.endswith("_SHIFT")))

    def span(self, prefix, low, width):
        self.field(prefix, ((1 << width) - 1) << low)


def _lowest(mask):
    return (mask & -mask).bit_length() - 1


def _probed_masks(parse, bits, names):
    """Bits of a word that each field of a model parser reads, one set bit at a time."""
    masks = {name: 0 for name in names}
    for bit in range(bits):
        fields = parse(1 << bit)
        fields = fields if isinstance(fields, dict) else dataclasses.asdict(fields)
        for name in names:
            if fields[name]:
                masks[name] |= 1 << bit
    return masks


def _header_expectation():
    expected = HeaderExpectation()

    # Offsets and build constants
    for name in REGISTERS:
        expected.constant(name, getattr(pk, name))
        assert getattr(ctrl_bench, name) == getattr(pk, name), f"{name} differs between the unit benches and the model"
    expected.constant("ID_VALUE", pk.ID_VALUE)
    for name in ("NR", "LAYERS", "SLOTS", "LOG2_CONTEXTS", "CPE"):
        expected.span(f"BUILD_{name}", *getattr(pk, f"BUILD_{name}"))
    expected.span("VERSION_MINOR", *pk.VERSION_MINOR)
    expected.span("VERSION_MAJOR", *pk.VERSION_MAJOR)

    # Control, status and command bits
    expected.field("CTRL_KBEST_CLK_FORCE", pk.CTRL_KBEST_CLK_FORCE)
    expected.field("CTRL_RING_ENABLE", cpe_model.CTRL_RING_ENABLE)
    expected.field("STATUS_SUBMIT_OVERFLOW", pk.STATUS_SUBMIT_OVERFLOW)
    expected.span("STATUS_SLOTS", *pk.STATUS_SLOTS)
    expected.field("STATUS_INGEST_BUSY", pk.STATUS_INGEST_BUSY)
    for cause in ("COMPLETION", "FAULT", "RING_HALT", "SUBMIT_OVERFLOW"):
        expected.field(f"IRQ_{cause}", getattr(pk, f"IRQ_{cause}"))
    expected.field("JOB_SUBMIT_GO", pk.COMMAND_GO)
    expected.field("STAT_CLEAR_GO", pk.COMMAND_GO)
    expected.span("ABORT_JOB_ID", *pk.ABORT_JOB_ID)
    expected.span("COMPLETION_LEVEL", *pk.COMPLETION_LEVEL_RECORDS)
    expected.span("FAULT_COUNT", *pk.FAULT_COUNT_VALUE)

    # Fields of the words that the model parses
    parsed = (
        (pk.parse_abort_status, 32, ABORT_STATUS_FIELDS),
        (pk.parse_completion, 32, COMPLETION_FIELDS),
        (pk.parse_fault_capture, 32, CAPTURE_FIELDS),
        (pk.parse_status, 64, STATUS_WORD_FIELDS),
    )
    for parse, bits, names in parsed:
        for field, mask in _probed_masks(parse, bits, names).items():
            expected.field(names[field], mask)

    # Ring registers
    expected.field("RING_BASE_LO", cpe_model.RING_BASE_MASK)
    expected.field("RING_INDEX", cpe_model.RING_INDEX_MASK)
    expected.field("RING_CTRL_HALTED", cpe_model.RING_CTRL_HALTED)
    expected.field("RING_CTRL_BUSY", cpe_model.RING_CTRL_BUSY)

    # Descriptor fields and address words, probed through the model's image decode
    for word in range(pk.DESCRIPTOR_WORDS):

        def decode(value, word=word):
            return pk.Descriptor.from_words([0] * word + [value])

        for field, mask in _probed_masks(decode, 32, DESCRIPTOR_FIELDS).items():
            if mask:
                expected.field(DESCRIPTOR_FIELDS[field], mask)
        for field, prefix in DESCRIPTOR_ADDRESSES.items():
            half = getattr(decode(0xFFFFFFFF), field)
            if half:
                expected.constant(prefix + ("_LO" if half == 0xFFFFFFFF else "_HI"), word)
    expected.constant("DESC_WORDS", pk.DESCRIPTOR_WORDS)
    assert len(pk.Descriptor().words()) == pk.DESCRIPTOR_WORDS

    # Codes and flags
    for index, name in enumerate(fixed.MODULATION_NAMES):
        expected.constant(MODULATION_NAMES[name], index)
    for mode in ("AUTO", "LMMSE", "KBEST"):
        expected.constant(f"DET_{mode}", getattr(fixed, f"DET_{mode}"))
    for code in ("OK", "DESC_ERROR", "GROUP_ERROR", "ABORTED", "BUS_ERROR"):
        expected.constant(f"JOB_{code}", getattr(pk, f"JOB_{code}"))
    for code, name in pk.FAULT_NAMES.items():
        expected.constant(f"FAULT_{name}", code)
    for code in ("OK", "MALFORMED", "ABORTED", "BUS_ERROR"):
        expected.constant(f"GROUP_{code}", getattr(pk, f"GROUP_{code}"))
    for bit, name in enumerate(pk.FLAG_NAMES):
        expected.constant(f"FLAG_{name}", 1 << bit)
    return expected


def test_register_header():
    """Every define of sw/pmd_regs.h against the model's registers, fields and codes."""
    header = Path(pmd_sim.REPO_ROOT, "sw", "pmd_regs.h").read_text()
    expected = _header_expectation()

    # Read every define, as C would evaluate it
    defines, macros, unparsed = {}, {}, []
    for line in re.findall(r"^\s*#\s*define\s+(.*)$", header, re.MULTILINE):
        constant = re.fullmatch(r"PMD_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)(?:u|ull)\s*(/\*.*\*/)?\s*", line)
        macro = re.fullmatch(r"PMD_(\w+)\(([^)]*)\)\s+(.+?)\s*", line)
        if constant:
            defines[constant.group(1)] = int(constant.group(2), 0)
        elif macro:
            parameters = [parameter.strip() for parameter in macro.group(2).split(",")]
            macros[macro.group(1)] = (parameters, re.sub(r"(0x[0-9A-Fa-f]+|\d+)u", r"\1", macro.group(3)))
        elif line.strip() != "PMD_REGS_H":
            unparsed.append(line)
    assert not unparsed, f"defines not understood: {unparsed}"
    print(f"register header: {len(defines)} constants and {len(macros)} macros read")

    # Compare each constant with the model, which must know it
    unknown = sorted(name for name in defines if name not in expected.values)
    assert not unknown, f"defines with no counterpart in the model: {['PMD_' + name for name in unknown]}"
    wrong = {
        f"PMD_{name}": f"{value:#x}, model {expected.values[name]:#x}"
        for name, value in defines.items()
        if value != expected.values[name]
    }
    assert not wrong, f"defines that differ from the model: {wrong}"

    # Check that every register, field and code of the model is in the header
    missing = [" or ".join("PMD_" + name for name in names) for names in expected.required
               if not any(name in defines for name in names)]  # fmt: skip
    assert not missing, f"missing from the header: {missing}"

    # Evaluate the parameterised offsets at every argument
    banks_mods = [(bank, mod) for bank in range(ctrl_bench.BANKS) for mod in range(ctrl_bench.MODS)]
    offsets = {
        "JOB_WORD": (lambda n: pk.JOB_WORD + 4 * n, [(n,) for n in range(pk.DESCRIPTOR_WORDS)]),
        "FAULT_COUNT": (pk.fault_count_address, [(code,) for code in range(pk.FAULT_CODES)]),
        "THRESHOLD": (pk.threshold_address, banks_mods),
        "LABEL_AXIS": (pk.label_address, banks_mods),
        "LABEL_MAP": (lambda bank, mod: pk.label_address(bank, mod) + 4, banks_mods),
    }
    assert sorted(macros) == sorted(offsets), f"macros {sorted(macros)}, model {sorted(offsets)}"
    evaluated = 0
    for name, (address, arguments) in offsets.items():
        parameters, body = macros[name]
        for values in arguments:
            actual = eval(body, {}, dict(zip(parameters, values)))
            assert actual == address(*values), f"PMD_{name}{values} is {actual:#x}, model {address(*values):#x}"
            evaluated += 1

    # Decode the build and release words with the header's fields
    for cpe, (nr, layers) in ((0, (4, 4)), (1, (8, 8))):
        word = pk.build_word(nr, layers, cpe)
        decoded = [(word & defines[f"BUILD_{name}_MASK"]) >> defines[f"BUILD_{name}_SHIFT"]
                   for name in ("NR", "LAYERS", "SLOTS", "LOG2_CONTEXTS")]  # fmt: skip
        assert decoded == [nr, layers, pk.SLOTS, pk.CONTEXTS.bit_length() - 1] and bool(word & defines["BUILD_CPE"]) == bool(cpe), f"{decoded}"
    release = [(pk.VERSION_VALUE & defines[f"VERSION_{name}_MASK"]) >> defines[f"VERSION_{name}_SHIFT"]
               for name in ("MAJOR", "MINOR")]  # fmt: skip
    assert release == [pk.RELEASE_MAJOR, pk.RELEASE_MINOR], f"VERSION decodes as {release}"
    print(f"register header: {len(defines)} constants equal to the model, {evaluated} macro offsets evaluated")

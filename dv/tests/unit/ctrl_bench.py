"""Register map and APB access for the register file and job queue benches."""

import logging

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import Apb4Bus, ApbHost

PERIOD_NS = 10

# Register offsets
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_ENABLE = 0x010
IRQ_STATUS = 0x014
IRQ_CLEAR = 0x018
VERSION = 0x01C
JOB_WORD = 0x020
JOB_SUBMIT = 0x060
ABORT = 0x064
ABORT_STATUS = 0x068
COMPLETION = 0x070
COMPLETION_LEVEL = 0x074
FAULT_CAPTURE = 0x080
FAULT_COUNT = 0x0C0
STAT_GROUPS_LMMSE = 0x100
STAT_GROUPS_KBEST = 0x104
STAT_RES = 0x108
STAT_JOBS = 0x10C
STAT_CLEAR = 0x110
THRESHOLD = 0x200
LABEL = 0x300
RING_BASE_LO = 0x400
RING_BASE_HI = 0x404
RING_SIZE = 0x408
RING_HEAD = 0x40C
RING_TAIL = 0x410
RING_CTRL = 0x414

ID_VALUE = 0x504D4401
BANKS = 2
MODS = 3

# Interrupt causes
IRQ_COMPLETION = 1 << 0
IRQ_FAULT = 1 << 1
IRQ_RING_HALT = 1 << 2
IRQ_SUBMIT_OVERFLOW = 1 << 3


def table_words(base):
    """Return the word offsets of a threshold or label table."""
    return [base + 0x20 * bank + 8 * mod + 4 * half for bank in range(BANKS) for mod in range(MODS) for half in range(2)]


def mapped_words(cpe):
    """Return every mapped word offset of the register table."""
    words = {ID, BUILD, VERSION, CTRL, STATUS, IRQ_ENABLE, IRQ_STATUS, IRQ_CLEAR, JOB_SUBMIT, ABORT, ABORT_STATUS}
    words |= {COMPLETION, COMPLETION_LEVEL, FAULT_CAPTURE, STAT_GROUPS_LMMSE, STAT_GROUPS_KBEST}
    words |= {STAT_RES, STAT_JOBS, STAT_CLEAR}
    words |= {JOB_WORD + 4 * index for index in range(16)}
    words |= {FAULT_COUNT + 4 * code for code in range(16)}
    words |= set(table_words(THRESHOLD)) | set(table_words(LABEL))
    if cpe:
        words |= {RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_HEAD, RING_TAIL, RING_CTRL}
    return words


def merge(old, data, strobe):
    """Return old with the strobed bytes of data written."""
    for lane in range(4):
        if strobe >> lane & 1:
            mask = 0xFF << (8 * lane)
            old = (old & ~mask) | (data & mask)
    return old


def start_clock(dut):
    Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False)


def idle_apb(dut):
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    dut.pprot.value = 0


async def reset(dut, cycles=4):
    """Hold rst_n low for some cycles and release it at a falling edge."""
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def apb_host(dut):
    """Return a cocotbext-apb host on the bench's APB ports, logging warnings only."""
    host = ApbHost(Apb4Bus.from_entity(dut), dut.clk)
    host.log.setLevel(logging.WARNING)
    return host


class ApbPort:
    """Cycle-exact APB master driving on falling edges.

    Each access takes a setup cycle and an access cycle. Hooks can drive other
    inputs in the setup cycle, the access cycle or the cycle after, so that a
    test can meet an access with an event.
    """

    def __init__(self, dut):
        self.dut = dut
        idle_apb(dut)

    async def access(self, write, address, data=0, strobe=0xF, during=None, after=None, setup=None):
        """Run one access and return (prdata, pslverr) seen in its access cycle."""
        dut = self.dut
        await FallingEdge(dut.clk)
        if setup is not None:
            setup()
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data if write else 0
        dut.pstrb.value = strobe if write else 0
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        if during is not None:
            during()
        await ReadOnly()
        assert int(dut.pready.value) == 1, f"pready low in the access phase at {address:#05x}"
        read_data = int(dut.prdata.value)
        error = int(dut.pslverr.value)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        idle_apb(dut)
        if after is not None:
            after()
        return read_data, error

    async def write(self, address, data, strobe=0xF, error=0, during=None, after=None, setup=None):
        _, actual = await self.access(True, address, data, strobe, during, after, setup)
        assert actual == error, f"write {address:#05x}: pslverr {actual}, expected {error}"

    async def read(self, address, error=0, during=None, after=None, setup=None):
        value, actual = await self.access(False, address, during=during, after=after, setup=setup)
        assert actual == error, f"read {address:#05x}: pslverr {actual}, expected {error}"
        return value

"""CPE top-level testbench environment"""

import collections
import logging
import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (
    AxiARSink,
    AxiAWSink,
    AxiBSource,
    AxiBTransaction,
    AxiRSource,
    AxiRTransaction,
    AxiWSink,
)

from pmd_env import (
    GATE_LEVEL,
    PERIOD_NS,
    TESTBENCH_PORTS,
    PortsOnly,
    TopEnv,
    cycle_now,
    inside,
    pause_pattern,
    quantize,
)
from pmd_model import channel, constellation, cpe
from pmd_model import packets as pk

NR = cpe.NR
BEAT_BYTES = 16
BURST_BEATS_MAX = 16
PAGE = 4096
DESCRIPTOR_BEATS = 4
READ_BURSTS_MAX = 8
WRITE_BURSTS_MAX = 8
READ_ID_DATA = 0
READ_ID_RING = 1
CACHE_MODIFIABLE = 3
INCR = 1
GARBAGE = 0xDEADBEEF_0BAD_F00D_DEADBEEF_0BAD_F00D
RING_BASE = 0x0080_0000
BUFFER_BASE = 0x0100_0000


# Stimulus


def draw_groups(rng, descriptor, snr_db=20.0, correlation="uncorrelated", amplitude=None):
    """Fill descriptor.sigma and return one (h_re, h_im, y_re, y_im) per group at NR 8."""
    layers, res, bits = descriptor.layers, descriptor.res, descriptor.bits
    groups = descriptor.group_count
    if amplitude is None:
        amplitude = 2.0 ** rng.uniform(8.0, 11.0) / math.sqrt(layers)
    sigma2 = float(channel.noise_variance(snr_db))
    matrix = channel.draw_channels(rng, groups, NR, layers, correlation)
    data = rng.integers(0, 2, size=(groups, res, layers, bits))
    symbols = constellation.bits_to_symbols(data, bits, unit=True)
    received = np.einsum("grt,gnt->gnr", matrix, symbols)
    received = received + channel.draw_noise(rng, received.shape, sigma2)
    descriptor.sigma = min(int(round(math.sqrt(sigma2) * amplitude * 16)), (1 << 20) - 1)
    return [
        (
            quantize(matrix[g].real * amplitude),
            quantize(matrix[g].imag * amplitude),
            quantize(received[g].real * amplitude),
            quantize(received[g].imag * amplitude),
        )
        for g in range(groups)
    ]


def in_ranges(ranges, address):
    return next((response for start, end, response in ranges if start <= address < end), None)


# Memory slave


class MemorySlave:
    """AXI4 memory on the channel models, with every request pipelined.

    Read data leaves a fixed number of cycles after its AR handshake, so many bursts
    can be in flight. Error ranges hold (start, end, response), and a beat inside one
    gets that response while a write beat inside one is not stored. Write responses
    can be held back and released in order.
    """

    def __init__(self, dut, clock, memory, seed, read_latency=8, write_latency=4):
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.clock = clock
        self.memory = memory
        self.seed = seed
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.read_errors = []
        self.write_errors = []
        self.written = set()
        self.taken = set()
        self.errors = []
        self.log = logging.getLogger("cocotb.memory")
        self.ar = AxiARSink(bus.read.ar, clock)
        self.r = AxiRSource(bus.read.r, clock)
        self.aw = AxiAWSink(bus.write.aw, clock)
        self.w = AxiWSink(bus.write.w, clock)
        self.b = AxiBSource(bus.write.b, clock)
        for channel_model in (self.ar, self.r, self.aw, self.w, self.b):
            channel_model.log.setLevel(logging.WARNING)
        self.reads = collections.deque()
        self.responses = collections.deque()
        self.held = []
        self.hold_responses = False
        self.hold_lines = set()
        self.read_errors_once = False
        self.read_gate = None
        self.gated_at = None
        self.ring_around = False
        self.gate_event = Event()
        self.read_event = Event()
        self.response_event = Event()
        cocotb.start_soon(self._accept_reads())
        cocotb.start_soon(self._return_reads())
        cocotb.start_soon(self._return_responses())
        self._write_task = cocotb.start_soon(self._accept_writes())

    def set_busy(self, busy, reads_only=False):
        """Throttle the channels at random, each with its own pattern: all five, or with
        reads_only the AR and R channels alone."""
        channels = (self.ar, self.r, self.aw, self.w, self.b)
        for index, channel_model in enumerate(channels[:2] if reads_only else channels):
            generator = pause_pattern(np.random.default_rng(self.seed + 101 + index), busy)
            channel_model.set_pause_generator(generator if busy else None)
            channel_model.pause = False

    def hold_reads(self, hold):
        self.ar.clear_pause_generator()
        self.ar.pause = hold

    def gate_reads(self, stop):
        """Hold back read data from the first beat whose line stop(line) accepts, with
        every beat behind it, until release_reads."""
        self.read_gate = stop
        self.gated_at = None
        self.gate_event.clear()

    def release_reads(self, ring_around=False):
        """Send the held read data. With ring_around, the oldest descriptor read is sent
        around the held beat: its beats but the last, the held beat, then its last beat.
        AXI lets data of the two IDs interleave."""
        self.ring_around = ring_around
        self.read_gate = None
        self.gate_event.set()

    def hold_writes(self, hold, lines=()):
        """Hold every write response, or with lines, the response of the burst that writes
        any of them and every response after it."""
        self.hold_responses = hold and not lines
        self.hold_lines = set(lines) if hold else set()
        if not hold:
            for response in self.held:
                self.responses.append(response)
            self.held = []
            self.response_event.set()

    def reset(self):
        """Drop the write bursts taken so far. Responses already due still go out."""
        self._write_task.cancel()
        self.aw.clear()
        self.w.clear()
        self._write_task = cocotb.start_soon(self._accept_writes())

    def idle(self):
        return not (self.reads or self.responses or self.held or self.r.count() or self.b.count())

    def _check_request(self, kind, request):
        fields = {name: int(getattr(request, kind + name)) for name in ("id", "addr", "len", "size", "burst")}
        fields.update({name: int(getattr(request, kind + name)) for name in ("lock", "cache", "prot", "qos")})
        address, beats = fields["addr"], fields["len"] + 1
        where = f"{kind.upper()} at {address:#x}, {beats} beats"
        problems = []
        if address % BEAT_BYTES:
            problems.append("address not a multiple of 16")
        if beats > BURST_BEATS_MAX:
            problems.append("longer than 16 beats")
        if (address % PAGE) + beats * BEAT_BYTES > PAGE:
            problems.append("crosses a 4 KB boundary")
        if fields["size"] != 4 or fields["burst"] != INCR:
            problems.append(f"size {fields['size']}, burst {fields['burst']}")
        attributes = tuple(fields[name] for name in ("lock", "cache", "prot", "qos"))
        if attributes != (0, CACHE_MODIFIABLE, 0, 0):
            problems.append(f"lock, cache, prot, qos {attributes}")
        if kind == "aw" and fields["id"] != 0:
            problems.append(f"ID {fields['id']}")
        if kind == "ar" and fields["id"] not in (READ_ID_DATA, READ_ID_RING):
            problems.append(f"ID {fields['id']}")
        if kind == "ar" and fields["id"] == READ_ID_RING and beats != DESCRIPTOR_BEATS:
            problems.append("descriptor read is not 4 beats")
        for problem in problems:
            self.errors.append(f"cycle {cycle_now()}: {where}: {problem}")
        return fields["id"], address, beats

    async def _accept_reads(self):
        while True:
            request = await self.ar.recv()
            identifier, address, beats = self._check_request("ar", request)
            self.reads.append((cycle_now() + self.read_latency, identifier, address, beats))
            self.read_event.set()

    async def _return_reads(self):
        while True:
            while not self.reads:
                self.read_event.clear()
                await self.read_event.wait()
            due, identifier, address, beats = self.reads[0]
            while cycle_now() < due:
                await RisingEdge(self.clock)
            self.reads.popleft()
            failed = False
            for beat in range(beats):
                line = address + BEAT_BYTES * beat
                around = None
                if self.read_gate is not None and self.read_gate(line):
                    self.gated_at = line
                    while self.read_gate is not None:
                        await self.gate_event.wait()
                    if self.ring_around:
                        self.ring_around = False
                        around = await self._send_ring_head()
                response, transaction = self._beat(identifier, line, beat == beats - 1)
                failed = failed or response is not None
                self.r.send_nowait(transaction)
                if around is not None:
                    self.r.send_nowait(around)
            if failed and self.read_errors_once:
                self.read_errors.clear()

    def _beat(self, identifier, line, last):
        response = in_ranges(self.read_errors, line)
        data = int.from_bytes(self.memory.read(line, BEAT_BYTES), "little") if response is None else GARBAGE
        return response, AxiRTransaction(rid=identifier, rdata=data, rresp=response or 0, rlast=int(last))

    async def _send_ring_head(self):
        """Send all beats but the last of the oldest queued descriptor read, and return its last beat."""
        ring = next(request for request in self.reads if request[1] == READ_ID_RING)
        self.reads.remove(ring)
        due, identifier, address, beats = ring
        while cycle_now() < due:
            await RisingEdge(self.clock)
        for beat in range(beats - 1):
            self.r.send_nowait(self._beat(identifier, address + BEAT_BYTES * beat, False)[1])
        return self._beat(identifier, address + BEAT_BYTES * (beats - 1), True)[1]

    async def _accept_writes(self):
        while True:
            request = await self.aw.recv()
            identifier, address, beats = self._check_request("aw", request)
            response = cpe.OKAY
            lines = [address + BEAT_BYTES * beat for beat in range(beats)]
            for beat, line in enumerate(lines):
                data = await self.w.recv()
                self.taken.add(line)
                if int(data.wstrb) != 0xFFFF:
                    self.errors.append(f"cycle {cycle_now()}: W beat at {line:#x} with strobes {int(data.wstrb):#x}")
                if int(data.wlast) != (beat == beats - 1):
                    where = f"cycle {cycle_now()}: W beat {beat} of {beats} at {line:#x}"
                    self.errors.append(f"{where} has wlast {int(data.wlast)}")
                error = in_ranges(self.write_errors, line)
                if error is None:
                    self.memory.write(line, int(data.wdata).to_bytes(BEAT_BYTES, "little"))
                    self.written.add(line)
                else:
                    response = max(response, error)
            self.responses.append((cycle_now() + self.write_latency, identifier, response))
            if self.hold_lines.intersection(lines):
                self.hold_responses = True
            if self.hold_responses:
                self.held.append(self.responses.pop())
            self.response_event.set()

    async def _return_responses(self):
        while True:
            while not self.responses:
                self.response_event.clear()
                await self.response_event.wait()
            due, identifier, response = self.responses[0]
            while cycle_now() < due:
                await RisingEdge(self.clock)
            self.responses.popleft()
            self.b.send_nowait(AxiBTransaction(bid=identifier, bresp=response))


# Port monitor


class StatusOrder:
    """Write bursts against the groups' status blocks.

    A status block may be issued only once every LLR line of its group has its write
    response. A group of an aborted job may close early, so it needs the responses of
    the LLR lines issued by then, and no LLR line of a group may follow its status
    block. lookup(address) gives (LLR lines, aborted) of the group whose status block
    is at address, or None.
    """

    def __init__(self, lookup):
        self.lookup = lookup
        self.reset()

    def reset(self):
        self.issued = set()
        self.acknowledged = set()
        self.closed = {}

    def burst(self, address, beats):
        """An AW handshake. Returns the errors it shows."""
        errors = []
        lines = [address + BEAT_BYTES * beat for beat in range(beats)]
        late = [line for line in lines if line in self.closed]
        if late:
            errors.append(f"LLR line {late[0]:#x} issued after the status block {self.closed[late[0]]:#x}")
        group = self.lookup(address) if beats == 1 else None
        if group is not None:
            llr_lines, aborted = group
            waiting = [
                line
                for line in llr_lines
                if line not in self.acknowledged and (line in self.issued or not aborted)
            ]
            if waiting:
                errors.append(f"status block {address:#x} issued before the responses of {len(waiting)} LLR lines")
            self.closed.update((line, address) for line in llr_lines)
        self.issued.update(lines)
        return errors

    def response(self, address, beats):
        """A write response of the burst at address."""
        self.acknowledged.update(address + BEAT_BYTES * beat for beat in range(beats))


class PortMonitor:
    """Watches the AXI master every cycle: handshake rules, reset, limits and timing."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.errors = []
        self.reads = []
        self.read_errors = []
        self.writes = []
        self.responses = []
        self.write_errors = []
        self.stale_responses = 0
        self.reads_in_flight = collections.deque()
        self.ring_reads_in_flight = 0
        self.writes_waiting = collections.deque()
        self.max_reads = 0
        self.max_writes = 0
        self.status_order = StatusOrder(env.status_group)
        self.reads_done = []
        self.watched = {}
        self.data_beat = 0
        self.reset_cycles = 0
        cocotb.start_soon(self._run())

    def _error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {cycle_now()}: {text}")

    def value(self, name):
        return int(getattr(self.dut, "m_axi_" + name).value)

    def _sample(self, names):
        return tuple(self.value(name) for name in names)

    async def _run(self):
        dut = self.dut
        held = {}
        channels = {
            "ar": ("arid", "araddr", "arlen", "arsize", "arburst", "arcache"),
            "aw": ("awid", "awaddr", "awlen", "awsize", "awburst", "awcache"),
            "w": ("wdata", "wstrb", "wlast"),
        }
        in_burst = False
        was_reset = True
        while True:
            await RisingEdge(dut.clk)
            cycle = cycle_now()
            if not int(dut.rst_n.value):
                self.reset_cycles += 1
                for name in ("arvalid", "awvalid", "wvalid"):
                    if self.value(name):
                        self._error(f"{name} high in reset")
                held, in_burst, was_reset = {}, False, True
                self.data_beat = 0
                self.reads_in_flight.clear()
                self.ring_reads_in_flight = 0
                self.writes_waiting.clear()
                self.status_order.reset()
                continue
            if was_reset:
                was_reset = False
            elif not (self.value("rready") and self.value("bready")):
                self._error(f"rready {self.value('rready')}, bready {self.value('bready')} out of reset")

            # Check that offered requests and beats stay until taken
            for kind, names in channels.items():
                valid, ready = self.value(kind + "valid"), self.value(kind + "ready")
                payload = self._sample(names) if valid else None
                if kind in held and payload != held[kind]:
                    self._error(f"{kind.upper()} {held.pop(kind)} withdrawn or changed before its handshake")
                if valid and not ready:
                    held[kind] = payload
                else:
                    held.pop(kind, None)

            # Read requests and data
            if self.value("arvalid") and self.value("arready"):
                identifier, address, length = self.value("arid"), self.value("araddr"), self.value("arlen")
                self.reads.append((cycle, identifier, address, length + 1))
                if identifier == READ_ID_RING:
                    self.ring_reads_in_flight += 1
                    if self.ring_reads_in_flight > 1:
                        self._error("two descriptor reads in flight")
                else:
                    self.reads_in_flight.append(address)
                    self.max_reads = max(self.max_reads, len(self.reads_in_flight))
                    if len(self.reads_in_flight) > READ_BURSTS_MAX:
                        self._error(f"{len(self.reads_in_flight)} group read bursts in flight")
                    self.env.check_read_address(address, length + 1)
            if self.value("rvalid") and self.value("rready"):
                identifier, response, last = self.value("rid"), self.value("rresp"), self.value("rlast")
                if response >= cpe.SLVERR:
                    self.read_errors.append((cycle, identifier))
                if identifier == READ_ID_DATA and self.reads_in_flight:
                    line = self.reads_in_flight[0] + BEAT_BYTES * self.data_beat
                    if line in self.watched:
                        self.watched[line] = cycle
                    self.data_beat += 1
                if last:
                    if identifier == READ_ID_RING and self.ring_reads_in_flight:
                        self.ring_reads_in_flight -= 1
                    elif identifier == READ_ID_DATA and self.reads_in_flight:
                        self.reads_done.append((cycle, self.reads_in_flight.popleft()))
                        self.data_beat = 0
                    else:
                        self.stale_responses += 1

            # Write requests, data and responses
            if self.value("awvalid") and self.value("awready"):
                address, beats = self.value("awaddr"), self.value("awlen") + 1
                self.writes.append((cycle, address, beats))
                self.writes_waiting.append((address, beats))
                self.max_writes = max(self.max_writes, len(self.writes_waiting))
                if len(self.writes_waiting) > WRITE_BURSTS_MAX:
                    self._error(f"{len(self.writes_waiting)} write bursts in flight")
                for error in self.status_order.burst(address, beats):
                    self._error(error)
            wvalid, wready = self.value("wvalid"), self.value("wready")
            if in_burst and not wvalid:
                self._error("wvalid low inside a burst")
            if wvalid and wready:
                in_burst = not self.value("wlast")
            if self.value("bvalid") and self.value("bready"):
                response = self.value("bresp")
                if self.writes_waiting:
                    address, beats = self.writes_waiting.popleft()
                    self.responses.append((cycle, address, beats, response))
                    self.status_order.response(address, beats)
                else:
                    self.stale_responses += 1
                if response >= cpe.SLVERR:
                    self.write_errors.append(cycle)

    def watch_line(self, address):
        """Note the cycle in which the group read beat of this line is taken."""
        self.watched[address] = None

    def status_time(self, address):
        return next((cycle for cycle, start, beats, _ in self.responses if start == address), None)


# Ingest probe


class IngestProbe:
    """Packets taken by ingest on both streams from the DMA, read from its bound checker.

    The CPE ports do not show where ingest stands inside a job's input, so the abort
    cases read the checker's copy of the two stream handshakes to place and report
    their abort points. Each packet keeps its header's payload length and the beats
    taken. A beat that the DMA offers and ingest does not take is kept as
    a stall, with its packet, its beat index (0 for the header) and the cycles in which
    it was first and last offered untaken.
    """

    def __init__(self, dut):
        self.dut = dut
        # Name the checker by its full path. A search of the hierarchy iterates array
        # handles, and GPI logs an Invalid Index error for every array it walks past.
        self.checker = inside(dut, "u_top.u_core.u_ingest.u_ingest_checker")
        self.packets = {"ch": [], "re": []}
        self.stalls = {"ch": [], "re": []}
        self.last_taken = {"ch": 0, "re": 0}
        cocotb.start_soon(self._run())

    def clear(self):
        self.packets = {"ch": [], "re": []}
        self.stalls = {"ch": [], "re": []}

    async def _run(self):
        checker = self.checker
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.rst_n.value):
                continue
            for name in ("ch", "re"):
                valid, ready = (int(getattr(checker, f"{name}_{signal}").value) for signal in ("tvalid", "tready"))
                if not valid:
                    continue
                packets = self.packets[name]
                opening = not packets or packets[-1]["end"] is not None
                if opening:
                    header = pk.parse_header(int(getattr(checker, f"{name}_tdata").value))
                    where = (header.job_id, header.group_index, 0)
                    length = header.beats
                else:
                    where = (packets[-1]["job_id"], packets[-1]["group"], packets[-1]["beats"])
                if not ready:
                    self._note_stall(name, where)
                    continue
                self.last_taken[name] = cycle_now()
                if opening:
                    job_id, group, _ = where
                    packets.append(
                        {"job_id": job_id, "group": group, "length": length, "start": cycle_now(), "end": None}
                    )
                    packets[-1]["beats"] = 0
                packets[-1]["beats"] += 1
                if int(getattr(checker, f"{name}_tlast").value):
                    packets[-1]["end"] = cycle_now()

    def _note_stall(self, name, where):
        stalls = self.stalls[name]
        cycle = cycle_now()
        if stalls and stalls[-1]["where"] == where and stalls[-1]["last"] == cycle - 1:
            stalls[-1]["last"] = cycle
            return
        job_id, group, beat = where
        stalls.append({"where": where, "job_id": job_id, "group": group, "beat": beat, "first": cycle, "last": cycle})

    def stalled(self, stream, first, last):
        """The stall of the stream that lasts from cycle first through cycle last, or None."""
        return next(
            (stall for stall in self.stalls[stream] if stall["first"] <= first and last <= stall["last"]), None
        )

    def header_waits(self, stream, job_id):
        """Stalls of the stream on a header beat of the job."""
        return [stall for stall in self.stalls[stream] if stall["job_id"] == job_id and stall["beat"] == 0]

    def job_packets(self, stream, job_id, cycle):
        """(group, taken whole) of the job's packets whose header was taken by cycle."""
        return [
            (packet["group"], packet["end"] is not None and packet["end"] <= cycle)
            for packet in self.packets[stream]
            if packet["job_id"] == job_id and packet["start"] <= cycle
        ]


# Environment


class CpeEnv(TopEnv):
    """The handset environment's register helpers over the CPE top and its memory."""

    def __init__(self, dut, seed, busy=0.0, read_latency=8, write_latency=4):
        self.dut = PortsOnly(dut, TESTBENCH_PORTS, ("m_axi_",)) if GATE_LEVEL else dut
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.log = logging.getLogger("cocotb.top")
        self.model = cpe.CpeModel()
        self.received = []
        self.errors = []
        self.violations = []
        self.next_id = 1
        self.abort_cycle = 0
        self.next_address = BUFFER_BASE
        self.read_regions = []
        self._status_blocks = {}

        # Drive the inputs to idle before the clock starts
        dut.rst_n.value = 0
        Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False)

        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        self.memory = cpe.Memory()
        self.slave = MemorySlave(dut, dut.clk, self.memory, seed, read_latency, write_latency)
        self.slave.set_busy(busy)
        self.monitor = PortMonitor(self.dut, self)
        if GATE_LEVEL:
            self.log.info("gate-level run: the environment reads the testbench ports only")

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        self.slave.reset()
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset()

    # Memory layout

    def allocate(self, size, near_page_end=False):
        """A 16-byte aligned region, optionally starting just below a 4 KB boundary."""
        address = self.next_address
        if near_page_end:
            address = (address // PAGE + 1) * PAGE - BEAT_BYTES * int(self.rng.integers(1, 8))
        self.next_address = (address + size + 0x100 + 15) // 16 * 16
        return address

    def load(self, address, data):
        self.memory.write(address, data)
        self.model.load(address, data)

    def place(self, descriptor, groups, near_page_end=None):
        """Put a job's channel and RE buffers in memory and give it an LLR buffer."""
        if near_page_end is None:
            near_page_end = bool(self.rng.integers(0, 2))
        count = descriptor.group_count
        descriptor.channel_addr = self.allocate(count * cpe.channel_bytes(descriptor.layers), near_page_end)
        descriptor.re_addr = self.allocate(count * cpe.re_bytes(descriptor.res), near_page_end)
        descriptor.llr_addr = self.allocate(count * cpe.group_stride(descriptor), near_page_end)
        for address, data in cpe.input_image(descriptor, groups):
            self.load(address, data)
        self.read_regions.append((descriptor.channel_addr, count * cpe.channel_bytes(descriptor.layers)))
        self.read_regions.append((descriptor.re_addr, count * cpe.re_bytes(descriptor.res)))

    def check_read_address(self, address, beats):
        end = address + beats * BEAT_BYTES
        if not any(start <= address and end <= start + size for start, size in self.read_regions):
            self.monitor._error(f"group read at {address:#x}, {beats} beats, outside every job's input buffers")

    def forget_status_blocks(self):
        self._status_blocks = {}

    def status_group(self, address):
        """(LLR lines, aborted) of the group whose status block is at address, or None."""
        if address not in self._status_blocks:
            self._status_blocks = {frame["status_address"]: frame for frame, _ in self.model.regions()}
        frame = self._status_blocks.get(address)
        if frame is None:
            return None
        aborted = any(job.aborted and any(group is frame["group"] for group in job.groups) for job in self.model.jobs)
        return frame["llr_addresses"], aborted

    # Registers and ring

    async def submit(self, descriptor):
        """Stage words 0 to 9, submit over APB, and check PSLVERR against the model."""
        image = descriptor.words()
        for index in range(10):
            await self.write(pk.JOB_WORD + 4 * index, image[index])
        refused = self.model.submit(image)
        await self.write(pk.JOB_SUBMIT, 1, error=refused)
        return refused

    async def ring_setup(self, size, base=RING_BASE, enable=True):
        await self.write(pk.RING_BASE_LO, base & 0xFFFFFFFF)
        await self.write(pk.RING_BASE_HI, base >> 32)
        await self.write(pk.RING_SIZE, size)
        self.model.write_ring_base(low=base & 0xFFFFFFFF, high=base >> 32)
        self.model.write_ring_size(size)
        self.ring_tail = self.model.ring["tail"]
        if enable:
            await self.write(pk.CTRL, cpe.CTRL_RING_ENABLE)
            self.model.write_ctrl(cpe.CTRL_RING_ENABLE)

    def ring_store(self, descriptor, index=None):
        """Write a descriptor into the ring entry at index (the tail by default)."""
        index = self.ring_tail if index is None else index
        self.load(self.model.ring_entry(index), cpe.descriptor_bytes(descriptor.words()))

    async def ring_advance(self, count=1):
        self.ring_tail = (self.ring_tail + count) % (2 * self.model.ring["size"])
        await self.write(pk.RING_TAIL, self.ring_tail)
        self.model.write_tail(self.ring_tail)

    async def ring_push(self, descriptor):
        self.ring_store(descriptor)
        await self.ring_advance()

    async def start_job(self, descriptor, via="apb", snr_db=20.0, correlation="uncorrelated", amplitude=None):
        groups = draw_groups(self.rng, descriptor, snr_db, correlation, amplitude)
        self.place(descriptor, groups)
        if via == "ring":
            await self.ring_push(descriptor)
        else:
            await self.submit(descriptor)
        return groups

    async def abort(self, job_id, started=False):
        expected = self.model.abort_running(job_id) if started else self.model.abort(job_id)
        self.log.info("ABORT of job %d, expecting FOUND %d", job_id, expected["found"])
        await self.write(pk.ABORT, job_id)
        self.abort_cycle = cycle_now() + 1
        status = pk.parse_abort_status(await self.read(pk.ABORT_STATUS))
        assert status == expected, f"ABORT_STATUS {status}, expected {expected}"
        return status

    def settle_abort(self, job_id):
        """Hand the model what the aborted job wrote and which of its blocks were done."""
        acknowledged = {
            address for cycle, address, beats, _ in self.monitor.responses if cycle <= self.abort_cycle
        }
        job = next(job for job in self.model.jobs if job.job_id == job_id and job.aborted)
        addresses = [
            address for frame, lines in self.model.regions() if frame["group"] in job.groups for address in lines
        ]
        written = {address: self.memory.lines[address] for address in addresses if address in self.slave.written}
        return self.model.settle_abort(job_id, written, acknowledged)

    # Scoreboard

    async def drain(self, settle=16):
        """Wait for every job, pop the records and compare memory with the model."""
        assert not self.model.unfinished_jobs(), (
            f"jobs {[job.job_id for job in self.model.unfinished_jobs()]} cannot finish"
        )
        while self.model.pending_records():
            await self.wait_records(min(len(self.model.pending_records()), pk.SLOTS))
            await self.pop_available()
        await self.cycles(settle)
        await self.pop_all()
        self.check_memory()

    def check_memory(self):
        """Every line the model expects, bit for bit, every LLR inside its clip, and no other write."""
        expected = self.model.expected_lines()
        wrong = []
        for address, want in expected.items():
            seen = self.memory.lines.get(address) if address in self.slave.written else None
            if seen != want:
                wrong.append(address)
        regions = self.model.regions()
        for frame, _ in regions:
            count = frame["llr_count"]
            data = b"".join(self.memory.lines.get(address, bytes(16)) for address in frame["llr_addresses"])
            values = np.frombuffer(data[:count], dtype=np.int8)
            clip = frame["clip"]
            if np.any(np.abs(values.astype(np.int64)) > clip):
                self.errors.append(f"job {frame['job_id']} group {frame['group_index']}: LLR outside +-{clip}")
        for address in wrong[:5]:
            frame = next((frame for frame, lines in regions if address in lines), None)
            where = f"job {frame['job_id']} group {frame['group_index']}" if frame else "no group"
            seen = self.memory.lines.get(address) if address in self.slave.written else None
            shown = seen.hex() if seen else "not written"
            self.errors.append(f"{where}, line {address:#x}: {shown}, expected {expected[address].hex()}")
        if wrong:
            frame = next((frame for frame, lines in regions if wrong[0] in lines), None)
            if frame is not None:
                lines = frame["llr_addresses"] + [frame["status_address"]]
                bursts = [
                    f"{address:#x} x{beats}"
                    for _, address, beats in self.monitor.writes
                    if lines[0] - PAGE <= address <= lines[-1]
                ]
                self.log.error(
                    "group of line %#x: LLR lines %#x to %#x, status block %#x, write bursts %s",
                    wrong[0], lines[0], lines[-2] if len(lines) > 1 else lines[0], lines[-1], bursts,
                )  # fmt: skip
        stray = sorted(self.slave.written - set(expected))
        if stray:
            self.errors.append(f"{len(stray)} lines written outside every group, first {stray[0]:#x}")
        self.errors += self.monitor.errors + self.slave.errors
        groups = len(regions)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[:3]}"
        self.log.info("memory matches the model: %d groups, %d lines", groups, len(expected))

    def check_scoreboard(self):
        self.check_memory()

"""Handset top-level testbench environment"""

import logging
import math
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, SimTimeoutError, with_timeout
from cocotb.utils import get_sim_time, get_time_from_sim_steps
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from pmd_model import channel, constellation, fixed, txn
from pmd_model import packets as pk
from pmd_sim import KnownShortfall

PERIOD_NS = 10

# A netlist keeps no RTL hierarchy and no bound checker, so with PMD_GATE=1 the
# environments read the testbench's ports only and refuse every probe inside the DUT
GATE_LEVEL = os.environ.get("PMD_GATE") == "1"
APB_PORTS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "prdata", "pready", "pslverr")
TESTBENCH_PORTS = ("clk", "rst_n", *APB_PORTS, "irq")

# Outputs that the interface specification holds low while rst_n is low
RESET_LOW_PORTS = ("pready", "ch_tready", "re_tready", "llr_tvalid", "irq")


def cycle_now():
    return int(get_sim_time("ns")) // PERIOD_NS


def steps_to_cycles(steps):
    return int(get_time_from_sim_steps(steps, "ns")) // PERIOD_NS


def pause_pattern(rng, busy):
    """Endless pause values: True (stall) with probability busy."""
    while True:
        yield rng.random() < busy


class ProbeRefused(RuntimeError):
    """A signal inside the DUT asked for in a gate-level run."""


class PortsOnly:
    """A DUT handle that gives out the testbench's ports, by name or prefix, and the
    handle's own attributes (those starting with an underscore), and refuses every other
    name."""

    def __init__(self, dut, ports, prefixes=()):
        self._dut = dut
        self._ports = frozenset(ports)
        self._prefixes = tuple(prefixes)

    def _is_port(self, name):
        return name in self._ports or name.startswith(self._prefixes)

    def __getattr__(self, name):
        if name.startswith("_") or self._is_port(name):
            return getattr(self._dut, name)
        raise ProbeRefused(f"{name} is not a port of {self._dut._name}, and a gate-level run reads ports only")

    def __dir__(self):
        return [name for name in dir(self._dut) if self._is_port(name)]


def inside(dut, path):
    """The handle at a dotted path below the testbench, such as a bound checker's
    signal. A gate-level run refuses it."""
    if GATE_LEVEL:
        raise ProbeRefused(f"{path} is inside the DUT, and a gate-level run reads ports only")
    handle = dut
    for name in path.split("."):
        handle = getattr(handle, name)
    return handle


# Stimulus


def draw_job(rng, descriptor, snr_db=20.0, correlation="uncorrelated", amplitude=None):
    """Fill descriptor.sigma and return one (h_re, h_im, y_re, y_im) per group.

    H is a Kronecker channel with unit-power entries and x unit-energy symbols,
    both scaled by amplitude and rounded to 16-bit samples.
    """
    layers, res, bits = descriptor.layers, descriptor.res, descriptor.bits
    groups = descriptor.group_count
    if amplitude is None:
        amplitude = 2.0 ** rng.uniform(8.0, 11.0) / math.sqrt(layers)
    sigma2 = float(channel.noise_variance(snr_db))
    matrix = channel.draw_channels(rng, groups, pk.NR, layers, correlation)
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


def overflow_last_re(job, group, build):
    """Put the group's only received-sample overflow in antenna 0 of its last RE.

    The sample takes the smallest value that overflows after the exponent shift, so no
    other sample of the group may overflow and none may be at full scale.
    """
    h_re, h_im, y_re, y_im = (np.array(part, dtype=np.int64) for part in group)
    e = int(fixed.normalize(h_re, h_im, job.sigma, job.modulation)["e"])
    shift = e + fixed.MOD_SHIFT[job.modulation]
    limit = 1 << (fixed.BUILDS[build]["y_w"] - 1)
    value = -(-limit >> shift)
    assert value < (1 << 15) - 1, f"exponent {e}: no 16-bit sample overflows"
    y_re[-1, 0] = value
    over = fixed.scale_y(y_re, y_im, e, job.modulation, fixed.BUILDS[build]["y_w"])[2]
    full = sum(int(fixed.full_scale_count(part)) for part in (h_re, h_im, y_re, y_im))
    assert (over, full) == (1, 0), f"group has {over} overflowing and {full} full-scale components"
    return h_re, h_im, y_re, y_im


def quantize(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def random_labels(rng, bits):
    """A random axis-label permutation and bit map for one modulation."""
    levels = 1 << (bits // 2)
    axis_label = rng.permutation(levels)
    entries = [axis << 2 | index for axis in (0, 1) for index in range(bits // 2)]
    bit_map = rng.permutation(entries)
    return axis_label, bit_map


# Cycle-exact APB and port records


class ApbCycles:
    """APB accesses placed on chosen cycles, beside the cocotbext-apb master.

    Cycle n is the clock period that ends with the rising edge at which cycle_now()
    reads n, so an access whose access phase is cycle n completes at that edge. The
    signals are driven at falling edges, and the master must be idle meanwhile.
    """

    def __init__(self, dut, master):
        self.dut = dut
        self.master = master

    async def access(self, address, value=None, strobe=0xF, at=None):
        """One write (value given) or read with its access phase in cycle at, or as soon
        as possible. Returns (cycle, prdata, pslverr)."""
        return (await self.sequence([(address, value, strobe)], at))[0]

    async def sequence(self, requests, at=None):
        """Back-to-back accesses of (address, value, strobe), value None for a read, the
        first with its access phase in cycle at. Returns (cycle, prdata, pslverr) of each."""
        dut = self.dut
        assert self.master.idle, "APB master busy"
        await FallingEdge(dut.clk)
        setup = cycle_now() if at is None else at - 1
        assert setup >= cycle_now(), f"APB access for cycle {at} asked in cycle {cycle_now()}"
        while cycle_now() < setup:
            await FallingEdge(dut.clk)
        results = []
        for address, value, strobe in requests:
            # Setup phase, then access phase
            write = value is not None
            dut.paddr.value = address
            dut.pwrite.value = int(write)
            dut.pwdata.value = (value or 0) & 0xFFFFFFFF
            dut.pstrb.value = strobe if write else 0
            dut.pprot.value = 0
            dut.psel.value = 1
            dut.penable.value = 0
            await FallingEdge(dut.clk)
            dut.penable.value = 1
            await ReadOnly()
            cycle = cycle_now()
            ready, data, error = (int(getattr(dut, name).value) for name in ("pready", "prdata", "pslverr"))
            assert ready, f"APB access to {address:#05x} in cycle {cycle} waited"
            results.append((cycle, data, error))
            await FallingEdge(dut.clk)

        # Release the bus after the last completing edge
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        return results


class PortRecord:
    """Every stream handshake and LLR offer by cycle, sampled at falling edges, and the
    events of the requests-that-meet checker."""

    HITS = (
        "push_pop",
        "push_empty_read",
        "threshold_write",
        "label_write",
        "cause_clear",
        "count_write",
        "two_faults",
        "abort_contexts_full",
    )

    def __init__(self, dut, frame_base):
        self.dut = dut
        self.frame_base = frame_base
        self.checker = inside(dut, "u_top.u_core.u_meet_checker")
        self.clear()
        cocotb.start_soon(self._run())

    def clear(self):
        self.beats = {"ch": [], "re": []}
        self.packets = {"ch": [], "re": []}
        self.frames = []
        self.partial = []
        self.offer = None
        self.hits = []
        self.allocations = []
        self.pushes = []
        self.selects = []
        self.params = []
        self.faults = []

    async def _run(self):
        # Sample after the testbench's own writes of the falling edge have settled
        dut, checker = self.dut, self.checker
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle = cycle_now()
            if not int(dut.rst_n.value):
                self.partial, self.offer = [], None
                continue

            # Input streams
            for name in ("ch", "re"):
                if int(getattr(dut, f"{name}_tvalid").value) and int(getattr(dut, f"{name}_tready").value):
                    word = int(getattr(dut, f"{name}_tdata").value)
                    last = int(getattr(dut, f"{name}_tlast").value)
                    packets = self.packets[name]
                    if not packets or packets[-1]["end"] is not None:
                        packets.append({"header": pk.parse_header(word), "start": cycle, "end": None})
                    self.beats[name].append(cycle)
                    if last:
                        packets[-1]["end"] = cycle

            # LLR stream, with the cycle each beat was first offered
            if int(dut.llr_tvalid.value):
                if self.offer is None:
                    self.offer = cycle
                if int(dut.llr_tready.value):
                    beat = (int(dut.llr_tdata.value), int(dut.llr_tuser.value), int(dut.llr_tlast.value))
                    self.partial.append({"offered": self.offer, "taken": cycle, "beat": beat})
                    self.offer = None
                    if beat[2]:
                        self.frames.append(self.partial)
                        self.partial = []

            # Checker events
            hit = int(checker.hit.value)
            if hit:
                self.hits.append((cycle, [name for bit, name in enumerate(self.HITS) if hit >> bit & 1]))
            if int(checker.info_valid.value):
                self.allocations.append((cycle, int(checker.info_job_id.value), int(checker.info_group_index.value)))
            if int(checker.completion_push.value):
                self.pushes.append(cycle)
            if int(checker.select_valid.value) and int(checker.select_ready.value):
                self.selects.append(cycle)
            if int(checker.param_valid.value):
                self.params.append(cycle)
            fault = int(checker.fault_valid.value)
            if fault:
                self.faults.append((cycle, fault))

    def hit_cycles(self, name):
        return [cycle for cycle, names in self.hits if name in names]

    def packet(self, stream, job_id, group_index):
        for packet in self.packets[stream]:
            if (packet["header"].job_id, packet["header"].group_index) == (job_id, group_index):
                return packet
        return None

    def contexts_held(self):
        return int(self.checker.contexts_held.value)


# QRD handshakes and rank sweep points


class QrdProbe:
    """Groups taken by the QRD, by (job ID, group index), and the cycles of its faults,
    read from its bound checker."""

    # in_info packs ctx, job ID, group index and 6 bits of group flags
    FLAG_BITS = 6
    GROUP_BITS = 16
    JOB_ID_BITS = 8

    def __init__(self, dut):
        self.dut = dut
        self.checker = inside(dut, "u_top.u_core.u_qrd.u_qrd_checker")
        self.clear()
        cocotb.start_soon(self._run())

    def clear(self):
        self.accepted = {}
        self.faults = []

    async def _run(self):
        checker = self.checker
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.rst_n.value):
                continue
            if int(checker.in_valid.value) and int(checker.in_ready.value):
                info = int(checker.in_info.value) >> self.FLAG_BITS
                group = info & ((1 << self.GROUP_BITS) - 1)
                job_id = (info >> self.GROUP_BITS) & ((1 << self.JOB_ID_BITS) - 1)
                self.accepted[(job_id, group)] = cycle_now()
            if int(checker.fault_valid.value):
                self.faults.append(cycle_now())

    def fault_after(self, cycle):
        return next((fault for fault in self.faults if fault >= cycle), None)


async def sweep(log, points, columns, shown, measure, limit_of, bound):
    """Run measure(point) for every point under a cycle watchdog of limit_of(point) cycles
    and log one table line per point. A point fails when it runs past its watchdog, fails a
    check or measures a latency above bound. Returns the (point, figures) rows and the
    failures."""
    header = " ".join(f"{name:>8}" for name in (*columns, *shown)) + "  result"
    log.info("rank sweep: %d points", len(points))
    log.info("rank sweep: %s", header)
    rows, failures = [], []
    for point in points:
        limit = limit_of(point)
        try:
            figures = await with_timeout(measure(point), limit * PERIOD_NS, "ns")
            result = "pass" if figures["latency"] <= bound else "over"
        except SimTimeoutError:
            figures, result = {}, f"fail: watchdog, no finish within {limit} cycles"
        except AssertionError as error:
            figures, result = {}, f"fail: {error}"
        values = [point[name] for name in columns] + [figures.get(name, "-") for name in shown]
        log.info("rank sweep: %s  %s", " ".join(f"{value!s:>8}" for value in values), result)
        rows.append((point, figures))
        if result != "pass":
            failures.append((point, result))

    # Log the worst point from the group's last beat and from the channel's last beat
    for name, start in (("latency", ""), ("channel", " from the channel's last beat")):
        measured = [(figures[name], point) for point, figures in rows if figures]
        if measured:
            worst, point = max(measured, key=lambda row: row[0])
            log.info("rank sweep: worst %d cycles%s at %s", worst, start, point)
    return rows, failures


def group_position(position, group_count):
    """The index of the group named first, middle or last, or given as a number."""
    named = {"first": 0, "middle": group_count // 2, "last": group_count - 1}
    index = named.get(position, position)
    assert isinstance(index, int) and 0 <= index < group_count, f"no group {position} in {group_count}"
    return index


def sweep_points(text, fields):
    """Expand crosses such as "rbs=2,3 k=1-16 position=first,last", separated by
    semicolons, into dicts. fields maps every name to its default list, and an empty
    text gives the cross of the defaults."""
    points = []
    for cross in [cross for cross in text.split(";") if cross.strip()] or [""]:
        values = dict(fields)
        for item in cross.split():
            name, _, listed = item.partition("=")
            if name not in fields or not listed:
                raise ValueError(f"sweep point field {item!r}; the fields are {', '.join(fields)}")
            values[name] = []
            for entry in listed.split(","):
                low, dash, high = entry.partition("-")
                if dash and low.isdigit() and high.isdigit():
                    values[name] += list(range(int(low), int(high) + 1))
                else:
                    values[name].append(int(entry) if entry.isdigit() else entry)
        crossed = [{}]
        for name, listed in values.items():
            crossed = [dict(point, **{name: value}) for point in crossed for value in listed]
        points += crossed
    return points


# Environment


# Group shaping shared by the top-level tests

def seed_of(dut):
    return cocotb.RANDOM_SEED & 0x7FFFFFFF


def model_flags(env, job_id):
    return [frame["group"].status.flag_names() for frame in env.model.frames if frame["job_id"] == job_id]


def with_sigma(sigma):
    def make(rng, job, groups):
        job.sigma = sigma
        return groups

    return make


def tiny_sigma(rng, job, groups):
    # Pick the smallest sigma whose scaled value is non-zero in every group, so that
    # the extension is present but far below the rank threshold
    for sigma in range(1, 1 << 12):
        scaled = [fixed.normalize(h_re, h_im, sigma, job.modulation)["sigma_e"] for h_re, h_im, _, _ in groups]
        if min(scaled) >= 4:
            job.sigma = sigma
            return groups
    raise AssertionError("no sigma gives a non-zero sigma_e")


def fault_flags(job, groups, build):
    """The status flags of each group that raise a fault, from the fixed-point model."""
    h_re, h_im, y_re, y_im = (np.stack([group[part] for group in groups]) for part in range(4))
    status = fixed.detect_batch(h_re, h_im, y_re, y_im, job.sigma, job.modulation, det_mode=fixed.DET_LMMSE, build=build)
    names = ("sigma_zero", "rank_deficient", "zero_layer", "input_sat", "y_overflow")
    return [{name for name in names if status["flag_values"][name][group]} for group in range(len(groups))]


def draw_singular(rng, job, index, draw, singular, build, tries=8):
    """A job's groups with group index singular and no other fault in the model, drawn
    again up to tries times."""
    for _ in range(tries):
        groups = draw(rng, job)
        groups[index : index + 1] = singular(rng, job, groups[index : index + 1])
        groups = tiny_sigma(rng, job, groups)
        flags = fault_flags(job, groups, build)
        others = [(group, flag) for group, flag in enumerate(flags) if group != index and flag]
        if flags[index] == {"rank_deficient"} and not others:
            return groups
    raise AssertionError(f"flags {flags[index]} and {others[:2]} in every draw")


def then(*makers):
    def make(rng, job, groups):
        for maker in makers:
            groups = maker(rng, job, groups)
        return groups

    return make


def zero_layer(rng, job, groups):
    out = []
    for h_re, h_im, y_re, y_im in groups:
        h_re, h_im = h_re.copy(), h_im.copy()
        h_re[:, job.layers - 2] = 0
        h_im[:, job.layers - 2] = 0
        out.append((h_re, h_im, y_re, y_im))
    return out


class TopEnv:
    def __init__(self, dut, seed, input_busy=0.0, output_busy=0.0):
        self.dut = PortsOnly(dut, TESTBENCH_PORTS, ("ch_", "re_", "llr_")) if GATE_LEVEL else dut
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.log = logging.getLogger("cocotb.top")
        self.model = txn.Model()
        self.input_busy = input_busy
        self.output_busy = output_busy

        # Drive the inputs to idle before the clock starts
        dut.rst_n.value = 0
        for name in ("ch", "re"):
            getattr(dut, f"{name}_tvalid").value = 0
            getattr(dut, f"{name}_tlast").value = 0
            getattr(dut, f"{name}_tdata").value = 0
        dut.llr_tready.value = 0
        Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False)

        # Attach the bus models quietly
        for name in ("ch", "re", "llr"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
        self.apb.return_int = True
        self.apb_cycles = ApbCycles(self.dut, self.apb)
        self.ports = None
        self.sources = {
            name: AxiStreamSource(
                AxiStreamBus.from_prefix(dut, name), dut.clk, dut.rst_n, reset_active_level=False, byte_size=64
            )
            for name in ("ch", "re")
        }
        self.sink = AxiStreamSink(
            AxiStreamBus.from_prefix(dut, "llr"), dut.clk, dut.rst_n, reset_active_level=False, byte_size=64
        )
        for logger in (self.apb.log, self.sink.log, *[source.log for source in self.sources.values()]):
            logger.setLevel(logging.WARNING)
        self.set_pauses(input_busy, output_busy)

        # Start the scoreboard
        self.received = []
        self.compared = 0
        self.errors = []
        self.frame_times = []
        self.next_id = 1
        self.abort_cycle = 0
        self.holding = False
        self.violations = []
        cocotb.start_soon(self._collect())
        cocotb.start_soon(self._check_llr_protocol())
        if GATE_LEVEL:
            self.log.info("gate-level run: the environment reads the testbench ports only")

    # Clock and reset

    def set_pauses(self, input_busy=None, output_busy=None):
        if input_busy is not None:
            self.input_busy = input_busy
            for index, source in enumerate(self.sources.values()):
                generator = pause_pattern(np.random.default_rng(self.seed + 11 + index), input_busy)
                source.set_pause_generator(generator if input_busy else None)
                source.pause = False
        if output_busy is not None:
            self.output_busy = output_busy
            generator = pause_pattern(np.random.default_rng(self.seed + 7), output_busy)
            self.sink.set_pause_generator(generator if output_busy else None)
            self.sink.pause = False

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def reset(self, cycles=4):
        """Hold rst_n low, flush the stimulus and expectations, and release it."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for source in self.sources.values():
            source.clear()
        await self.cycles(cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.forget_traffic()

    def forget_traffic(self):
        """Forget the expectations of the traffic that a reset cut."""
        self.model.reset()
        self.received = []
        self.compared = 0
        self.frame_times = []
        if self.ports is not None:
            self.ports.clear()
            self.ports.frame_base = 0

    async def pulse_reset(self, at, address=pk.ID):
        """Hold rst_n low in cycle at alone, with the setup phase of a read of address in
        that cycle, and flush the stimulus and expectations as reset does. Returns the
        outputs seen in the reset cycle, the frames received before it, and (cycle,
        pready, prdata, pslverr) of the read, whose access phase is the first cycle after
        reset."""
        dut = self.dut
        assert self.apb.idle, "APB master busy"
        await FallingEdge(dut.clk)
        assert at >= cycle_now(), f"reset for cycle {at} asked in cycle {cycle_now()}"
        while cycle_now() < at:
            await FallingEdge(dut.clk)

        # Reset cycle with the read's setup phase
        dut.rst_n.value = 0
        dut.paddr.value = address
        dut.pwrite.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0
        dut.psel.value = 1
        dut.penable.value = 0
        for source in self.sources.values():
            source.clear()
        await ReadOnly()
        frames = len(self.received)
        in_reset = {name: int(getattr(dut, name).value) for name in RESET_LOW_PORTS}

        # Access phase in the first cycle after reset
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.penable.value = 1
        await ReadOnly()
        read = (cycle_now(), *(int(getattr(dut, name).value) for name in ("pready", "prdata", "pslverr")))
        await FallingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0

        self.forget_traffic()
        return in_reset, frames, read

    async def run(self, body, cycles):
        """Await body under a cycle watchdog; running past it fails the test, and so does
        a rule violation that was noted to let the rest of the test run."""
        try:
            result = await with_timeout(body, cycles * PERIOD_NS, "ns")
            assert not self.violations, f"{len(self.violations)} violations; first: {self.violations[0]}"
            return result
        except KnownShortfall:
            # Report a noted violation ahead of the known shortfall, which it must not hide
            assert not self.violations, f"{len(self.violations)} violations; first: {self.violations[0]}"
            raise
        except SimTimeoutError:
            raise AssertionError(
                f"watchdog: no finish within {cycles} cycles; {len(self.received)} frames received, "
                f"{len(self.model.frames)} predicted, jobs not finished: "
                f"{[job.job_id for job in self.model.unfinished_jobs()]}, first errors: {self.errors[:3]}"
            ) from None

    # Registers

    async def write(self, address, value, error=False):
        await self.apb.write(address, value & 0xFFFFFFFF, error_expected=error)

    async def read(self, address, error=False):
        return int(await self.apb.read(address, error_expected=error))

    async def load_tables(self, banks=(0, 1), labels=None, thresholds=None):
        """Write both tables of every bank and modulation. labels maps (bank, modulation)."""
        labels = labels or {}
        thresholds = thresholds or {}
        for bank in banks:
            for modulation in range(3):
                axis_label, bit_map = labels.get((bank, modulation), fixed.default_labels(modulation))
                axis_word, map_word = pk.label_words(axis_label, bit_map)
                await self.write(pk.label_address(bank, modulation), axis_word)
                await self.write(pk.label_address(bank, modulation) + 4, map_word)
                self.model.write_labels(bank, modulation, axis_word, map_word)
                row = thresholds.get((bank, modulation), [255] * 8)
                for index, word in enumerate(pk.threshold_words(row)):
                    await self.write(pk.threshold_address(bank, modulation) + 4 * index, word)
                self.model.write_threshold(bank, modulation, row)

    async def submit(self, descriptor):
        """Stage words 0 to 3, submit, and check PSLVERR against the model."""
        image = descriptor.words()
        for index in range(4):
            await self.write(pk.JOB_WORD + 4 * index, image[index])
        refused = self.model.submit(image)
        await self.write(pk.JOB_SUBMIT, 1, error=refused)
        return refused

    async def abort(self, job_id, started=False, at=None):
        """Write ABORT, in cycle at when given, and check ABORT_STATUS against the model.
        The write's cycle is kept in abort_cycle."""
        expected = self.model.abort_started(job_id) if started else self.model.abort(job_id)
        for frame in self.model.frames[: self.compared]:
            frame["settled"] = True
        self.log.info("ABORT of job %d, expecting FOUND %d", job_id, expected["found"])
        self.abort_cycle, _, error = await self.apb_cycles.access(pk.ABORT, job_id, at=at)
        assert not error, "ABORT write returned PSLVERR"
        status = pk.parse_abort_status(await self.read(pk.ABORT_STATUS))
        assert status == expected, f"ABORT_STATUS {status}, expected {expected}"
        return status

    async def pop_available(self):
        """Pop the records the block holds now and compare them with the model's, in order."""
        expected = self.model.pending_records()
        level = await self.read(pk.COMPLETION_LEVEL) & 7
        assert level <= len(expected), f"COMPLETION_LEVEL {level}, only {len(expected)} records predicted"
        for want in expected[:level]:
            record = await self.read(pk.COMPLETION)
            self.model.pop()
            assert record == want, f"completion {pk.parse_completion(record)}, expected {pk.parse_completion(want)}"
        return level

    async def pop_all(self):
        """Pop every record the model has pushed; the FIFO must then read empty."""
        expected = len(self.model.pending_records())
        level = await self.read(pk.COMPLETION_LEVEL) & 7
        assert level == expected, f"COMPLETION_LEVEL {level}, expected {expected}"
        await self.pop_available()
        empty = await self.read(pk.COMPLETION)
        assert empty == 0, f"COMPLETION read {empty:#x} from an empty FIFO"

    async def wait_records(self, count, poll=8):
        """Poll COMPLETION_LEVEL until it reaches count."""
        while await self.read(pk.COMPLETION_LEVEL) & 7 < count:
            await self.cycles(poll)

    async def free_slot(self, poll=16):
        """Pop records until a slot is free for the next submit."""
        while self.model.slots_in_use() >= pk.SLOTS:
            if not await self.pop_available():
                await self.cycles(poll)

    # Cycle-exact output and input control

    async def hold_status(self, job_id, group_index, limit=20000):
        """Hold llr_tready low from the cycle the status beat of a group is first
        offered. Returns that cycle. The sink must have no pause generator."""
        dut = self.dut
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if not (int(dut.llr_tvalid.value) and int(dut.llr_tuser.value)):
                continue
            status = pk.parse_status(int(dut.llr_tdata.value))
            if (status.job_id, status.group_index) == (job_id, group_index):
                self.hold_output()
                return cycle_now()
        raise AssertionError(f"status beat of job {job_id} group {group_index} not offered in {limit} cycles")

    def hold_output(self):
        """Drive llr_tready low from now on, overriding the sink, until release_output."""
        self.sink.pause = True
        self.holding = True
        self.dut.llr_tready.value = 0
        cocotb.start_soon(self._hold_ready())

    async def _hold_ready(self):
        while self.holding:
            self.dut.llr_tready.value = 0
            await FallingEdge(self.dut.clk)

    async def release_output(self, at=None):
        """Raise llr_tready in cycle at, or now, so that a held beat is taken at the end
        of that cycle. Returns the cycle."""
        await FallingEdge(self.dut.clk)
        if at is not None:
            assert at >= cycle_now(), f"release for cycle {at} asked in cycle {cycle_now()}"
            while cycle_now() < at:
                await FallingEdge(self.dut.clk)
        self.holding = False
        self.dut.llr_tready.value = 1
        self.sink.pause = False
        return cycle_now()

    async def release_input(self, stream, at):
        """Let a paused source present its next beat from the cycle after at."""
        await FallingEdge(self.dut.clk)
        assert at >= cycle_now(), f"input release for cycle {at} asked in cycle {cycle_now()}"
        while cycle_now() < at:
            await FallingEdge(self.dut.clk)
        self.sources[stream].pause = False

    # Streams

    def send(self, stream, words):
        self.sources[stream].send_nowait(AxiStreamFrame(list(words)))
        self.model.send(stream, words)

    def send_group(self, job_id, group_index, group):
        h_re, h_im, y_re, y_im = group
        self.send("ch", pk.channel_packet(job_id, group_index, h_re, h_im))
        self.send("re", pk.re_packet(job_id, group_index, y_re, y_im))

    def send_job(self, descriptor, groups):
        for index, group in enumerate(groups):
            self.send_group(descriptor.job_id, index, group)

    async def start_job(self, descriptor, snr_db=20.0, correlation="uncorrelated", amplitude=None):
        groups = draw_job(self.rng, descriptor, snr_db, correlation, amplitude)
        await self.submit(descriptor)
        self.send_job(descriptor, groups)
        return groups

    def job_id(self):
        """A fresh job ID, skipping 99, which the tests keep for stray packets."""
        while True:
            value = self.next_id
            self.next_id = self.next_id % 250 + 1
            if value != 99:
                return value

    # Scoreboard

    async def _check_llr_protocol(self):
        # A beat offered and not taken must stay, unchanged, until it is taken
        dut = self.dut
        held = None
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                held = None
                continue
            valid = int(dut.llr_tvalid.value)
            beat = (int(dut.llr_tdata.value), int(dut.llr_tuser.value), int(dut.llr_tlast.value)) if valid else None
            if held is not None and beat != held:
                self.errors.append(f"cycle {cycle_now()}: LLR beat {held} withdrawn or changed before its handshake")
            held = beat if valid and not int(dut.llr_tready.value) else None

    async def _collect(self):
        while True:
            frame = await self.sink.recv(compact=False)
            self.received.append(frame)
            self.frame_times.append(tuple(steps_to_cycles(time) for time in (frame.sim_time_start, frame.sim_time_end)))
            self._compare()

    def _compare(self):
        while self.compared < len(self.received) and self.compared < len(self.model.frames):
            index = self.compared
            frame, expected = self.received[index], self.model.frames[index]
            if not expected.get("settled", True):
                return
            self.compared += 1
            seen = list(zip(frame.tdata, frame.tuser, [0] * (len(frame.tdata) - 1) + [1]))
            where = f"frame {index} (job {expected['job_id']}, group {expected['group_index']})"
            clip = expected["clip"]
            llrs = pk.beats_to_llrs([beat for beat, user, _ in seen if not user])
            if any(abs(value) > clip for value in llrs):
                self.errors.append(f"{where}: LLR outside +-{clip}: {max(llrs, key=abs)}")
            if seen == expected["beats"]:
                continue
            self.errors.append(where + ": " + describe_mismatch(seen, expected["beats"]))
            self.log.error("%s", self.errors[-1])

    def watch_ports(self):
        """Record every handshake and LLR offer from now on, with the checker's events.
        Call it between frames."""
        assert self.ports is None, "ports already watched"
        self.ports = PortRecord(self.dut, len(self.received))
        return self.ports

    def settle_abort(self, job_id, most=None):
        """Check the frames of an aborted started job against the abort rules.

        The abort acts in the second cycle after the ABORT write. A group whose status
        beat was offered in or before that cycle leaves whole, and every later frame of
        the job is ABORTED, with data beats offered only in or before that cycle. most bounds the number of the
        job's frames. Returns (whole, aborted).
        """
        act = self.abort_cycle + 2
        first = self.compared - self.ports.frame_base
        frames = [
            frame
            for frame in self.ports.frames[first:]
            if pk.parse_status(frame[-1]["beat"][0]).job_id == job_id
        ]
        whole = sum(frame[-1]["offered"] <= act for frame in frames)
        for index, frame in enumerate(frames):
            status = pk.parse_status(frame[-1]["beat"][0])
            self.log.info(
                "job %d group %d: %s, %d beats, status offered in cycle %d, taken in cycle %d, data beats offered %s",
                job_id, status.group_index, "whole" if index < whole else "closed", len(frame),
                frame[-1]["offered"], frame[-1]["taken"], [beat["offered"] for beat in frame[:-1]][-4:],
            )  # fmt: skip
            late = [beat["offered"] for beat in frame[:-1] if beat["offered"] > act]
            if index >= whole and late:
                self.violations.append(
                    f"job {job_id} group {status.group_index}: data beats first offered in cycles {late}, after "
                    f"the abort acted in cycle {act} (ABORT written in cycle {self.abort_cycle})"
                )
                self.log.error("%s", self.violations[-1])
        assert all(frame[-1]["offered"] <= act for frame in frames[:whole]), "whole groups out of order"
        self.model.settle_abort(job_id, [[beat["beat"] for beat in frame] for frame in frames], whole, most)
        return whole, len(frames) - whole

    async def wait_frames(self, count=None):
        """Wait until the model's frames (or count of them) have arrived."""
        while True:
            self._compare()
            target = len(self.model.frames) if count is None else count
            if len(self.received) >= target and self.compared >= target:
                return
            await RisingEdge(self.dut.clk)

    async def drain(self, settle=16):
        """Wait for every predicted frame and record, then pop and compare the records."""
        assert not self.model.unfinished_jobs(), (
            f"jobs {[job.job_id for job in self.model.unfinished_jobs()]} cannot finish with the packets sent"
        )
        await self.wait_frames()
        await self.cycles(settle)
        extra = [pk.parse_status(frame.tdata[-1]) for frame in self.received[len(self.model.frames) :]]
        if extra:
            for frame in self.received:
                self.log.info("received %d beats, %s", len(frame.tdata), pk.parse_status(frame.tdata[-1]))
        assert len(self.received) == len(self.model.frames), (
            f"{len(self.received)} frames received, {len(self.model.frames)} predicted; extra status beats {extra}"
        )
        await self.pop_all()
        self.check_scoreboard()

    def check_scoreboard(self):
        self._compare()
        assert not self.errors, f"{len(self.errors)} frames differ; first: {self.errors[0]}"

    async def check_registers(self, exact_first=None):
        """Fault capture, fault counters, statistics and slot count against the model."""
        capture = pk.parse_fault_capture(await self.read(pk.FAULT_CAPTURE))
        certain = [code for code in range(1, pk.FAULT_CODES) if self.model.count_range(code)[0] > 0]
        keys = self.model.fault_keys()
        if exact_first is not None:
            assert capture.valid and capture.key() == exact_first, f"FAULT_CAPTURE {capture}, expected {exact_first}"
        elif certain:
            assert capture.valid, f"FAULT_CAPTURE not valid, faults expected: {sorted(keys)}"
        if capture.valid:
            assert capture.key() in keys, f"FAULT_CAPTURE {capture}, not among {sorted(keys)}"
        else:
            assert capture.key() == (0, 0, 0), f"FAULT_CAPTURE {capture} with VALID clear"
        for code in range(pk.FAULT_CODES):
            count = await self.read(pk.fault_count_address(code)) & 0xFFFF
            low, high = self.model.count_range(code)
            name = pk.FAULT_NAMES.get(code, str(code))
            assert low <= count <= high, f"FAULT_COUNT {name} is {count}, expected {low} to {high}"
        stats = self.model.stats
        lmmse = await self.read(pk.STAT_GROUPS_LMMSE)
        kbest = await self.read(pk.STAT_GROUPS_KBEST)
        res = await self.read(pk.STAT_RES)
        jobs = await self.read(pk.STAT_JOBS)
        assert lmmse == stats["lmmse"], f"STAT_GROUPS_LMMSE {lmmse}, expected {stats['lmmse']}"
        assert kbest == stats["kbest"], f"STAT_GROUPS_KBEST {kbest}, expected {stats['kbest']}"
        assert res == stats["res_all"], f"STAT_RES {res}, expected {stats['res_all']}"
        assert jobs == stats["jobs"], f"STAT_JOBS {jobs}, expected {stats['jobs']}"
        in_use = (await self.read(pk.STATUS) >> 4) & 7
        assert in_use == self.model.slots_in_use(), f"{in_use} slots in use, expected {self.model.slots_in_use()}"
        self.log.info(
            "registers match: capture %s, %d frames, %d records, %d LMMSE groups",
            capture,
            len(self.received),
            stats["jobs"],
            lmmse,
        )

    async def clear_faults(self):
        """Clear the capture register, every counter and the FAULT interrupt cause."""
        await self.write(pk.FAULT_CAPTURE, 1)
        for code in range(pk.FAULT_CODES):
            await self.write(pk.fault_count_address(code), 0)
        await self.write(pk.IRQ_CLEAR, pk.IRQ_FAULT)
        self.model.clear_faults()

    def watch_inputs(self):
        """Record (cycle, header word) of every packet's first beat as it is taken, and
        count the packets taken whole."""
        self.headers = {"ch": [], "re": []}
        self.packets_in = {"ch": 0, "re": 0}
        cocotb.start_soon(self._watch_inputs())

    async def _watch_inputs(self):
        dut = self.dut
        first = {"ch": True, "re": True}
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                first = {"ch": True, "re": True}
                continue
            for name in ("ch", "re"):
                if int(getattr(dut, f"{name}_tvalid").value) and int(getattr(dut, f"{name}_tready").value):
                    if first[name]:
                        self.headers[name].append((cycle_now(), int(getattr(dut, f"{name}_tdata").value)))
                    first[name] = bool(int(getattr(dut, f"{name}_tlast").value))
                    self.packets_in[name] += first[name]

    def header_cycle(self, stream, job_id, group_index):
        for cycle, word in self.headers[stream]:
            header = pk.parse_header(word)
            if (header.job_id, header.group_index) == (job_id, group_index):
                return cycle
        return None

    async def wait_signal(self, signal, value=1, limit=10000):
        """Cycles until signal reads value after a rising edge, or None past limit."""
        for count in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(signal.value) == value:
                return count + 1
        return None


def describe_mismatch(seen, expected):
    if len(seen) != len(expected):
        text = f"{len(seen)} beats, expected {len(expected)}"
        if seen and expected:
            text += f"; status seen {pk.parse_status(seen[-1][0])}, expected {pk.parse_status(expected[-1][0])}"
        return text
    for index, (got, want) in enumerate(zip(seen, expected)):
        if got == want:
            continue
        if want[1]:
            return f"status {pk.parse_status(got[0])}, expected {pk.parse_status(want[0])}"
        got_llr, want_llr = pk.beats_to_llrs([got[0]]), pk.beats_to_llrs([want[0]])
        lane = next((lane for lane in range(pk.LLRS_PER_BEAT) if got_llr[lane] != want_llr[lane]), 0)
        seen_all = pk.beats_to_llrs([beat for beat, user, _ in seen if not user])
        want_all = pk.beats_to_llrs([beat for beat, user, _ in expected if not user])
        wrong = sum(a != b for a, b in zip(seen_all, want_all))
        return (
            f"beat {index} LLR {index * pk.LLRS_PER_BEAT + lane}: {got_llr}, expected {want_llr} "
            f"(tuser {got[1]}, expected {want[1]}); {wrong} LLRs differ in the group"
        )
    return "equal"

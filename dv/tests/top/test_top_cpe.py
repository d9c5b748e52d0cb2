"""CPE top-level tests"""

import dataclasses
import os

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import pmd_sim
from pmd_cpe_env import (
    BEAT_BYTES,
    BUFFER_BASE,
    BURST_BEATS_MAX,
    DESCRIPTOR_BEATS,
    PAGE,
    READ_ID_RING,
    WRITE_BURSTS_MAX,
    CpeEnv,
    IngestProbe,
    draw_groups,
)
from pmd_env import (
    ApbCycles,
    QrdProbe,
    cycle_now,
    draw_singular,
    group_position,
    inside,
    model_flags,
    overflow_last_re,
    random_labels,
    seed_of,
    sweep,
    sweep_points,
    then,
    tiny_sigma,
    with_sigma,
    zero_layer,
)
from pmd_model import cpe, fixed
from pmd_model import packets as pk
from pmd_tags import unpack_tag

# PMD_SOAK sets the job count of each random test and lengthens the throughput jobs
SOAK_JOBS = int(os.environ.get("PMD_SOAK", "0"))
RANDOM_JOBS = SOAK_JOBS or 3
THROUGHPUT_GROUPS = 32 if SOAK_JOBS else 16
RE_INTERVAL = 8
FAULT_BOUND = 2000
THROUGHPUT_READ_LATENCY = 64
THROUGHPUT_READ_LATENCY_MAX = 128
# Cycles over the target span that the known issue of throughput_kbest8_slow_read covers.
# A larger excess fails the case.
KBEST8_SLOW_READ_EXCESS = 1
CHANNELS_AHEAD = 2
ABORT_REACTION = 4
RECORD_WAIT = 4000
OVERFLOW_GROUPS = 6
RANK_LATENCY_GROUPS = 16
RANK_2RB_K = 8
RANK_2RB_GROUPS = 32
RANK_DRAWS = 8
RESTART_WAIT = 4000
RANK_SWEEP_FIELDS = {
    "rbs": [2, 3, 4],
    "latency": [8, 64, 128],
    "modulation": [0, 1, 2],
    "position": ["first", "middle", "last"],
    "k": [1, 8, 9, 16],
    "groups": [32],
    "layers": [8],
    "throttle": [0],
}
RANK_WORST = {"k": 16, "rbs": 2, "groups": 4, "modulation": 2, "position": "last", "layers": 2, "latency": 0}
RANK_SLOW_READ = {"k": 16, "rbs": 4, "groups": 32, "modulation": 2, "position": "last", "layers": 8}
RANK_SLOW_READ_LATENCY = 384
RANK_SLOW_READ_THROTTLE = 0.3
RANK_RE_HELD = {"k": 16, "rbs": 4, "groups": 4, "modulation": 2, "position": "first", "layers": 8}
RANK_RE_HOLD = 3 * FAULT_BOUND
FAST_THEN_SLOW_GROUPS = 16
SELECTOR_FULL_GROUPS = 48
QRD_FULL_JOBS = 12
QRD_FULL_FIRST_GROUPS = 10
QRD_FULL_GROUPS = 12
QRD_SLOTS = 16
BOTH_WRITE_PATTERN = "KLKL"
BOTH_WRITE_LAYERS = 6
BOTH_WRITE_MEET = {8: 290, 16: 426}
RE_BUFFER_RES = 512
RE_STREAM_BEATS = 64
RE_BEATS = cpe.re_bytes(1) // BEAT_BYTES
PLAN_ISSUE = 2
ROOM_FIRST_GROUPS = 9
ROOM_RBS = 3
ROOM_QUIET = 1500
ROOM_RULE_GROUPS = 16
ROOM_RULE_SPARE = 3
FORCE_LMMSE = fixed.DET_LMMSE
FORCE_KBEST = fixed.DET_KBEST
AUTO = fixed.DET_AUTO
ABORT_SUMMARY = "job %d aborted: %d groups whole, %d ABORTED, %d never read, %d LLR lines in the closed group"
PACK_CHECKER = "u_top.u_core.u_pack.u_pack_checker"
MVE_CHECKER = "u_top.u_core.u_mve.u_mve_checker"
BUILD_VALUE = pk.build_word(cpe.NR, cpe.NT_MAX, 1)


async def start(dut, busy=0.0, read_latency=8, write_latency=4, labels=None, thresholds=None):
    env = CpeEnv(dut, seed_of(dut), busy, read_latency, write_latency)
    await env.reset()
    await env.load_tables(labels=labels, thresholds=thresholds)
    return env


def descriptor(env, **fields):
    values = {"job_id": env.job_id(), "layers": 4, "modulation": 1, "det_mode": FORCE_LMMSE}
    values.update({"group_rbs": 2, "group_count": 2})
    values.update(fields)
    return pk.Descriptor(**values)


def job_reads(env, job, after=0):
    """Group read bursts issued at or after cycle after for the buffers of job."""
    return [(cycle, address) for cycle, address in job_reads_in(env.monitor.reads, job) if cycle >= after]


def job_reads_in(reads, job):
    regions = [
        (job.channel_addr, job.group_count * cpe.channel_bytes(job.layers)),
        (job.re_addr, job.group_count * cpe.re_bytes(job.res)),
    ]
    return [
        (cycle, address)
        for cycle, identifier, address, _ in reads
        if identifier == 0 and any(start <= address < start + size for start, size in regions)
    ]


async def wait_until(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"no {what} within {limit} cycles")


# Registers


@cocotb.test()
async def register_map(dut):
    env = await start(dut)

    async def body():
        assert await env.read(pk.ID) == pk.ID_VALUE
        build = await env.read(pk.BUILD)
        assert build == BUILD_VALUE, f"BUILD reads {build:#x}, expected {BUILD_VALUE:#x}"
        version = await env.read(pk.VERSION)
        assert version == pk.VERSION_VALUE, f"VERSION reads {version:#x}"
        dut._log.info("VERSION reads release %d.%d", version >> 8 & 0xFF, version & 0xFF)

        # Check the ring registers' fields and reset values
        masks = {pk.RING_BASE_LO: 0xFFFFFFC0, pk.RING_BASE_HI: 0xFFFFFFFF, pk.RING_SIZE: 0x1FF, pk.RING_TAIL: 0x1FF}
        for address in (*masks, pk.RING_HEAD, pk.RING_CTRL):
            assert await env.read(address) == 0, f"ring register {address:#x} not zero after reset"
        for address, mask in masks.items():
            await env.write(address, 0xFFFFFFFF)
            value = await env.read(address)
            assert value == mask, f"ring register {address:#x} reads {value:#x}, expected {mask:#x}"
            await env.write(address, 0)
        await env.write(pk.RING_HEAD, 0x55)
        assert await env.read(pk.RING_HEAD) == 0, "RING_HEAD is read-only"
        await env.write(pk.CTRL, 3)
        assert await env.read(pk.CTRL) == 3
        await env.write(pk.CTRL, 0)
        for address in (0x418, 0x41C, 0x500, 0x800, 0xFFC):
            await env.write(address, 0xFFFFFFFF, error=True)
            assert await env.read(address, error=True) == 0, f"unmapped {address:#05x} reads non-zero"
        dut._log.info("ID, BUILD, VERSION and ring registers as specified")

        # Raise a completion interrupt, then pop it away
        await env.write(pk.IRQ_ENABLE, pk.IRQ_COMPLETION)
        job = descriptor(env, group_count=1)
        await env.start_job(job)
        await env.wait_records(1)
        await env.cycles(2)
        assert int(dut.irq.value) == 1, "irq low with a record waiting and COMPLETION enabled"
        await env.drain()
        await env.cycles(2)
        assert int(dut.irq.value) == 0, "irq high after the last record was popped"
        await env.check_registers()

    await env.run(body(), 20000)


# Random jobs


async def random_jobs(dut, modulation, via):
    rng = np.random.default_rng(seed_of(dut) + modulation)
    labels = {(1, code): random_labels(rng, fixed.BITS[code]) for code in range(3)}
    thresholds = {(1, code): [int(value) for value in rng.integers(0, 40, 8)] for code in range(3)}
    latency = int(rng.choice([4, 24, 64]))
    env = await start(dut, busy=0.3, read_latency=latency, labels=labels, thresholds=thresholds)
    if via == "ring":
        await env.ring_setup(8)

    async def body():
        short_last_groups = 0
        for number in range(RANDOM_JOBS):
            if via == "apb":
                await env.free_slot()
            job = descriptor(
                env,
                layers=int(rng.integers(1, cpe.NT_MAX + 1)),
                modulation=modulation,
                k=int(rng.choice([1, 8, 9, 16])),
                det_mode=int(rng.choice([FORCE_LMMSE, AUTO, FORCE_KBEST])),
                bank=int(rng.integers(0, 2)),
                gain=int(rng.choice([256, rng.integers(32, 4096)])),
                clip=int(rng.choice([127, 31, rng.integers(1, 128)])),
                group_rbs=int(rng.integers(cpe.MIN_RBS, 5)),
                group_count=int(rng.integers(1, 3)),
            )
            snr = float(rng.choice([0.0, 10.0, 20.0, 30.0]))
            correlation = str(rng.choice(["uncorrelated", "moderate", "high"]))
            await env.start_job(job, via=via, snr_db=snr, correlation=correlation)
            frames = [frame for frame in env.model.frames if frame["job_id"] == job.job_id]
            kinds = "".join("K" if frame["group"].kbest else "L" for frame in frames)
            dut._log.info(
                "job %d via %s: id %d, %d layers, modulation %d, %d x %d REs, %s at %.0f dB, mode %d, K %d, "
                "bank %d, gain %d, clip %d, detectors %s",
                number, via, job.job_id, job.layers, modulation, job.group_count, job.res, correlation, snr,
                job.det_mode, job.k, job.bank, job.gain, job.clip, kinds,
            )  # fmt: skip
            short_last_groups += cpe.llr_lines(job) % BURST_BEATS_MAX != 0
        await env.drain()
        await env.check_registers()

        # A last group that ends in a short burst has that burst formed only when the group closes
        dut._log.info("%d of %d jobs end in a group whose LLR words are not a multiple of %d",
                      short_last_groups, RANDOM_JOBS, BURST_BEATS_MAX)  # fmt: skip
        assert short_last_groups, f"no job ends in a group whose LLR words are not a multiple of {BURST_BEATS_MAX}"

    await env.run(body(), 30000 + 20000 * RANDOM_JOBS)
    dut._log.info(
        "%d jobs bit-exact in memory, read latency %d, at most %d reads and %d writes in flight",
        RANDOM_JOBS, latency, env.monitor.max_reads, env.monitor.max_writes,
    )  # fmt: skip


@cocotb.test()
async def random_qpsk(dut):
    await random_jobs(dut, 0, "apb")


@cocotb.test()
async def random_16qam(dut):
    await random_jobs(dut, 1, "ring")


@cocotb.test()
async def random_64qam(dut):
    await random_jobs(dut, 2, "ring")


# Robustness of single groups at 8x8


async def run_corner(dut, jobs, expect_flag=None, busy=0.2):
    """Run (descriptor fields, group maker) jobs, then a clean job; all bit-exact."""
    env = await start(dut, busy=busy)

    async def body():
        for fields, make in jobs:
            job = descriptor(env, **fields)
            groups = draw_groups(env.rng, job, snr_db=20.0)
            groups = make(env.rng, job, groups) if make else groups
            env.place(job, groups)
            await env.free_slot()
            await env.submit(job)
            dut._log.info("job %d submitted, model flags %s", job.job_id, model_flags(env, job.job_id))
        if expect_flag:
            flags = [frame["group"].status.flag_names() for frame in env.model.frames]
            assert any(expect_flag in group for group in flags), f"stimulus misses {expect_flag}: {flags}"
        await env.free_slot()
        clean = descriptor(env, layers=8, modulation=2, group_count=2)
        await env.start_job(clean)
        await env.drain()
        await env.check_registers()
        dut._log.info("%d groups bit-exact, clean job %d unaffected", len(env.model.frames), clean.job_id)

    await env.run(body(), 60000)
    return env


def singular(rng, job, groups):
    out = []
    for h_re, h_im, y_re, y_im in groups:
        h_re, h_im = h_re.copy(), h_im.copy()
        h_re[:, 1], h_im[:, 1] = h_re[:, 0], h_im[:, 0]
        if job.layers > 3:
            h_re[:, 3], h_im[:, 3] = -h_im[:, 2], h_re[:, 2]
        if job.layers > 5:
            h_re[:, 5], h_im[:, 5] = -h_re[:, 4], -h_im[:, 4]
        out.append((h_re, h_im, y_re, y_im))
    return out


def full_scale(rng, job, groups):
    out = []
    for h_re, h_im, y_re, y_im in groups:
        h_re, h_im, y_re, y_im = (part.copy() for part in (h_re, h_im, y_re, y_im))
        h_re[0, 0], h_im[5, 0] = 32767, -32768
        y_re[::3, 0] = 32767
        y_im[1::5, 6] = -32768
        out.append((h_re, h_im, y_re, y_im))
    return out


def orthogonal_silent(rng, job, groups):
    # Give every layer its own antenna at one amplitude and receive nothing, so every
    # candidate of a level has the same PED
    out = []
    for _, _, y_re, _ in groups:
        h_re = np.zeros((cpe.NR, job.layers), dtype=np.int64)
        h_re[np.arange(job.layers), np.arange(job.layers)] = 1024
        silent = np.zeros_like(y_re)
        out.append((h_re, np.zeros_like(h_re), silent, silent.copy()))
    job.sigma = 256
    return out


@cocotb.test()
async def singular_channel(dut):
    # The first job is rescued by sigma alone; the second has sigma too small for the rank threshold
    await run_corner(
        dut,
        [
            ({"layers": 8, "modulation": 1}, singular),
            ({"layers": 4, "modulation": 2}, then(singular, tiny_sigma)),
        ],
        expect_flag="RANK_DEFICIENT",
    )


@cocotb.test()
async def sigma_zero(dut):
    await run_corner(
        dut,
        [
            ({"layers": 8, "modulation": 1}, with_sigma(0)),
            ({"layers": 3, "modulation": 0}, then(singular, with_sigma(0))),
        ],
        expect_flag="SIGMA_ZERO",
    )


@cocotb.test()
async def zero_energy_layer(dut):
    env = await run_corner(
        dut,
        [
            ({"layers": 8, "modulation": 2}, zero_layer),
            ({"layers": 2, "modulation": 1, "det_mode": FORCE_KBEST, "k": 9}, then(zero_layer, with_sigma(0))),
        ],
        expect_flag="ZERO_LAYER",
    )

    # Check the rule itself on the memory written, not only the model
    for frame, _ in env.model.regions():
        job = env.model.job(frame["job_id"]).descriptor
        if "ZERO_LAYER" not in frame["group"].status.flag_names():
            continue
        data = b"".join(env.memory.lines[address] for address in frame["llr_addresses"])
        llrs = np.frombuffer(data[: frame["llr_count"]], dtype=np.int8)
        layer = llrs.reshape(job.res, job.layers, job.bits)[:, job.layers - 2]
        assert not layer.any(), f"job {job.job_id}: zero layer carries non-zero LLRs"


@cocotb.test()
async def saturated_inputs(dut):
    await run_corner(dut, [({"layers": 8, "modulation": 1}, full_scale)], expect_flag="INPUT_SAT")


def y_at_limit(rng, job, groups):
    out = []
    for h_re, h_im, y_re, y_im in groups:
        h_re, h_im = h_re // 64, h_im // 64
        y_re = np.where(rng.random(y_re.shape) < 0.5, 32767, -32767).astype(np.int64)
        y_im = np.where(rng.random(y_im.shape) < 0.5, 32766, -32768).astype(np.int64)
        out.append((h_re, h_im, y_re, y_im))
    return out


@cocotb.test()
async def y_overflow_groups(dut):
    await run_corner(
        dut,
        [({"layers": 8, "modulation": 2}, y_at_limit), ({"layers": 1, "modulation": 0}, y_at_limit)],
        expect_flag="Y_OVERFLOW",
    )


@cocotb.test()
async def identical_peds(dut):
    await run_corner(
        dut,
        [
            ({"layers": 8, "modulation": 0, "det_mode": FORCE_KBEST, "k": 16}, orthogonal_silent),
            ({"layers": 5, "modulation": 1, "det_mode": FORCE_KBEST, "k": 9}, orthogonal_silent),
        ],
        expect_flag="KBEST",
    )


@cocotb.test()
async def kbest_abort_k_change(dut):
    # Abort a running K=16 job and the K=8 job behind it while no write response
    # returns, then run a job with another K
    env = await start(dut, busy=0.1)

    async def body():
        env.slave.hold_writes(True)
        running = descriptor(env, layers=4, modulation=2, det_mode=FORCE_KBEST, k=16, group_count=4)
        await env.start_job(running, snr_db=15.0)
        queued = descriptor(env, layers=2, det_mode=FORCE_KBEST, k=8, group_count=2)
        await env.start_job(queued, snr_db=15.0)
        await wait_until(env, lambda: job_reads(env, queued) and env.monitor.writes, 20000, "write of the first job")
        dut._log.info("both jobs reading, %d write bursts taken, aborting", len(env.monitor.writes))
        await env.abort(queued.job_id, started=True)
        await env.abort(running.job_id, started=True)
        env.slave.hold_writes(False)
        await env.wait_records(2)
        await env.cycles(16)
        for job in (running, queued):
            counts = env.settle_abort(job.job_id)
            dut._log.info(ABORT_SUMMARY, job.job_id, *counts)

        clean = descriptor(env, layers=8, modulation=1, det_mode=FORCE_KBEST, k=4, group_count=2)
        await env.start_job(clean, snr_db=15.0)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_ABORTED, queued.job_id, 0))
        dut._log.info("job %d with K 4 bit-exact after both aborts", clean.job_id)

    await env.run(body(), 60000)


@cocotb.test()
async def kbest_fast_then_slow(dut):
    # Give the K=8 job enough groups that the K=16 job behind it has its first group's
    # parameters before the last K=8 RE is issued, so the two classes meet in the tree
    env = await start(dut)

    async def body():
        fast = descriptor(env, layers=8, modulation=1, det_mode=FORCE_KBEST, k=8, group_count=FAST_THEN_SLOW_GROUPS)
        slow = descriptor(env, layers=8, modulation=1, det_mode=FORCE_KBEST, k=16, group_count=2)
        await env.start_job(fast, snr_db=15.0)
        await env.start_job(slow, snr_db=15.0)
        await env.drain()
        await env.check_registers()
        fast_end = env.monitor.status_time(cpe.status_address(fast, fast.group_count - 1))
        slow_first = env.monitor.status_time(cpe.status_address(slow, 0))
        dut._log.info(
            "K=8 job of %d groups and K=16 job bit-exact, last K=8 status block in cycle %d, first K=16 in %d",
            fast.group_count, fast_end, slow_first,
        )  # fmt: skip

    await env.run(body(), 60000)


# Both detectors at the packer


class PackWriteProbe:
    """Cycles in which c_both_detectors_write of pmd_pack_checker holds, from the
    checker's own inputs, cycles in which REs of both detectors reach the packer, and
    the cycle of each group's first RE at the MVE input."""

    def __init__(self, dut):
        self.pack = inside(dut, PACK_CHECKER)
        self.mve = inside(dut, MVE_CHECKER)
        self.hits = []
        self.meets = []
        self.group_starts = []
        cocotb.start_soon(self._watch(dut))

    async def _watch(self, dut):
        pack, mve = self.pack, self.mve
        lmmse_write = False
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(pack.rst_n.value):
                lmmse_write = False
                continue
            now = cycle_now()

            # The cover point: a K-best grant in the cycle after a write of the LMMSE converter
            grant = int(pack.write_grant.value)
            if grant & 2 and lmmse_write:
                self.hits.append(now)
            lmmse_write = bool(int(pack.rob_write.value)) and not grant & 2
            if int(pack.lmmse_valid.value) and int(pack.kbest_valid.value):
                self.meets.append(now)
            if int(mve.re_valid.value) and unpack_tag(int(mve.re_tag.value))["first"]:
                self.group_starts.append(now)


def spread_of(job, group):
    h_re, h_im, _, _ = group
    norm = fixed.normalize(h_re, h_im, job.sigma, job.modulation)
    decomposition = fixed.qrd(norm["hc_re"], norm["hc_im"], norm["sigma_e"], job.layers, cpe.NR)
    diagonal = np.diagonal(decomposition["r_re"])
    return int(fixed.select(diagonal, norm["sigma_e"], job.modulation, FORCE_LMMSE)["spread"])


def detector_groups(rng, job, pattern):
    """Groups for job whose detectors in automatic mode follow pattern ("K" or "L" per
    group) under one threshold for every margin bucket. Returns the groups and the
    threshold row."""
    pool = dataclasses.replace(job, group_count=4 * len(pattern))
    drawn = draw_groups(rng, pool, snr_db=15.0, correlation="high")
    job.sigma = pool.sigma
    spreads = [spread_of(job, group) for group in drawn]
    wanted = {kind: pattern.count(kind) for kind in "KL"}
    splits = [
        value
        for value in sorted(set(spreads))
        if sum(spread <= value for spread in spreads) >= wanted["L"]
        and sum(spread > value for spread in spreads) >= wanted["K"]
    ]
    assert splits, f"no threshold splits the drawn spreads {sorted(spreads)}"
    threshold = splits[len(splits) // 2]
    picks = {
        "L": iter([group for group, spread in zip(drawn, spreads) if spread <= threshold]),
        "K": iter([group for group, spread in zip(drawn, spreads) if spread > threshold]),
    }
    return [next(picks[kind]) for kind in pattern], [threshold] * 8


@cocotb.test()
async def both_detectors_write(dut):
    # An RE reaches the packer 36 cycles after the RE issue on the LMMSE path (MVE 17,
    # LMMSE LLR 19) and 326 (K<=8) or 462 (K>8) on the K-best path, so an LMMSE RE meets
    # a K-best RE issued 290 or 426 cycles before it, both 2 mod 8. REs issued back to
    # back are 8 or 16 cycles apart, so they meet only across a gap in the issue. The
    # first two groups of a job leave the QRD 144 cycles apart, and the R inversion takes
    # 20 cycles for a K-best group and 272 plus the layer count for an LMMSE one, so an
    # LMMSE group 1 starts 396 + layers cycles after a K-best group 0, after the last RE
    # of group 0. At 6 layers that is 402, 2 mod 8, and RE n of group 1 meets RE n + 14
    # (K=8) or (n - 3) / 2 (K=16) of group 0. Later groups follow without a gap.
    rng = np.random.default_rng(seed_of(dut))
    jobs = []
    for k in BOTH_WRITE_MEET:
        job = pk.Descriptor(
            layers=BOTH_WRITE_LAYERS, modulation=1, det_mode=AUTO, k=k, group_rbs=cpe.MIN_RBS,
            group_count=len(BOTH_WRITE_PATTERN),
        )  # fmt: skip
        groups, row = detector_groups(rng, job, BOTH_WRITE_PATTERN)
        jobs.append((job, groups, row))
    env = await start(dut)
    probe = PackWriteProbe(dut)

    async def body():
        for job, groups, row in jobs:
            # Each job starts with the block idle, so that its first groups leave the QRD one interval apart
            await env.load_tables(banks=(0,), thresholds={(0, job.modulation): row})
            job.job_id = env.job_id()
            env.place(job, groups, near_page_end=False)
            hits, meets, starts = len(probe.hits), len(probe.meets), len(probe.group_starts)
            await env.submit(job)
            frames = [frame for frame in env.model.frames if frame["job_id"] == job.job_id]
            kinds = "".join("K" if frame["group"].kbest else "L" for frame in frames)
            assert kinds == BOTH_WRITE_PATTERN, f"model detectors {kinds}, expected {BOTH_WRITE_PATTERN}"
            await env.drain()
            group_starts = probe.group_starts[starts:]
            offset = group_starts[1] - group_starts[0]
            job_hits, job_meets = probe.hits[hits:], probe.meets[meets:]
            dut._log.info(
                "job %d, K %d, %d layers, detectors %s bit-exact: group 1 started %d cycles after group 0 "
                "(%d mod 8), both detectors at the packer in %d cycles (%s), c_both_detectors_write in %d",
                job.job_id, job.k, job.layers, kinds, offset, offset % 8, len(job_meets),
                job_meets[:1] + job_meets[-1:], len(job_hits),
            )  # fmt: skip
            assert job_hits, (
                f"K {job.k}: c_both_detectors_write not hit; group 1 started {offset} cycles after group 0, and an "
                f"LMMSE RE meets a K-best RE issued {BOTH_WRITE_MEET[job.k]} cycles before it"
            )
        await env.check_registers()

    await env.run(body(), 60000)


@cocotb.test()
async def selector_full(dut):
    # The R inversion takes a group every 154 cycles and the QRD one every 144, so a long
    # job read at full rate makes groups wait for the R inversion in the selector
    env = await start(dut)
    core = inside(dut, "u_top.u_core")
    job = descriptor(env, layers=8, modulation=2, group_rbs=cpe.MIN_RBS, group_count=SELECTOR_FULL_GROUPS)
    most = {"qrd": 0, "select": 0}

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            most["qrd"] = max(most["qrd"], int(core.u_qrd.u_qrd_checker.in_flight.value))
            most["select"] = max(most["select"], int(core.u_select.u_select_checker.held.value))

    async def body():
        watcher = cocotb.start_soon(watch())
        await env.start_job(job)
        await env.drain()
        watcher.cancel()
        await env.check_registers()
        dut._log.info(
            "%d groups bit-exact, at most %d groups in the QRD and %d in the selector",
            job.group_count, most["qrd"], most["select"],
        )  # fmt: skip

    await env.run(body(), 40 * SELECTOR_FULL_GROUPS * 48)


async def pop_settled(env, abort_cycles):
    """Pop the records the block holds, and settle each aborted job at its own abort first."""
    level = await env.read(pk.COMPLETION_LEVEL) & 7
    for _ in range(level):
        job = next(job for job in env.model.jobs if job.record is not None and not job.popped)
        if getattr(job, "unsettled", False):
            env.abort_cycle = abort_cycles[job.job_id]
            env.log.info(ABORT_SUMMARY, job.job_id, *env.settle_abort(job.job_id))
        record = await env.read(pk.COMPLETION)
        env.model.pop()
        assert record == job.record, (
            f"completion {pk.parse_completion(record)}, expected {pk.parse_completion(job.record)}"
        )
    return level


@cocotb.test()
async def qrd_slots_full(dut):
    # A job that keeps its REs fills the RE buffer before the QRD falls behind the R
    # inversion by five groups. Abort every job once the next one is being read, so that
    # the RE issue skips its groups at their broadcast and only the groups of the group
    # path hold the RE buffer. The last job runs whole.
    env = await start(dut)
    core = inside(dut, "u_top.u_core")
    most = {"qrd": 0, "cycle": 0}
    abort_cycles = {}

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            held = int(core.u_qrd.u_qrd_checker.in_flight.value)
            if held > most["qrd"]:
                most.update(
                    qrd=held,
                    cycle=cycle_now(),
                    select=int(core.u_select.u_select_checker.held.value),
                    rinv=int(core.u_rinv.u_rinv_checker.held.value),
                    res=int(core.u_ingest.u_ingest_checker.occupancy.value),
                )

    def next_job(groups):
        return descriptor(env, layers=2, modulation=0, group_rbs=cpe.MIN_RBS, group_count=groups)

    async def wait_reads(job, limit):
        # Poll the port monitor's reads, which grow with every burst
        seen = len(env.monitor.reads)
        for _ in range(0, limit, 8):
            reads = env.monitor.reads
            fresh = reads[seen:]
            seen = len(reads)
            if job_reads_in(fresh, job):
                return
            await env.cycles(8)
        raise AssertionError(f"no read of job {job.job_id} within {limit} cycles")

    async def body():
        watcher = cocotb.start_soon(watch())
        jobs = [next_job(QRD_FULL_FIRST_GROUPS), next_job(QRD_FULL_GROUPS)]
        for job in jobs:
            await env.start_job(job)
        for index in range(QRD_FULL_JOBS - 1):
            await wait_reads(jobs[index + 1], 8000)
            await env.abort(jobs[index].job_id, started=True)
            abort_cycles[jobs[index].job_id] = env.abort_cycle
            if index + 2 < QRD_FULL_JOBS:
                while env.model.slots_in_use() >= pk.SLOTS:
                    if not await pop_settled(env, abort_cycles):
                        await env.cycles(16)
                jobs.append(next_job(QRD_FULL_GROUPS if index + 3 < QRD_FULL_JOBS else 2))
                await env.start_job(jobs[-1])
        while any(getattr(job, "unsettled", False) for job in env.model.jobs):
            if not await pop_settled(env, abort_cycles):
                await env.cycles(16)
        await env.drain()
        watcher.cancel()
        await env.check_registers()
        dut._log.info(
            "%d jobs, all but the last aborted, last job bit-exact, at most %d groups in the QRD from cycle %d, "
            "with %d in the selector, %d in the R inversion and %d REs in the RE buffer",
            len(jobs), most["qrd"], most["cycle"], most["select"], most["rinv"], most["res"],
        )  # fmt: skip
        assert most["qrd"] == QRD_SLOTS, f"the QRD held at most {most['qrd']} groups, not {QRD_SLOTS}"

    await env.run(body(), 60000)


# Abort


@cocotb.test()
async def abort_queued(dut):
    env = await start(dut, busy=0.2)

    async def body():
        env.slave.hold_reads(True)
        env.model.reads_held = True
        jobs = [descriptor(env, layers=layers, group_count=2) for layers in (2, 6, 3)]
        for job in jobs:
            await env.start_job(job)
        await env.cycles(50)
        await env.abort(jobs[1].job_id)
        env.slave.hold_reads(False)
        env.model.release_reads()
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_ABORTED, jobs[1].job_id, 0))
        assert not job_reads(env, jobs[1]), "the DMA read the buffers of an aborted queued job"
        dut._log.info("queued job %d aborted with nothing read, jobs around it bit-exact", jobs[1].job_id)

    await env.run(body(), 30000)


@cocotb.test()
async def abort_running_reads_outstanding(dut):
    env = await start(dut, read_latency=128)

    async def body():
        running = descriptor(env, layers=8, modulation=2, group_count=6)
        await env.start_job(running)
        following = descriptor(env, layers=2, modulation=1, group_count=2)
        await env.start_job(following)
        await wait_until(env, lambda: len(job_reads(env, running)) >= 3, 5000, "reads of the running job")
        outstanding = len(env.monitor.reads_in_flight)
        await env.abort(running.job_id, started=True)
        dut._log.info("aborted job %d with %d group reads outstanding", running.job_id, outstanding)
        assert outstanding > 0, "no read outstanding at the abort"
        await env.wait_records(1)
        late = job_reads(env, running, after=env.abort_cycle + ABORT_REACTION)
        assert not late, f"{len(late)} reads of the aborted job issued after it, first at cycle {late[0][0]}"
        counts = env.settle_abort(running.job_id)
        dut._log.info(ABORT_SUMMARY, running.job_id, *counts)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_ABORTED, running.job_id, 0))
        dut._log.info("job %d after the abort bit-exact", following.job_id)

    await env.run(body(), 40000)


@cocotb.test()
async def abort_while_writing(dut):
    # Abort once the first group is in memory and the second group's LLR bursts have begun
    env = await start(dut, write_latency=24)

    async def body():
        running = descriptor(env, layers=8, modulation=2, group_count=4)
        await env.start_job(running)
        following = descriptor(env, layers=3, modulation=0, group_count=2)
        await env.start_job(following)
        first_done = cpe.status_address(running, 0)
        second = cpe.group_base(running, 1)
        def second_begun():
            begun = any(address >= second for _, address, _ in env.monitor.writes)
            return begun and first_done in env.monitor.status_order.acknowledged

        await wait_until(env, second_begun, 30000, "second group's LLR bursts")
        await env.abort(running.job_id, started=True)
        await env.wait_records(1)
        counts = env.settle_abort(running.job_id)
        dut._log.info(ABORT_SUMMARY, running.job_id, *counts)
        assert counts[0] >= 1, "the group acknowledged before the abort did not stay whole"
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_ABORTED, running.job_id, 0))
        dut._log.info("job %d after the abort bit-exact", following.job_id)

    await env.run(body(), 40000)


# Abort with begun packets held


def job_lines(job, groups):
    """Lines of the channel and RE buffers of the given groups of a job."""
    lines = []
    for index in groups:
        channel = job.channel_addr + index * cpe.channel_bytes(job.layers)
        received = job.re_addr + index * cpe.re_bytes(job.res)
        lines += range(channel, channel + cpe.channel_bytes(job.layers), BEAT_BYTES)
        lines += range(received, received + cpe.re_bytes(job.res), BEAT_BYTES)
    return lines


def abort_gate(job, point):
    """A read data gate that stops at the chosen point of the job's first group."""
    if point == "channel packet":
        target = job.channel_addr + 8 * BEAT_BYTES
        return lambda line: line == target
    if point == "RE packet":
        target = job.re_addr + 40 * BEAT_BYTES
        return lambda line: line == target
    waiting = set(job_lines(job, [0]))

    def after_first_group(line):
        if not waiting:
            return True
        waiting.discard(line)
        return False

    return after_first_group


def check_abort_point(probe, job_id, point, cycle):
    channel = probe.job_packets("ch", job_id, cycle)
    received = probe.job_packets("re", job_id, cycle)
    shown = f"channel packets {channel}, RE packets {received} (group, whole)"
    if point == "channel packet":
        assert (0, False) in channel, f"abort not inside channel packet 0: {shown}"
    elif point == "RE packet":
        assert (0, False) in received, f"abort not inside RE packet 0: {shown}"
    else:
        assert (0, True) in channel and (0, True) in received, f"group 0 not read whole at the abort: {shown}"
        later = [group for group, whole in received if group > 0 and whole and (group, True) in channel]
        assert not later, f"groups {later} read whole at the abort: {shown}"
    return shown


async def abort_flush(env, point, reuse):
    """Abort a running job while read data of its begun packets is held, check that its
    record waits for the flush, then pop it and submit the next job."""
    dut = env.dut
    aborted = descriptor(env, layers=8, modulation=1, group_rbs=4, group_count=4)
    env.place(aborted, draw_groups(env.rng, aborted), near_page_end=False)
    env.slave.gate_reads(abort_gate(aborted, point))
    await env.submit(aborted)
    await wait_until(env, lambda: env.slave.gated_at is not None, 5000, "held read data")
    if point == "between groups":
        packets = env.probe.job_packets
        taken = lambda: all((0, True) in packets(name, aborted.job_id, cycle_now()) for name in ("ch", "re"))  # noqa: E731
        await wait_until(env, taken, 2000, "group 0 taken whole")
    await env.cycles(64)

    # Abort with reads outstanding and begun packets not taken
    outstanding = len(env.monitor.reads_in_flight)
    assert outstanding, "no group read outstanding at the abort"
    await env.abort(aborted.job_id, started=True)
    shown = check_abort_point(env.probe, aborted.job_id, point, env.abort_cycle + 2)
    dut._log.info("%s: job %d aborted with %d reads outstanding, %s", point, aborted.job_id, outstanding, shown)

    # The job's input ends with the flush, so no record may come while its data is held
    for _ in range(RECORD_WAIT // 16):
        if await env.read(pk.COMPLETION_LEVEL) & 7:
            env.violations.append(
                f"{point}: record of aborted job {aborted.job_id} pushed while its read data was held, "
                "before the flush ended"
            )
            dut._log.error("%s", env.violations[-1])
            break
        await env.cycles(16)
    released = cycle_now()
    env.slave.release_reads()
    await env.wait_records(1)
    counts = env.settle_abort(aborted.job_id)
    dut._log.info(ABORT_SUMMARY, aborted.job_id, *counts)
    await env.pop_available()

    # Submit the next job, then release the aborted job's data
    fields = {"job_id": aborted.job_id} if reuse else {}
    following = descriptor(env, layers=6, modulation=2, group_rbs=4, group_count=2, **fields)
    await env.start_job(following)
    await env.drain()

    # The next job reads only once the aborted job's reads are all answered
    lines = set(job_lines(aborted, range(aborted.group_count)))
    answered = [cycle for cycle, address in env.monitor.reads_done if address in lines]
    first = job_reads(env, following)[0][0]
    late = job_reads(env, aborted, after=env.abort_cycle + ABORT_REACTION)
    assert not late, f"{len(late)} reads of the aborted job issued after the abort, first at cycle {late[0][0]}"
    assert first > max(answered), f"job {following.job_id} read at cycle {first}, before the answer at {max(answered)}"
    await env.check_registers(exact_first=(pk.FAULT_ABORTED, aborted.job_id, 0))
    await env.clear_faults()
    dut._log.info(
        "%s: job %d (%s ID) bit-exact, aborted job's data released at cycle %d, its first read at %d",
        point, following.job_id, "same" if reuse else "another", released, first,
    )  # fmt: skip


async def abort_flush_case(dut, point):
    env = await start(dut, read_latency=32)
    env.probe = IngestProbe(dut)

    async def body():
        for reuse in (True, False):
            await abort_flush(env, point, reuse)

    await env.run(body(), 80000)


@cocotb.test()
async def abort_flush_channel_packet(dut):
    await abort_flush_case(dut, "channel packet")


@cocotb.test()
async def abort_flush_re_packet(dut):
    await abort_flush_case(dut, "RE packet")


@cocotb.test()
async def abort_flush_between_groups(dut):
    await abort_flush_case(dut, "between groups")


# Abort with ingest held by the block


def held_input_job(env, point):
    """A job of small groups whose input ingest stops taking once the LLR writes are held."""
    rbs = 4 if point == "RE reads not issued" else 2
    count = 48 if point == "context wait" else 40
    job = descriptor(env, layers=1, modulation=0, group_rbs=rbs, group_count=count)
    env.place(job, draw_groups(env.rng, job), near_page_end=False)
    if point == "context wait":
        # Fail one channel line of every group, so that every group takes a context with no
        # REs, and the contexts run out before the RE buffer fills
        for index in range(count):
            line = job.channel_addr + index * cpe.channel_bytes(job.layers)
            for errors in (env.slave.read_errors, env.model.read_errors):
                errors.append(error_range(line, cpe.SLVERR))
    return job


def issued_beats(env, start, size):
    """Beats of the group read bursts issued so far inside [start, start + size)."""
    return sum(
        beats
        for _, identifier, address, beats in env.monitor.reads
        if identifier == 0 and start <= address < start + size
    )


def check_held_point(env, job, point, held):
    """Check that ingest held the job's input at the abort as the point needs, and describe it."""
    probe = env.probe
    first, act = env.abort_cycle, env.abort_cycle + 2
    stalls = {name: probe.stalled(name, first, act) for name in ("ch", "re")}
    shown = ", ".join(
        f"{name} beat {stall['beat']} of group {stall['group']} offered untaken from cycle {stall['first']}"
        if stall
        else f"{name} not held"
        for name, stall in stalls.items()
    )
    # The DMA reads no channel until the RE buffer can take its group's REs, nor while two
    # channels are on their way to the QRD, so a held job stops between groups with the next
    # channel not read. At a context wait the two are the group read whole and waiting for a
    # context, and the group at the normalizer.
    packets = [packet for name in ("ch", "re") for packet in probe.packets[name] if packet["job_id"] == job.job_id]
    open_packets = [packet for packet in packets if packet["end"] is None or packet["end"] > first]
    assert packets and not open_packets, f"{point}: packets of job {job.job_id} open at the abort: {open_packets}"
    group = max(packet["group"] for packet in packets) + 1
    assert group < job.group_count, f"{point}: every group of job {job.job_id} taken before the abort"
    issued = issued_beats(env, job.channel_addr + group * cpe.channel_bytes(job.layers), cpe.channel_bytes(job.layers))
    assert issued == 0, f"{point}: channel of group {group} read before the abort ({issued} beats)"
    shown += f", groups 0 to {group - 1} taken whole, channel of group {group} not read"
    if point == "context wait":
        assert held == pk.CONTEXTS, f"{point}: {held} contexts held at the abort, expected {pk.CONTEXTS}: {shown}"
        shown += f", {held} contexts held"
    return shown


async def abort_held_input(env, point):
    """Hold every write response until ingest stops taking the job's input, abort the job
    there, then run a job that reuses its ID."""
    dut = env.dut
    env.slave.hold_writes(True)
    aborted = held_input_job(env, point)
    await env.submit(aborted)

    # Wait until neither stream has moved for a while
    probe = env.probe
    quiet = lambda: probe.packets["re"] and cycle_now() - max(probe.last_taken.values()) > 400  # noqa: E731
    await wait_until(env, quiet, 40000, "ingest held")
    held = int(probe.checker.held.value)
    await env.abort(aborted.job_id, started=True)
    await env.cycles(8)
    shown = check_held_point(env, aborted, point, held)
    waits = probe.header_waits("ch", aborted.job_id) + probe.header_waits("re", aborted.job_id)
    dut._log.info(
        "%s: job %d aborted, %s, %d header beats of the job ever offered untaken",
        point, aborted.job_id, shown, len(waits),
    )  # fmt: skip

    # Let the held groups leave
    env.slave.hold_writes(False)
    await env.wait_records(1)
    counts = env.settle_abort(aborted.job_id)
    dut._log.info(ABORT_SUMMARY, aborted.job_id, *counts)
    await env.pop_available()
    late = job_reads(env, aborted, after=env.abort_cycle + ABORT_REACTION)
    assert not late, f"{len(late)} reads of the aborted job issued after the abort, first at cycle {late[0][0]}"

    # Every packet begun by the abort was sent whole, and none was begun after it
    act = env.abort_cycle + 2
    for name in ("ch", "re"):
        packets = [packet for packet in probe.packets[name] if packet["job_id"] == aborted.job_id]
        short = [packet for packet in packets if packet["start"] <= act and packet["beats"] != packet["length"] + 1]
        assert not short, f"{name} packets begun before the abort and not sent whole: {short}"
        later = [packet for packet in packets if packet["start"] > act]
        assert not later, f"{name} packets of the aborted job begun after the abort: {later}"

    # Run a job with the same ID, which must read only once the aborted job's reads are answered
    following = descriptor(env, job_id=aborted.job_id, layers=6, modulation=2, group_rbs=2, group_count=2)
    await env.start_job(following)
    await env.drain()
    lines = set(job_lines(aborted, range(aborted.group_count)))
    answered = [cycle for cycle, address in env.monitor.reads_done if address in lines]
    first = job_reads(env, following)[0][0]
    assert first > max(answered), f"job {following.job_id} read at cycle {first}, before the answer at {max(answered)}"
    fault = pk.FAULT_BUS_ERROR if point == "context wait" else pk.FAULT_ABORTED
    await env.check_registers(exact_first=(fault, aborted.job_id, 0))
    dut._log.info("%s: job %d with the same ID bit-exact, its first read at cycle %d", point, following.job_id, first)


async def abort_held_input_case(dut, point):
    env = await start(dut, read_latency=16)
    env.probe = IngestProbe(dut)
    await env.run(abort_held_input(env, point), 120000)


@cocotb.test()
async def abort_held_re_buffer_full(dut):
    await abort_held_input_case(dut, "RE buffer full")


@cocotb.test()
async def abort_held_unissued_reads(dut):
    await abort_held_input_case(dut, "RE reads not issued")


@cocotb.test()
async def abort_held_context_wait(dut):
    await abort_held_input_case(dut, "context wait")


@cocotb.test()
async def abort_drained_read_error(dut):
    # Fail a read that is in flight at the abort, so that its data is drained after it
    env = await start(dut, read_latency=128)

    async def body():
        running = descriptor(env, layers=8, modulation=1, group_rbs=4, group_count=3)
        env.place(running, draw_groups(env.rng, running), near_page_end=False)
        failing = running.re_addr + 40 * BEAT_BYTES
        for errors in (env.slave.read_errors, env.model.read_errors):
            errors.append(error_range(failing, cpe.SLVERR))
        await env.submit(running)
        covering = lambda: any(  # noqa: E731
            address <= failing < address + 16 * beats for _, identifier, address, beats in env.monitor.reads
        )
        await wait_until(env, covering, 5000, "read of the failing line")
        await env.abort(running.job_id, started=True)

        # Clear the capture of the abort before the error response arrives
        await env.write(pk.FAULT_CAPTURE, 1)
        cleared = cycle_now()
        await wait_until(env, lambda: env.monitor.read_errors, 2000, "error response")
        await env.wait_records(1)
        answered = env.monitor.read_errors[0][0]
        assert answered > cleared, f"error response at cycle {answered}, before the capture was cleared at {cleared}"
        counts = env.settle_abort(running.job_id)
        dut._log.info(ABORT_SUMMARY, running.job_id, *counts)
        following = descriptor(env, layers=3, modulation=2, group_count=2)
        await env.start_job(following)
        await env.drain()
        bus_errors = await env.read(pk.fault_count_address(pk.FAULT_BUS_ERROR))
        assert bus_errors == 1, f"FAULT_COUNT BUS_ERROR {bus_errors} after one failing drained read"
        await env.check_registers(exact_first=(pk.FAULT_BUS_ERROR, running.job_id, 0))
        dut._log.info(
            "error response at cycle %d, %d cycles after the abort, captured for job %d group 0, no group carries it",
            answered, answered - env.abort_cycle, running.job_id,
        )  # fmt: skip

    await env.run(body(), 40000)


# Write responses and completion


@cocotb.test()
async def completion_after_last_response(dut):
    env = await start(dut, busy=0.2)

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_COMPLETION)

        # Hold the response of the last status block, then abort too late
        job = descriptor(env, layers=4, modulation=1, group_count=2)
        await env.start_job(job)
        last = cpe.status_address(job, job.group_count - 1)
        env.slave.hold_writes(True, [last])
        await wait_until(env, lambda: last in env.slave.taken, 20000, "last status block")
        await env.cycles(200)
        assert int(dut.irq.value) == 0, "completion interrupt before the last status block's response"
        assert await env.read(pk.COMPLETION_LEVEL) == 0, "record pushed before the last status block's response"
        await env.write(pk.ABORT, job.job_id)
        status = pk.parse_abort_status(await env.read(pk.ABORT_STATUS))
        assert (status["done"], status["found"]) == (1, 0), f"abort with the last response held: {status}"
        released = cycle_now()
        env.slave.hold_writes(False)
        waited = await env.wait_signal(dut.irq, 1, 2000)
        assert waited is not None, "no completion interrupt after the response"
        dut._log.info("completion interrupt %d cycles after the held response was released", cycle_now() - released)
        await env.drain()

        # Fail the last LLR burst late
        job = descriptor(env, layers=3, modulation=2, group_count=2)
        groups = draw_groups(env.rng, job)
        env.place(job, groups, near_page_end=False)
        failing = cpe.status_address(job, 1) - 16
        for errors in (env.slave.write_errors, env.model.write_errors):
            errors.append((failing, failing + 16, cpe.SLVERR))
        env.slave.hold_writes(True, [failing])
        await env.submit(job)
        await wait_until(env, lambda: failing in env.slave.taken, 20000, "last LLR burst")
        await env.cycles(200)
        assert int(dut.irq.value) == 0, "completion interrupt before the failing response"
        issued = [address for _, address, _ in env.monitor.writes]
        assert cpe.status_address(job, 1) not in issued, "status block issued before the LLR burst's response"
        env.slave.hold_writes(False)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_BUS_ERROR, job.job_id, 1))
        dut._log.info("job %d completed BUS_ERROR after the late error response", job.job_id)

    await env.run(body(), 40000)


# Bus errors


def error_range(address, response):
    return (address, address + 16, response)


@cocotb.test()
async def read_errors(dut):
    env = await start(dut, busy=0.2)

    async def body():
        job = descriptor(env, layers=3, modulation=1, group_count=3)
        groups = draw_groups(env.rng, job)
        env.place(job, groups)
        ranges = [
            error_range(job.channel_addr + 16, cpe.SLVERR),
            error_range(job.re_addr + cpe.re_bytes(job.res) + 160, cpe.DECERR),
        ]
        env.slave.read_errors += ranges
        env.model.read_errors += ranges
        await env.submit(job)
        codes = [frame["group"].code for frame in env.model.frames]
        assert codes == [pk.GROUP_BUS_ERROR, pk.GROUP_BUS_ERROR, pk.GROUP_OK], f"stimulus gives {codes}"
        clean = descriptor(env, layers=8, modulation=2, group_count=2)
        await env.start_job(clean)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_BUS_ERROR, job.job_id, 0))
        dut._log.info("channel and RE read errors gave BUS_ERROR groups, job %d clean", clean.job_id)

    await env.run(body(), 30000)


@cocotb.test()
async def write_errors(dut):
    env = await start(dut, busy=0.2)

    async def body():
        job = descriptor(env, layers=5, modulation=2, group_count=3)
        groups = draw_groups(env.rng, job)
        env.place(job, groups)
        ranges = [
            error_range(cpe.group_base(job, 0) + 32, cpe.SLVERR),
            error_range(cpe.status_address(job, 1), cpe.DECERR),
        ]
        env.slave.write_errors += ranges
        env.model.write_errors += ranges
        await env.submit(job)
        clean = descriptor(env, layers=8, modulation=1, group_count=2)
        await env.start_job(clean)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_BUS_ERROR, job.job_id, 0))
        dut._log.info("LLR and status block write errors reported, job %d clean", clean.job_id)

    await env.run(body(), 30000)


@cocotb.test()
async def descriptor_read_error(dut):
    env = await start(dut, busy=0.2)

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_RING_HALT)
        await env.ring_setup(4)
        first = descriptor(env, layers=2, group_count=1)
        second = descriptor(env, layers=6, modulation=2, group_count=2)
        for job in (first, second):
            env.place(job, draw_groups(env.rng, job))
            env.ring_store(job, env.model.ring["tail"] + (job is second))
        entry = env.model.ring_entry(1) + 32
        for errors in (env.slave.read_errors, env.model.read_errors):
            errors.append(error_range(entry, cpe.SLVERR))
        await env.ring_advance(2)
        await wait_until(env, lambda: int(dut.irq.value), 5000, "RING_HALT interrupt")
        assert await env.read(pk.RING_CTRL) & cpe.RING_CTRL_HALTED, "HALTED clear after the fetch error"
        assert await env.read(pk.RING_HEAD) == 1, "RING_HEAD moved past the failing entry"
        assert await env.read(pk.IRQ_STATUS) & pk.IRQ_RING_HALT
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_RING_FETCH, 0, 1))

        # Read the same entry again once the memory answers
        env.slave.read_errors.clear()
        env.model.read_errors.clear()
        await env.write(pk.IRQ_CLEAR, pk.IRQ_RING_HALT)
        await env.write(pk.RING_CTRL, cpe.RING_CTRL_HALTED)
        env.model.clear_halted()
        await env.drain()
        await env.check_registers()
        assert await env.read(pk.RING_HEAD) == 2
        dut._log.info("ring halted at entry 1, then job %d fetched again and bit-exact", second.job_id)

    await env.run(body(), 30000)


async def measure_capture(env, name, expected, inject, errors):
    """Clear the faults, inject one, and time its capture from the error response."""
    dut = env.dut
    await env.clear_faults()
    assert await env.wait_signal(dut.irq, 0, 20) is not None, "irq stays high after the clear"
    before = len(errors)
    await inject()
    waited = await env.wait_signal(dut.irq, 1, 3 * FAULT_BOUND)
    assert waited is not None, f"{name}: no fault interrupt within {3 * FAULT_BOUND} cycles"
    assert len(errors) > before, f"{name}: interrupt before any error response"
    latency = cycle_now() - errors[before][0] if isinstance(errors[before], tuple) else cycle_now() - errors[before]
    capture = pk.parse_fault_capture(await env.read(pk.FAULT_CAPTURE))
    dut._log.info("%s: captured %s %d cycles after the error response", name, capture, latency)
    assert capture.valid and capture.key() == expected, f"{name}: FAULT_CAPTURE {capture}, expected {expected}"
    return latency


@cocotb.test()
async def fault_capture_latency(dut):
    env = await start(dut, busy=0.2)
    latencies = {}

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_FAULT)

        def job_with(errors_of, where):
            job = descriptor(env, layers=8, modulation=2, group_rbs=4, group_count=2)
            env.place(job, draw_groups(env.rng, job))
            address = where(job)
            for errors in (getattr(env.slave, errors_of), getattr(env.model, errors_of)):
                errors.append(error_range(address, cpe.SLVERR))
            return job

        reading = job_with("read_errors", lambda job: job.re_addr + cpe.re_bytes(job.res) + 64)
        latencies["BUS_ERROR read"] = await measure_capture(
            env, "BUS_ERROR read", (pk.FAULT_BUS_ERROR, reading.job_id, 1),
            lambda: env.submit(reading), env.monitor.read_errors,
        )  # fmt: skip
        await env.drain()

        writing = job_with("write_errors", lambda job: cpe.group_base(job, 0) + 16)
        latencies["BUS_ERROR write"] = await measure_capture(
            env, "BUS_ERROR write", (pk.FAULT_BUS_ERROR, writing.job_id, 0),
            lambda: env.submit(writing), env.monitor.write_errors,
        )  # fmt: skip
        await env.drain()

        await env.ring_setup(2)
        entry = descriptor(env, layers=1, modulation=0, group_count=1)
        env.place(entry, draw_groups(env.rng, entry))
        env.ring_store(entry)
        for errors in (env.slave.read_errors, env.model.read_errors):
            errors.append((env.model.ring_entry(0), env.model.ring_entry(0) + cpe.DESCRIPTOR_BYTES, cpe.DECERR))
        latencies["RING_FETCH"] = await measure_capture(
            env, "RING_FETCH", (pk.FAULT_RING_FETCH, 0, 0), env.ring_advance, env.monitor.read_errors
        )
        env.slave.read_errors.clear()
        env.model.read_errors.clear()
        await env.write(pk.RING_CTRL, cpe.RING_CTRL_HALTED)
        env.model.clear_halted()
        await env.drain()
        await env.check_registers()

        table = ", ".join(f"{name} {cycles}" for name, cycles in latencies.items())
        dut._log.info("fault capture latency in cycles: %s", table)
        worst = max(latencies, key=latencies.get)
        assert latencies[worst] <= FAULT_BOUND, f"{worst} captured after {latencies[worst]} cycles"

    await env.run(body(), 40000)


@cocotb.test()
async def fault_capture_y_overflow(dut):
    # K=16 and 4-RB groups are the slowest setting, so the overflowing sample sits in the
    # last RE of the last of six groups, far ahead of its issue to the detector
    env = await start(dut)

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_FAULT)
        job = descriptor(
            env, layers=8, modulation=2, det_mode=FORCE_KBEST, k=16, group_rbs=4, group_count=OVERFLOW_GROUPS
        )
        groups = draw_groups(env.rng, job, amplitude=256.0)
        last = job.group_count - 1
        groups[last] = overflow_last_re(job, groups[last], "cpe")
        env.place(job, groups, near_page_end=False)
        line = job.re_addr + last * cpe.re_bytes(job.res) + (job.res - 1) * cpe.NR * cpe.SAMPLE_BYTES
        env.monitor.watch_line(line)
        for _, final in group_lines(job, last).values():
            env.monitor.watch_line(final)
        await env.submit(job)
        keys = env.model.fault_keys()
        assert keys == {(pk.FAULT_INPUT_SAT, job.job_id, last)}, f"stimulus gives faults {keys}"
        flags = model_flags(env, job.job_id)[last]
        assert "Y_OVERFLOW" in flags and "INPUT_SAT" not in flags, f"group {last} flags {flags}"

        # Time the capture from the R handshake of the beat that holds the sample, and from
        # that of the last beat of the group's reads
        waited = await env.wait_signal(dut.irq, 1, 20 * FAULT_BOUND)
        assert waited is not None, f"no fault interrupt within {20 * FAULT_BOUND} cycles"
        raised = cycle_now()
        taken = env.monitor.watched[line]
        assert taken is not None, "fault interrupt before the overflowing sample was read"
        group_end = input_end(env, job, last)
        assert group_end is not None, "fault interrupt before the group's reads ended"
        capture = pk.parse_fault_capture(await env.read(pk.FAULT_CAPTURE))
        assert capture.valid and capture.key() == (pk.FAULT_INPUT_SAT, job.job_id, last), f"FAULT_CAPTURE {capture}"
        dut._log.info(
            "Y_OVERFLOW in the last RE of group %d at K=16: read at cycle %d, the group's last beat at %d, "
            "interrupt at %d, %d cycles from the sample's beat and %d from the group's last beat",
            last, taken, group_end, raised, raised - taken, raised - group_end,
        )  # fmt: skip
        await env.drain()
        await env.check_registers()
        assert raised - taken <= FAULT_BOUND, f"captured {raised - taken} cycles after the sample was read"
        assert raised - group_end <= FAULT_BOUND, f"captured {raised - group_end} cycles after the group's last beat"

    await env.run(body(), 60000)


def group_lines(job, index):
    """First and last lines of the group's channel and of its REs in memory."""
    channel = job.channel_addr + index * cpe.channel_bytes(job.layers)
    received = job.re_addr + index * cpe.re_bytes(job.res)
    return {
        "channel": (channel, channel + cpe.channel_bytes(job.layers) - BEAT_BYTES),
        "re": (received, received + cpe.re_bytes(job.res) - BEAT_BYTES),
    }


def input_end(env, job, index):
    """The R handshake of the last beat of the group's reads, channel and REs, or None
    while one of them is unread. Both last lines must be watched."""
    taken = [env.monitor.watched.get(lines[1]) for lines in group_lines(job, index).values()]
    return None if None in taken else max(taken)


async def rank_deficient_capture(env, probes, k, rbs, groups, modulation=2, position="last", layers=8, re_hold=0):
    """Run a job with one singular channel and time RANK_DEFICIENT from the R handshake of
    the last beat of the group's reads (latency) and from that of the channel's last beat
    (channel). Returns both with the split at ingest's handshakes of the group's packets,
    the QRD's input handshake and the QRD's fault. With re_hold, the memory holds back the
    group's RE data, and every read behind it, until re_hold cycles after the channel's
    last beat."""
    dut = env.dut
    ingest, qrd = probes
    ingest.clear()
    qrd.clear()
    await env.write(pk.IRQ_ENABLE, pk.IRQ_FAULT)
    job = descriptor(
        env, layers=layers, modulation=modulation, det_mode=FORCE_KBEST, k=k, group_rbs=rbs, group_count=groups
    )
    index = group_position(position, groups)

    inputs = draw_singular(env.rng, job, index, draw_groups, singular, "cpe", RANK_DRAWS)
    env.place(job, inputs, near_page_end=False)

    # Watch the first and last beats of the singular channel and the group's last RE beat
    lines = group_lines(job, index)
    first, final = lines["channel"]
    for line in (first, final, lines["re"][1]):
        env.monitor.watch_line(line)
    if re_hold:
        env.slave.gate_reads(lambda line: line == lines["re"][0])
    await env.submit(job)
    keys = env.model.fault_keys()
    assert keys == {(pk.FAULT_RANK_DEFICIENT, job.job_id, index)}, f"stimulus gives faults {keys}"
    dut._log.info(
        "job %d: K=%d, %d groups of %d RBs, modulation %d, sigma %d, group %d singular",
        job.job_id, k, groups, rbs, modulation, job.sigma, index,
    )  # fmt: skip

    # Release the RE data re_hold cycles after the channel's last beat
    if re_hold:
        channel_in = lambda: env.monitor.watched[final] is not None  # noqa: E731
        await wait_until(env, channel_in, 20 * FAULT_BOUND, "the channel's last beat")
        assert env.slave.gated_at == lines["re"][0], f"read data held at {env.slave.gated_at}, not the group's REs"
        await env.cycles(re_hold)
        env.slave.release_reads()

    # Time the capture from the R handshake of the last beat of the group's reads, and
    # from that of the channel's last beat, which completes the singular matrix
    # The wait covers the whole job at the slowest RE rate, because the group may be the last.
    limit = 20 * FAULT_BOUND + groups * job.res * 2 * RE_INTERVAL
    waited = await env.wait_signal(dut.irq, 1, limit)
    assert waited is not None, f"no fault interrupt within {limit} cycles"
    raised = cycle_now()
    taken = {line: env.monitor.watched[line] for line in (first, final)}
    assert None not in taken.values(), f"fault interrupt before the channel was read: {taken}"
    capture = pk.parse_fault_capture(await env.read(pk.FAULT_CAPTURE))
    expected = (pk.FAULT_RANK_DEFICIENT, job.job_id, index)
    assert capture.valid and capture.key() == expected, f"FAULT_CAPTURE {capture}"
    beat = taken[final]
    last = input_end(env, job, index)
    assert last is not None, "fault interrupt before the group's REs were read"

    # Split the figure at ingest's handshakes of the group's packets, the QRD input and its fault
    ends = {
        stream: next(
            packet["end"]
            for packet in ingest.packets[stream]
            if packet["job_id"] == job.job_id and packet["group"] == index
        )
        for stream in ("ch", "re")
    }  # fmt: skip
    accepted = qrd.accepted.get((job.job_id, index))
    assert accepted is not None, "fault interrupt before the QRD took the singular channel"
    decided = qrd.fault_after(accepted)
    assert decided is not None and decided <= raised, f"no QRD fault between cycles {accepted} and {raised}"

    # Find when the channel was read and how long after the group read burst before it
    reads = job_reads(env, job)
    channel_read = next(cycle for cycle, address in reads if address == first)
    before = max((cycle for cycle, _ in reads if cycle < channel_read), default=channel_read)
    figures = {
        "group": index,
        "read": beat - channel_read,
        "gap": channel_read - before,
        "ingest": ends["ch"] - beat,
        "re": ends["re"] - beat,
        "input": last - beat,
        "qrd": accepted - last,
        "rank": decided - accepted,
        "capture": raised - decided,
        "latency": raised - last,
        "channel": raised - beat,
    }
    dut._log.info(
        "RANK_DEFICIENT in group %d: channel read at cycle %d, its last beat at %d, the group's last beat at %d, "
        "interrupt at %d: %d cycles from the group's last beat, %d from the channel's. Ingest took the "
        "channel %d and the REs %d cycles after the channel's last beat, the QRD took the group %d cycles "
        "after the group's last beat, decided %d cycles later, and the interrupt followed %d cycles after that",
        index, channel_read, beat, last, raised, figures["latency"], figures["channel"], figures["ingest"],
        figures["re"], figures["qrd"], figures["rank"], figures["capture"],
    )  # fmt: skip
    await env.drain()
    await env.check_registers()
    return figures


@cocotb.test()
async def fault_capture_rank_deficient(dut):
    # K=16 and 4-RB groups again, with enough groups that the RE buffer fills before the
    # last group's singular channel is read, so that the read has to wait for RE buffer room
    env = await start(dut)

    async def body():
        probes = (IngestProbe(dut), QrdProbe(dut))
        figures = await rank_deficient_capture(env, probes, 16, 4, RANK_LATENCY_GROUPS)

        # Check that the read waited for RE buffer room, which it does only while the RE
        # buffer is close to full
        gap = figures["gap"]
        assert gap > 2 * RE_INTERVAL, f"channel read {gap} cycles after the burst before it, the RE buffer was not full"

        # Keep the channel's last beat as a start too, because a channel held behind REs
        # on its way to the QRD shows there first
        assert figures["latency"] <= FAULT_BOUND, f"captured {figures['latency']} cycles after the group's last beat"
        assert figures["channel"] <= FAULT_BOUND, f"captured {figures['channel']} cycles after the channel's last beat"

    await env.run(body(), 60000)


@cocotb.test()
async def fault_capture_rank_deficient_2rb(dut):
    # 2-RB groups at the CPE minimum, where the DMA reads a group faster than the QRD's
    # initiation interval, so that without the channel count the singular channel would
    # queue behind earlier groups
    env = await start(dut)

    async def body():
        probes = (IngestProbe(dut), QrdProbe(dut))
        figures = await rank_deficient_capture(env, probes, RANK_2RB_K, 2, RANK_2RB_GROUPS)

        # Keep the channel's last beat as a start too, because channels queued ahead of
        # the QRD show there first
        assert figures["latency"] <= FAULT_BOUND, f"captured {figures['latency']} cycles after the group's last beat"
        assert figures["channel"] <= FAULT_BOUND, f"captured {figures['channel']} cycles after the channel's last beat"

    await env.run(body(), 60000)


# Channel read hold at the RE buffer threshold


def output_beats(stream):
    """Stream beats left in the RE stream's output register: both halves of a buffer beat
    until the low half is sent."""
    if not int(stream.beat_valid.value):
        return 0
    return 1 if int(stream.half.value) else 2


class RoomProbe:
    """Cycles in which the DMA holds a group's channel read for RE buffer room alone.

    Each keeps the margin, in RE stream buffer beats, by which the room meets the compare
    without spare REs (the RE buffer's free slots, a cycle old, against the group's RE
    packet and every beat that the RE stream holds or has reserved), and the stream beats
    that neither count holds: the rest of the beat in the stream's output register, ingest's
    input buffer and the lanes of a part-written RE.
    """

    def __init__(self, dut, packet_beats):
        self.dut = dut
        self.packet_beats = packet_beats
        self.read = inside(dut, "u_top.u_dma.u_read_side.u_read")
        self.stream = inside(dut, "u_top.u_dma.u_read_side.u_read.u_re_stream")
        self.ingest = inside(dut, "u_top.u_core.u_ingest")
        self.re_room = inside(dut, "u_top.flush.re_room")
        self.held = []
        self.task = cocotb.start_soon(self._run())

    def in_flight(self):
        """Stream beats on their way into the RE buffer: output register, input buffer, lanes."""
        return output_beats(self.stream), int(self.ingest.u_re_skid.count.value), int(self.ingest.re_lane.value)

    async def _run(self):
        read = self.read
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            channel = int(read.plan_state.value) == PLAN_ISSUE and int(read.packet_first.value)
            channel = channel and not int(read.to_re.value)
            if not channel or not int(read.channel_turn.value) or int(read.channel_room.value):
                continue
            re_room = int(self.re_room.value)
            room = RE_STREAM_BEATS - int(self.stream.reserved.value)
            self.held.append(
                {
                    "cycle": cycle_now(),
                    "re_room": re_room,
                    "room": room,
                    "margin": RE_BEATS * re_room + room - RE_STREAM_BEATS - self.packet_beats,
                    "flight": self.in_flight(),
                }
            )


@cocotb.test()
async def re_room_threshold_in_flight(dut):
    # Hold every write response, so that the RE issue stops inside a first job of 4-RB
    # groups. Then size a job of 3-RB groups whose last channel waits with the RE buffer one
    # RE short of its packet once every RE before it is in. While the previous packet's
    # beats stream in, the room without the spare reaches the threshold, so a hold without
    # spare REs would read the channel and ingest would wait for room.
    env = await start(dut, read_latency=16)
    checker = inside(dut, "u_top.u_core.u_ingest.u_ingest_checker")
    stream = inside(dut, "u_top.u_dma.u_read_side.u_read.u_re_stream")

    async def settle(what):
        # Wait until ingest has written and the RE issue read no RE for ROOM_QUIET cycles
        pointers = None
        still = 0
        while still < ROOM_QUIET:
            await env.cycles(50)
            now = (int(checker.write_pointer.value), int(checker.read_pointer.value))
            still = still + 50 if now == pointers else 0
            pointers = now
        dut._log.info(
            "%s: RE buffer holds %d REs, %d read out so far, at cycle %d",
            what, int(checker.occupancy.value), pointers[1], cycle_now(),
        )  # fmt: skip
        return pointers[1]

    async def body():
        env.slave.hold_writes(True)
        first = descriptor(env, layers=4, modulation=1, group_rbs=4, group_count=ROOM_FIRST_GROUPS)
        await env.start_job(first)
        stopped = await settle(f"job {first.job_id} held at the output")
        assert stopped < first.group_count * first.res, f"the RE issue read all {stopped} REs of job {first.job_id}"

        # Size the second job from the free REs left
        free = RE_BUFFER_RES - int(checker.occupancy.value)
        res = ROOM_RBS * pk.RES_PER_RB
        groups, left = divmod(free + 1, res)
        assert left == 0 and groups >= 2, f"{free} free REs, the case needs a multiple of {res} less one"
        second = descriptor(env, layers=4, modulation=1, group_rbs=ROOM_RBS, group_count=groups)
        probe = RoomProbe(dut, res * RE_BEATS)
        await env.start_job(second)
        await settle(f"job {second.job_id} of {groups} groups held at its last channel")
        probe.task.cancel()

        # Check that no RE was read out and every RE before the last group is in
        read_pointer = int(checker.read_pointer.value)
        assert read_pointer == stopped, f"the RE issue read {read_pointer - stopped} REs while the buffer filled"
        reserved = int(stream.reserved.value)
        assert reserved == 0 and probe.in_flight() == (0, 0, 0), (
            f"RE beats still on their way: {reserved} reserved, in flight {probe.in_flight()}"
        )
        free = RE_BUFFER_RES - int(checker.occupancy.value)
        assert free == res - 1, f"{free} free REs at the hold, expected {res - 1}"
        last = second.group_count - 1
        line = second.channel_addr + last * cpe.channel_bytes(second.layers)
        read = issued_beats(env, line, cpe.channel_bytes(second.layers))
        assert read == 0, f"channel of group {last} read with {free} free REs ({read} beats)"

        # Check that the threshold was reached with beats in flight
        reached = [sample for sample in probe.held if sample["margin"] >= 0 and any(sample["flight"])]
        assert reached, (
            f"no held cycle met the compare without spare REs with beats in flight, best margin "
            f"{max((sample['margin'] for sample in probe.held), default=None)}"
        )
        sample = reached[0]
        output, held, lanes = sample["flight"]
        dut._log.info(
            "channel of group %d held by RE room alone in %d cycles that meet the compare without spare REs, "
            "first at cycle %d: %d free REs, %d free stream buffer beats, margin %d beats, in flight %d stream "
            "beats in the output register, %d in ingest's input buffer and %d lanes, with %d free REs once all is in",
            last, len(reached), sample["cycle"], sample["re_room"], sample["room"], sample["margin"],
            output, held, lanes, free,
        )  # fmt: skip
        dut._log.info(
            "over those cycles: margin at most %d beats, at most %d stream beats in flight",
            max(sample["margin"] for sample in reached), max(sum(sample["flight"]) for sample in reached),
        )  # fmt: skip

        # Let both jobs finish
        env.slave.hold_writes(False)
        await env.drain()
        await env.check_registers()

    await env.run(body(), 120000)


class RoomRuleProbe:
    """Every channel burst that the DMA issues, against a rule of RE buffer room at least as
    strict as that of the interface specification (Group input): the group's REs, the REs of
    the beats reserved in the RE stream buffer and of those left in its output register, and
    3 REs more, with the room a cycle old. The specification counts the reserved beats alone
    and leaves the output register to the 3 spare REs."""

    def __init__(self, dut, job):
        self.dut = dut
        self.job = job
        self.read = inside(dut, "u_top.u_dma.u_read_side.u_read")
        self.stream = inside(dut, "u_top.u_dma.u_read_side.u_read.u_re_stream")
        self.re_room = inside(dut, "u_top.flush.re_room")
        self.issues = []
        self.held = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        read = self.read
        stream = self.stream
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.rst_n.value) or int(read.to_re.value) or int(read.plan_state.value) != PLAN_ISSUE:
                continue
            if int(read.channel_turn.value) and not int(read.channel_room.value):
                self.held += 1
            if not int(read.issue.value):
                continue
            output = output_beats(stream)
            reserved = int(stream.reserved.value)
            pending = -(-(2 * reserved + output) // (2 * RE_BEATS))
            self.issues.append(
                {
                    "cycle": cycle_now(),
                    "re_room": int(self.re_room.value),
                    "needed": self.job.res + pending + ROOM_RULE_SPARE,
                    "reserved": reserved,
                    "output": output,
                }
            )


@cocotb.test()
async def channel_read_re_room_rule(dut):
    # K=16 and 4-RB groups, so that the RE buffer fills and channel reads wait for room
    env = await start(dut)

    async def body():
        job = descriptor(
            env, layers=8, modulation=2, det_mode=FORCE_KBEST, k=16, group_rbs=4, group_count=ROOM_RULE_GROUPS
        )
        probe = RoomRuleProbe(dut, job)
        await env.start_job(job)
        await env.drain()
        probe.task.cancel()
        await env.check_registers()

        # Check the rule at every channel burst, once some read has waited for room
        issues = probe.issues
        short = [issue for issue in issues if issue["re_room"] < issue["needed"]]
        closest = min(issues, key=lambda issue: issue["re_room"] - issue["needed"])
        dut._log.info(
            "%d channel bursts, %d cycles held for RE room, %d issued with less room than the rule asks for, "
            "closest at cycle %d with %d free REs for %d asked, %d beats reserved, %d stream beats in the "
            "output register",
            len(issues), probe.held, len(short), closest["cycle"], closest["re_room"], closest["needed"],
            closest["reserved"], closest["output"],
        )  # fmt: skip
        for issue in short[:4]:
            dut._log.info(
                "cycle %d: %d free REs, rule asks for %d, %d beats reserved and %d stream beats in the output register",
                issue["cycle"], issue["re_room"], issue["needed"], issue["reserved"], issue["output"],
            )  # fmt: skip
        assert len(issues) >= job.group_count, f"{len(issues)} channel bursts for {job.group_count} groups"
        assert probe.held > 0, "no channel read waited for RE buffer room"
        assert not short, f"{len(short)} channel bursts issued with less RE buffer room than the rule asks for"

    await env.run(body(), 80000)


@cocotb.test()
async def fault_capture_rank_deficient_worst(dut):
    # The worst point of make rank-sweep
    env = await start(dut, read_latency=RANK_WORST["latency"])

    async def body():
        probes = (IngestProbe(dut), QrdProbe(dut))
        point = {name: value for name, value in RANK_WORST.items() if name != "latency"}
        figures = await rank_deficient_capture(env, probes, **point)
        assert figures["latency"] <= FAULT_BOUND, f"captured {figures['latency']} cycles after the group's last beat"

    await env.run(body(), 60000)


@cocotb.test()
async def fault_capture_rank_deficient_slow_read(dut):
    # A point of make rank-sweep with a long read latency and 30 % of the read channel
    # cycles stalled. A 4-RB RE packet is larger than the RE stream buffer, so the rest of
    # it is read a round trip after the channel's last beat.
    env = await start(dut, read_latency=RANK_SLOW_READ_LATENCY)
    env.slave.set_busy(RANK_SLOW_READ_THROTTLE, reads_only=True)

    async def body():
        probes = (IngestProbe(dut), QrdProbe(dut))
        figures = await rank_deficient_capture(env, probes, **RANK_SLOW_READ)
        assert figures["latency"] <= FAULT_BOUND, f"captured {figures['latency']} cycles after the group's last beat"

    await env.run(body(), 120000)


@cocotb.test()
async def fault_capture_rank_deficient_re_held(dut):
    # The singular group's RE data held back by the memory far past the capture bound
    # after its channel's last beat
    env = await start(dut)

    async def body():
        probes = (IngestProbe(dut), QrdProbe(dut))
        figures = await rank_deficient_capture(env, probes, **RANK_RE_HELD, re_hold=RANK_RE_HOLD)
        assert figures["input"] >= RANK_RE_HOLD, f"REs read {figures['input']} cycles after the channel"
        assert figures["latency"] <= FAULT_BOUND, f"captured {figures['latency']} cycles after the group's last beat"

    await env.run(body(), 60000)


# Rank sweep, run by make rank-sweep and not by make test


async def restart(env):
    """Reset the block and forget every earlier job, line, request and error."""
    await env.reset()

    # Drop the errors of a failed point, then forget its traffic
    await forget_traffic(env, keep_errors=False)
    await env.load_tables()


@cocotb.test()
async def rank_sweep(dut):
    points = sweep_points(os.environ.get("PMD_RANK_POINTS", ""), RANK_SWEEP_FIELDS)
    env = await start(dut)
    probes = (IngestProbe(dut), QrdProbe(dut))
    dut._log.info(
        "rank sweep: latency from the R handshake of the last beat of the group's reads, which the bound "
        "is judged on, and channel from that of the channel's last beat"
    )

    async def measure(point):
        await restart(env)
        env.slave.read_latency = point["latency"]

        # Stall the AR and R channels at random, given in percent. The write side stays
        # ready, because it carries the LLRs, whose hold-off the capture bound exempts.
        env.slave.set_busy(point["throttle"] / 100, reads_only=True)
        arguments = {name: value for name, value in point.items() if name not in ("latency", "throttle")}
        figures = await rank_deficient_capture(env, probes, **arguments)
        assert not env.violations, f"violation: {env.violations[0]}"
        return figures

    def limit_of(point):
        interval = 2 * RE_INTERVAL if point["k"] > 8 else RE_INTERVAL
        return 4 * point["groups"] * point["rbs"] * pk.RES_PER_RB * interval + RESTART_WAIT + 20000

    columns = ("rbs", "k", "modulation", "latency", "position", "groups", "layers", "throttle")
    shown = ("group", "gap", "read", "ingest", "re", "input", "qrd", "rank", "capture", "latency", "channel")
    _, failures = await sweep(dut._log, points, columns, shown, measure, limit_of, FAULT_BOUND)
    assert not failures, f"{len(failures)} of {len(points)} points failed or missed the bound, first {failures[0]}"


# Outstanding writes and the DMA fault merge


@cocotb.test()
async def write_bursts_full(dut):
    # Hold every write response while 8-layer 64-QAM groups leave, so that their LLR
    # bursts pile up to the limit
    env = await start(dut)
    checker = inside(dut, "u_top.u_dma.u_axi_checker")

    async def body():
        env.slave.hold_writes(True)
        job = descriptor(env, layers=8, modulation=2, group_rbs=2, group_count=3)
        await env.start_job(job)
        full = lambda: len(env.monitor.writes_waiting) >= WRITE_BURSTS_MAX  # noqa: E731
        await wait_until(env, full, 40000, f"{WRITE_BURSTS_MAX} write bursts in flight")
        reached = cycle_now()

        # Stay at the limit with the responses held, seen from the ports and by the checker
        for _ in range(400):
            await FallingEdge(dut.clk)
            await ReadOnly()
            counted = int(checker.writes.value)
            assert counted == WRITE_BURSTS_MAX, f"checker counts {counted} write bursts in flight"
            assert not int(dut.m_axi_awvalid.value), "write address offered with 8 bursts in flight"
        await RisingEdge(dut.clk)
        assert env.monitor.max_writes == WRITE_BURSTS_MAX, f"at most {env.monitor.max_writes} write bursts in flight"
        dut._log.info("%d write bursts in flight from cycle %d, no ninth offered", WRITE_BURSTS_MAX, reached)

        env.slave.hold_writes(False)
        await env.drain()
        await env.check_registers()

    await env.run(body(), 60000)


async def merge_attempt(env, delay):
    """Fail the first RE beat of group 2 and the last LLR burst of group 0 and first of
    group 1, hold the answers, then send a failing descriptor read around the failing
    data beat and release the write responses delay cycles after the read data.
    Returns the job and the port cycles of the data error, the descriptor read's last
    beat and the first write error."""
    dut = env.dut
    job = descriptor(env, layers=8, modulation=2, group_rbs=2, group_count=3)
    env.place(job, draw_groups(env.rng, job), near_page_end=False)
    read_line = job.re_addr + 2 * cpe.re_bytes(job.res)
    write_lines = [cpe.status_address(job, 0) - BEAT_BYTES, cpe.group_base(job, 1)]
    for errors in (env.slave.read_errors, env.model.read_errors):
        errors.append(error_range(read_line, cpe.SLVERR))
    for errors in (env.slave.write_errors, env.model.write_errors):
        errors += [error_range(line, cpe.SLVERR) for line in write_lines]
    env.slave.gate_reads(lambda line: line == read_line)
    env.slave.hold_writes(True, write_lines[:1])
    await env.submit(job)
    waiting = lambda: env.slave.gated_at == read_line and write_lines[1] in env.slave.taken  # noqa: E731
    await wait_until(env, waiting, 40000, "held data error and write errors")

    # Read the failing ring entry again, which queues its read behind the held data
    ring_reads = len([read for read in env.monitor.reads if read[1] == READ_ID_RING])
    await env.write(pk.RING_CTRL, cpe.RING_CTRL_HALTED)
    env.model.clear_halted()
    issued = lambda: len([read for read in env.monitor.reads if read[1] == READ_ID_RING]) > ring_reads  # noqa: E731
    await wait_until(env, issued, 2000, "descriptor read")
    await env.cycles(2 * env.slave.read_latency)

    # Release the read data with the descriptor read around it, then the write responses
    monitor = env.monitor
    reads, writes = len(monitor.read_errors), len(monitor.write_errors)
    await FallingEdge(dut.clk)
    if delay >= 0:
        env.slave.release_reads(ring_around=True)
        await env.cycles(delay)
        env.slave.hold_writes(False)
    else:
        env.slave.hold_writes(False)
        await env.cycles(-delay)
        env.slave.release_reads(ring_around=True)
    beats = DESCRIPTOR_BEATS + 1
    answered = lambda: (  # noqa: E731
        len(monitor.read_errors) >= reads + beats and len(monitor.write_errors) >= writes + 2
    )
    await wait_until(env, answered, 2000, "every error answer")
    data = next(cycle for cycle, identifier in monitor.read_errors[reads:] if identifier == 0)
    ring_last = [cycle for cycle, identifier in monitor.read_errors[reads:] if identifier == READ_ID_RING][-1]
    await env.drain()
    return job, data, ring_last, monitor.write_errors[writes]


@cocotb.test()
async def fault_merge_both_sides(dut):
    # Only a RING_FETCH can wait on the read side, behind a write BUS_ERROR of lower code.
    # A data BUS_ERROR and a write BUS_ERROR meet first, so the write fault waits, and in
    # the next cycle the RING_FETCH and a second write fault arrive. The write answers
    # are moved until both queues hold a fault in one cycle.
    env = await start(dut)
    merge = inside(dut, "u_top.u_dma.u_read_side.u_fault_merge.u_dma_fault_merge_checker")
    both = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(merge.read_count.value) and int(merge.write_count.value):
                both.append(cycle_now())

    async def body():
        cocotb.start_soon(watch())

        # Halt the ring on its only entry, every beat of which fails
        await env.ring_setup(1)
        entry = descriptor(env, layers=1, modulation=0, group_count=1)
        env.place(entry, draw_groups(env.rng, entry))
        env.ring_store(entry)
        for errors in (env.slave.read_errors, env.model.read_errors):
            errors.append((env.model.ring_entry(0), env.model.ring_entry(0) + cpe.DESCRIPTOR_BYTES, cpe.DECERR))
        await env.ring_advance()
        await wait_until(env, lambda: env.monitor.read_errors, 2000, "descriptor read error")
        await env.cycles(16)
        assert await env.read(pk.RING_CTRL) & cpe.RING_CTRL_HALTED, "ring not halted by the failing entry"

        # Aim the first write error one cycle after the data error, then move it
        delay, tried = 4, {}
        for attempt in range(5):
            job, data, ring_last, write = await merge_attempt(env, delay)
            hit = [cycle for cycle in both if cycle >= data]
            tried[write - data] = hit[:2]
            dut._log.info(
                "job %d, write responses %d cycles after the read data: data error at cycle %d, descriptor read's "
                "last beat %+d, first write error %+d, both fault queues held in cycles %s",
                job.job_id, delay, data, ring_last - data, write - data, hit[:4],
            )  # fmt: skip
            assert ring_last == data + 1, f"descriptor read's last beat at cycle {ring_last}, data error at {data}"
            if hit or attempt == 4:
                break
            remaining = [offset for offset in (1, 0, 2, -1, 3) if offset not in tried]
            delay += remaining[0] - (write - data)
        assert any(tried.values()), f"the two fault queues never held a fault together, by write error offset: {tried}"
        await env.check_registers()

    await env.run(body(), 120000)


# Descriptor ring


@cocotb.test()
async def ring_wrap_size_1(dut):
    env = await start(dut, busy=0.2)

    async def body():
        await env.ring_setup(1)
        for number in range(3):
            job = descriptor(env, layers=int(env.rng.integers(1, 9)), group_count=1)
            env.place(job, draw_groups(env.rng, job))
            await env.ring_push(job)
            while await env.read(pk.RING_HEAD) != env.ring_tail:
                await env.cycles(8)
            dut._log.info("entry %d fetched, RING_HEAD %d", number, env.ring_tail)
        await env.drain()
        await env.check_registers()
        assert await env.read(pk.RING_HEAD) == env.model.ring["head"] == 1

    await env.run(body(), 30000)


@cocotb.test()
async def ring_wrap_size_256(dut):
    env = await start(dut, read_latency=4)
    size = cpe.RING_SIZE_MAX

    async def body():
        await env.ring_setup(size, enable=False)

        # Fill the ring with placeholders and two real jobs before the wrap
        real = {}
        for index in range(size):
            if index >= size - 2:
                job = descriptor(env, job_id=250 + index - (size - 2), layers=2, group_count=1)
                env.place(job, draw_groups(env.rng, job))
                real[index] = job
            else:
                job = descriptor(env, job_id=1 + index % 200, clip=0)
            env.ring_store(job, index)
        await env.ring_advance(size)
        await env.write(pk.CTRL, cpe.CTRL_RING_ENABLE)
        env.model.write_ctrl(cpe.CTRL_RING_ENABLE)

        # Refill entries 0 and 1 once they have been read, and pass the wrap
        while await env.read(pk.RING_HEAD) < 2:
            await env.pop_available()
        for index in (0, 1):
            job = descriptor(env, job_id=252 + index, layers=3, modulation=2, group_count=1)
            env.place(job, draw_groups(env.rng, job))
            env.ring_store(job, index)
            real[size + index] = job
        await env.ring_advance(2)
        await env.drain()
        head = await env.read(pk.RING_HEAD)
        assert head == env.model.ring["head"] == size + 2, f"RING_HEAD {head}"
        await env.check_registers()
        dut._log.info("%d entries fetched through the wrap, jobs %s bit-exact", size + 2, sorted(real))

    await env.run(body(), 120000)


@cocotb.test()
async def ring_tail_during_fetch(dut):
    env = await start(dut, read_latency=96)

    async def body():
        await env.ring_setup(8)
        jobs = [descriptor(env, layers=2, group_count=1) for _ in range(3)]
        for index, job in enumerate(jobs):
            env.place(job, draw_groups(env.rng, job))
            env.ring_store(job, index)
        await env.ring_advance(1)
        ring_reads = lambda: [read for read in env.monitor.reads if read[1] == READ_ID_RING]  # noqa: E731
        await wait_until(env, ring_reads, 2000, "descriptor read")
        await env.ring_advance(2)
        assert env.monitor.ring_reads_in_flight == 1, "the first descriptor read finished before RING_TAIL was written"
        await env.drain()
        await env.check_registers()
        assert await env.read(pk.RING_HEAD) == 3
        dut._log.info("RING_TAIL written during a descriptor read, all three jobs bit-exact")

    await env.run(body(), 20000)


@cocotb.test()
async def ring_tail_upper_bits(dut):
    env = await start(dut)

    async def body():
        await env.ring_setup(4)
        jobs = [descriptor(env, layers=2, group_count=1) for _ in range(2)]
        for index, job in enumerate(jobs):
            env.place(job, draw_groups(env.rng, job))
            env.ring_store(job, index)

        # Write tails with bits set above the count modulo eight
        for value, head in ((0x1F8, 0), (0x1FA, 2)):
            await env.write(pk.RING_TAIL, value)
            env.model.write_tail(value)
            env.ring_tail = value % 8
            readback = await env.read(pk.RING_TAIL)
            assert readback == value, f"RING_TAIL reads {readback:#x} after a write of {value:#x}"
            if head == 0:
                await env.cycles(400)
                assert not ring_reads(env), "a descriptor read for a tail equal to the head modulo 8"
            else:
                await env.drain()
            observed = await env.read(pk.RING_HEAD)
            assert observed == head == env.model.ring["head"], f"RING_HEAD {observed} after RING_TAIL {value:#x}"
            dut._log.info("RING_TAIL %#x left RING_HEAD at %d", value, observed)
        await env.check_registers()

    await env.run(body(), 20000)


async def ring_busy_bit(env):
    return bool(await env.read(pk.RING_CTRL) & cpe.RING_CTRL_BUSY)


async def wait_head(env, value, limit=5000):
    for _ in range(limit // 8):
        if await env.read(pk.RING_HEAD) == value:
            return
        await env.cycles(8)
    raise AssertionError(f"RING_HEAD did not reach {value} within {limit} cycles")


def ring_reads(env, after=0):
    reads = env.monitor.reads
    return [(cycle, address) for cycle, identifier, address, _ in reads if identifier == READ_ID_RING and cycle >= after]


@cocotb.test()
async def ring_busy(dut):
    env = await start(dut, read_latency=96)

    async def body():
        assert not await ring_busy_bit(env), "BUSY set after reset"
        await env.ring_setup(8)
        assert not await ring_busy_bit(env), "BUSY set with the ring enabled and empty"

        # Read RING_CTRL while a descriptor read is in flight
        job = descriptor(env, layers=2, group_count=1)
        env.place(job, draw_groups(env.rng, job))
        await env.ring_push(job)
        await wait_until(env, lambda: ring_reads(env), 2000, "descriptor read")
        assert env.monitor.ring_reads_in_flight == 1
        assert await ring_busy_bit(env), "BUSY clear with a descriptor read in flight"
        await wait_head(env, 1)
        assert not await ring_busy_bit(env), "BUSY set once the descriptor entered"
        await env.write(pk.RING_CTRL, cpe.RING_CTRL_BUSY)
        assert not await ring_busy_bit(env), "BUSY set by a write"
        await env.drain()
        dut._log.info("BUSY set during the descriptor read and clear after it")

        # Take the last slot over APB while a descriptor read is in flight
        held = [descriptor(env, layers=1, modulation=0, group_count=1) for _ in range(3)]
        for other in held:
            await env.start_job(other)
        await env.wait_records(3)
        fetched = descriptor(env, layers=3, group_count=1)
        env.place(fetched, draw_groups(env.rng, fetched))
        env.ring_store(fetched)
        env.ring_tail = (env.ring_tail + 1) % 16
        issued = len(ring_reads(env))
        await env.write(pk.RING_TAIL, env.ring_tail)
        await wait_until(env, lambda: len(ring_reads(env)) > issued, 2000, "second descriptor read")
        submitted = descriptor(env, layers=2, group_count=1)
        await env.start_job(submitted)
        env.model.write_tail(env.ring_tail)
        await wait_until(env, lambda: env.monitor.ring_reads_in_flight == 0, 2000, "descriptor data")
        await env.cycles(100)
        assert await env.read(pk.RING_HEAD) == 1, "ring descriptor entered with no free slot"
        assert await ring_busy_bit(env), "BUSY clear while a fetched descriptor waits for a slot"
        await env.drain()
        assert await env.read(pk.RING_HEAD) == 2
        assert not await ring_busy_bit(env), "BUSY set after the waiting descriptor entered"
        await env.check_registers()
        dut._log.info("BUSY set while descriptor %d waited for a slot, clear after it entered", fetched.job_id)

    await env.run(body(), 30000)


@cocotb.test()
async def ring_move(dut):
    env = await start(dut, read_latency=96)
    moved_base = (1 << 32) | 0x0090_0000

    async def fetch_one():
        job = descriptor(env, layers=2, group_count=1)
        env.place(job, draw_groups(env.rng, job))
        await env.ring_push(job)
        await wait_head(env, env.ring_tail)

    async def disable_and_wait():
        await env.write(pk.CTRL, 0)
        env.model.write_ctrl(0)
        for _ in range(200):
            if not await ring_busy_bit(env):
                return
            await env.cycles(4)
        raise AssertionError("BUSY still set 800 cycles after RING_ENABLE was cleared")

    async def enable():
        await env.write(pk.CTRL, cpe.CTRL_RING_ENABLE)
        env.model.write_ctrl(cpe.CTRL_RING_ENABLE)

    async def write_tail(value):
        env.ring_tail = value
        await env.write(pk.RING_TAIL, value)
        env.model.write_tail(value)

    async def body():
        await env.ring_setup(4)

        # Write each ring register with its own value and check that RING_HEAD clears
        writes = {
            "RING_BASE_LO": (pk.RING_BASE_LO, lambda value: env.model.write_ring_base(low=value)),
            "RING_BASE_HI": (pk.RING_BASE_HI, lambda value: env.model.write_ring_base(high=value)),
            "RING_SIZE": (pk.RING_SIZE, env.model.write_ring_size),
        }
        for name, (address, mirror) in writes.items():
            await enable()
            await fetch_one()
            await fetch_one()
            await env.drain()
            await disable_and_wait()
            value = await env.read(address)
            await env.write(address, value)
            mirror(value)
            head = await env.read(pk.RING_HEAD)
            assert head == 0 == env.model.ring["head"], f"RING_HEAD {head} after a write of {name}"
            await write_tail(0)
            dut._log.info("RING_HEAD cleared by a write of %s", name)

        # Start a descriptor read, then move the ring as firmware must
        await enable()
        job = descriptor(env, layers=4, group_count=1)
        env.place(job, draw_groups(env.rng, job))
        issued = len(ring_reads(env))
        await env.ring_push(job)
        await wait_until(env, lambda: len(ring_reads(env)) > issued, 2000, "descriptor read")
        assert env.monitor.ring_reads_in_flight == 1
        await disable_and_wait()
        assert await env.read(pk.RING_HEAD) == 1, "the descriptor read in flight did not enter"
        moved = cycle_now()
        await env.write(pk.RING_BASE_LO, moved_base & 0xFFFFFFFF)
        await env.write(pk.RING_BASE_HI, moved_base >> 32)
        await env.write(pk.RING_SIZE, 8)
        env.model.write_ring_base(low=moved_base & 0xFFFFFFFF, high=moved_base >> 32)
        env.model.write_ring_size(8)
        assert await env.read(pk.RING_HEAD) == 0, "RING_HEAD not cleared by the move"
        await write_tail(0)
        jobs = [descriptor(env, layers=layers, modulation=2, group_count=2) for layers in (8, 3, 5)]
        for index, job in enumerate(jobs):
            env.place(job, draw_groups(env.rng, job))
            env.ring_store(job, index)
        await write_tail(len(jobs))
        await enable()
        await env.drain()
        head = await env.read(pk.RING_HEAD)
        assert head == env.model.ring["head"] == len(jobs), f"RING_HEAD {head} after the moved ring"
        outside = [address for _, address in ring_reads(env, moved) if not moved_base <= address < moved_base + 8 * 64]
        assert not outside, f"descriptor reads outside the moved ring: {[hex(address) for address in outside]}"
        await env.check_registers()
        moved_jobs = [job.job_id for job in jobs]
        dut._log.info("ring moved to %#x with a read in flight, jobs %s bit-exact", moved_base, moved_jobs)

    await env.run(body(), 40000)


@cocotb.test()
async def ring_malformed_descriptor(dut):
    env = await start(dut, busy=0.2)

    async def body():
        await env.ring_setup(4)
        good = descriptor(env, layers=4, modulation=2, group_count=1)
        misaligned = descriptor(env, layers=2, group_count=1)
        after = descriptor(env, layers=7, modulation=0, group_count=2)
        twin = descriptor(env, job_id=good.job_id, layers=1, group_count=1)
        for job in (good, misaligned, after, twin):
            env.place(job, draw_groups(env.rng, job))
        misaligned.re_addr += 8
        for job in (good, misaligned, after, twin):
            await env.ring_push(job)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_DESC_FIELD, misaligned.job_id, 0))
        assert env.model.count_range(pk.FAULT_DESC_DUP_ID) == (1, 1)
        dut._log.info("misaligned and duplicate descriptors completed DESC_ERROR between clean jobs")

    await env.run(body(), 30000)


@cocotb.test()
async def submit_meets_ring(dut):
    env = await start(dut, read_latency=64)

    async def body():
        held = [descriptor(env, layers=1, modulation=0, group_count=1) for _ in range(3)]
        for job in held:
            await env.start_job(job)
        await env.wait_records(3)

        # A ring fetch starts for the last free slot, and an APB submit takes the slot
        await env.ring_setup(4)
        fetched = descriptor(env, layers=2, group_count=1)
        env.place(fetched, draw_groups(env.rng, fetched))
        env.ring_store(fetched)
        env.ring_tail = 1
        await env.write(pk.RING_TAIL, 1)
        submitted = descriptor(env, layers=3, group_count=1)
        await env.start_job(submitted)
        env.model.write_tail(1)
        ring_read = [cycle for cycle, identifier, *_ in env.monitor.reads if identifier == READ_ID_RING]
        dut._log.info("descriptor read issued at cycles %s, APB submit done at %d", ring_read, cycle_now())
        await env.cycles(300)
        assert await env.read(pk.RING_HEAD) == 0, "ring descriptor entered with no free slot"
        assert (await env.read(pk.STATUS) >> 4) & 7 == 4
        await env.drain()
        await env.check_registers()
        assert await env.read(pk.RING_HEAD) == 1
        dut._log.info("APB submit entered first, ring descriptor %d after the pop", fetched.job_id)

    await env.run(body(), 30000)


class RingProbe:
    """Ring descriptors on the submit path and completion pops, from the bound checkers.

    Each list holds the cycles, sampled at falling edges like the cycle-exact APB driver,
    in which the fetched descriptor was offered, entered, and a record was popped.
    """

    def __init__(self, dut):
        self.dut = dut
        self.ring = inside(dut, "u_top.u_dma.u_read_side.u_ring.u_dma_ring_checker")
        self.queue = inside(dut, "u_top.u_core.u_job_queue.u_job_queue_checker")
        self.offered = []
        self.entered = []
        self.pops = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.rst_n.value):
                continue
            cycle = cycle_now()
            if int(self.ring.submit_valid.value):
                self.offered.append(cycle)
                if int(self.ring.submit_accept.value):
                    self.entered.append(cycle)
            if int(self.queue.completion_pop.value):
                self.pops.append(cycle)

    def first(self, name, after):
        return next((cycle for cycle in getattr(self, name) if cycle >= after), None)


@cocotb.test()
async def ring_duplicate_popped(dut):
    # A ring descriptor carries the ID of a job whose record is popped between the
    # descriptor's fetch and its entry. It is validated at entry, so it is no duplicate.
    env = await start(dut, read_latency=8)
    probe = RingProbe(dut)
    apb = ApbCycles(dut, env.apb)
    outcomes = []

    async def fill_and_fetch():
        """Three held records, the first of them the twin's, a descriptor read of its ID
        gated in flight, and the last slot taken over APB. Returns (twin, fetched)."""
        twin, *others = [descriptor(env, layers=1, modulation=0, group_count=1) for _ in range(3)]
        for job in (twin, *others):
            await env.start_job(job)
        await env.wait_records(3)
        fetched = descriptor(env, job_id=twin.job_id, layers=2, modulation=1, group_count=2)
        env.place(fetched, draw_groups(env.rng, fetched))
        env.ring_store(fetched)
        entry = env.model.ring_entry(env.ring_tail)
        env.slave.gate_reads(lambda line: entry <= line < entry + cpe.DESCRIPTOR_BYTES)
        issued = len(ring_reads(env))
        env.ring_tail = (env.ring_tail + 1) % (2 * env.model.ring["size"])
        await env.write(pk.RING_TAIL, env.ring_tail)
        await wait_until(env, lambda: len(ring_reads(env)) > issued, 2000, "descriptor read")
        await env.start_job(descriptor(env, layers=3, group_count=1))
        env.model.write_tail(env.ring_tail)
        assert env.model.slots_in_use() == pk.SLOTS and env.model.ring["head"] != env.ring_tail
        await wait_until(env, lambda: env.slave.gated_at is not None, 2000, "gated descriptor beat")
        return twin, fetched

    async def release_at(cycle):
        while cycle_now() < cycle:
            await FallingEdge(dut.clk)
        env.slave.release_reads()

    async def pop_at(cycle, twin):
        want = env.model.pending_records()[0]
        popped, record, error = await apb.access(pk.COMPLETION, at=cycle)
        env.model.pop()
        assert not error and record == want, f"popped {pk.parse_completion(record)}, expected {want:#x}"
        assert pk.parse_completion(record).job_id == twin.job_id
        return popped

    async def body():
        await env.ring_setup(8)
        arrival = None
        for offset in (24, -3, -1, 0, 1, 2):
            twin, fetched = await fill_and_fetch()
            release = cycle_now() + 8
            cocotb.start_soon(release_at(release))
            if arrival is None:
                await wait_until(env, lambda: probe.first("offered", release) is not None, 2000, "fetched descriptor")
                arrival = probe.first("offered", release) - release
            popped = await pop_at(release + arrival + offset, twin)
            await wait_until(env, lambda: probe.first("entered", release) is not None, 2000, "ring entry")
            offered, entered = probe.first("offered", release), probe.first("entered", release)
            assert offered == release + arrival, f"descriptor offered in cycle {offered}, {release + arrival} aimed at"
            assert probe.first("pops", release) == popped, f"pop seen in cycle {probe.first('pops', release)}"
            assert entered > popped, f"descriptor entered in cycle {entered}, before the pop in cycle {popped}"
            waited = popped in probe.offered
            outcomes.append((offset, popped - offered, entered - popped, waited))
            dut._log.info(
                "job %d popped %d cycles after descriptor %d was offered, %s; the descriptor entered %d cycles later",
                twin.job_id, popped - offered, fetched.job_id,
                "while it waited for a slot" if waited else "before it arrived", entered - popped,
            )  # fmt: skip
            await env.drain()
        dut._log.info("(offset, pop after offer, entry after pop, waiting at the pop): %s", outcomes)
        assert sum(waited for *_, waited in outcomes) >= 3, f"the pop met a waiting descriptor too rarely: {outcomes}"
        assert env.model.count_range(pk.FAULT_DESC_DUP_ID) == (0, 0)
        await env.check_registers()

    await env.run(body(), 60000)


@cocotb.test()
async def halted_clear_meets_fetch_error(dut):
    # Clear HALTED at cycles around the failing descriptor read. A clear that comes
    # before the halt or with it leaves the ring halted; a later one reads the entry again.
    latency = 16
    env = await start(dut, read_latency=latency)
    outcomes = {}

    async def body():
        await env.ring_setup(1)
        env.slave.read_errors_once = True
        for offset in range(-4, 11):
            job = descriptor(env, clip=0)
            env.ring_store(job)
            entry = env.model.ring_entry(env.model.ring["head"])
            env.slave.read_errors.append(error_range(entry, cpe.SLVERR))
            env.model.read_errors.append(error_range(entry, cpe.SLVERR))
            issued = len(env.monitor.reads)
            await env.ring_advance()
            env.model.read_errors.clear()
            await wait_until(env, lambda: len(env.monitor.reads) > issued, 200, "descriptor read")
            target = env.monitor.reads[issued][0] + latency + cpe.DESCRIPTOR_BYTES // 16 + offset
            while cycle_now() < target - 2:
                await RisingEdge(dut.clk)
            await env.write(pk.RING_CTRL, cpe.RING_CTRL_HALTED)
            await env.cycles(40)
            halted = bool(await env.read(pk.RING_CTRL) & cpe.RING_CTRL_HALTED)
            outcomes[offset] = halted
            if halted:
                await env.write(pk.RING_CTRL, cpe.RING_CTRL_HALTED)
            env.model.clear_halted()
            await env.drain()
        dut._log.info("HALTED after a clear at offsets from the error response: %s", outcomes)
        flags = [outcomes[offset] for offset in sorted(outcomes)]
        assert flags == sorted(flags, reverse=True), f"outcome not monotonic in the clear's cycle: {outcomes}"
        assert flags[0] and not flags[-1], f"the sweep does not reach both outcomes: {outcomes}"
        await env.check_registers()

    await env.run(body(), 30000)


# Reset


@cocotb.test()
async def reset_mid_traffic(dut):
    env = await start(dut, busy=0.2, read_latency=64, write_latency=40)

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_COMPLETION | pk.IRQ_FAULT)
        await env.ring_setup(4)
        monitor = env.monitor
        writing = descriptor(env, layers=8, modulation=2, group_count=2)
        await env.start_job(writing)
        await wait_until(env, lambda: monitor.writes_waiting, 30000, "writes in flight")
        reading = descriptor(env, layers=8, modulation=2, group_count=6)
        await env.start_job(reading)
        both = lambda: monitor.reads_in_flight and monitor.writes_waiting  # noqa: E731
        await wait_until(env, both, 2000, "reads and writes in flight")
        await FallingEdge(dut.clk)
        reads, writes = len(monitor.reads_in_flight), len(monitor.writes_waiting)
        dut._log.info("reset with %d read and %d write bursts outstanding", reads, writes)

        # Hold an APB access through the reset and check that nothing is taken
        dut.rst_n.value = 0
        for cycle in range(6):
            dut.psel.value, dut.penable.value, dut.paddr.value, dut.pwrite.value = 1, int(cycle > 0), pk.ID, 0
            await RisingEdge(dut.clk)
            await ReadOnly()
            seen = {name: int(getattr(dut, name).value) for name in ("pready", "irq")}
            seen.update({name: monitor.value(name) for name in ("arvalid", "awvalid", "wvalid", "rready", "bready")})
            assert not any(seen.values()), f"reset cycle {cycle}: {seen}"
            await FallingEdge(dut.clk)
        env.slave.reset()
        env.model.reset()
        env.slave.written.clear()
        monitor.status_order.reset()
        env.forget_status_blocks()
        stale_before = monitor.stale_responses

        # Release reset with an APB setup phase in the first cycle
        dut.rst_n.value = 1
        dut.psel.value, dut.penable.value, dut.paddr.value, dut.pwrite.value = 1, 0, pk.ID, 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 1, "APB access started in the first cycle after reset waits"
        assert int(dut.prdata.value) == pk.ID_VALUE, f"ID reads {int(dut.prdata.value):#x}"
        ready = (monitor.value("rready"), monitor.value("bready"))
        assert ready == (1, 1), f"rready, bready {ready} in the first cycle after reset"
        await RisingEdge(dut.clk)
        dut.psel.value, dut.penable.value = 0, 0
        await FallingEdge(dut.clk)

        # Registers are back at their reset values
        for address, name in ((pk.STATUS, "STATUS"), (pk.COMPLETION_LEVEL, "COMPLETION_LEVEL"),
                              (pk.FAULT_CAPTURE, "FAULT_CAPTURE"), (pk.IRQ_STATUS, "IRQ_STATUS"),
                              (pk.CTRL, "CTRL"), (pk.RING_SIZE, "RING_SIZE"), (pk.RING_HEAD, "RING_HEAD"),
                              (pk.RING_TAIL, "RING_TAIL"), (pk.STAT_JOBS, "STAT_JOBS")):  # fmt: skip
            value = await env.read(address)
            assert value == 0, f"{name} reads {value:#x} after reset"

        # Let the responses to requests made before the reset arrive, then run a clean job
        for _ in range(400):
            if env.slave.idle():
                break
            await env.cycles(8)
        assert env.slave.idle(), "responses from before the reset still queued"
        late = monitor.stale_responses - stale_before
        dut._log.info("%d responses from before the reset taken and ignored", late)

        # Check that responses due at the reset were taken after it, as rready is low in reset
        assert late >= 1, f"no response from before the reset arrived after it, with {reads} reads in flight"
        await env.load_tables()
        job = descriptor(env, layers=5, modulation=1, group_count=2)
        await env.start_job(job)
        await env.drain()
        await env.check_registers()
        dut._log.info("job %d after reset bit-exact", job.job_id)

    await env.run(body(), 60000)


# One-cycle reset

# Resets on an even grid over the job's life, and aimed at each hazard seen in it
GATE_CHECKER = "u_top.u_core.u_kbest_gate_checker"
ONE_CYCLE_GRID = 16
ONE_CYCLE_AIMED = 4
ONE_CYCLE_HITS = 3
ONE_CYCLE_STEP_CYCLES = 12000
ONE_CYCLE_SHAPE = {"layers": 8, "modulation": 2, "k": 8, "group_rbs": cpe.MIN_RBS, "group_count": 2}
ONE_CYCLE_CLEARED = (pk.CTRL, pk.STATUS, pk.IRQ_ENABLE, pk.IRQ_STATUS, pk.COMPLETION_LEVEL, pk.FAULT_CAPTURE,
                     pk.STAT_JOBS, pk.STAT_RES, pk.RING_SIZE, pk.RING_HEAD, pk.RING_TAIL)  # fmt: skip
RESET_LOW = ("arvalid", "awvalid", "wvalid", "rready", "bready")


class HazardProbe:
    """Cycles of a job's life in which a one-cycle reset meets something in flight: group or
    descriptor read bursts (read) and write bursts (write) waiting for their data or
    response at the ports, a group taken by the R inversion for K-best and not yet given its
    parameters, with the K-best clock gate open (gate), and a reorder buffer read of the
    packer or its registered decision (drain). The last two are read from the bound
    checkers."""

    def __init__(self, env):
        self.dut = env.dut
        self.monitor = env.monitor
        self.pack = inside(env.dut, PACK_CHECKER)
        self.gate = inside(env.dut, GATE_CHECKER)
        self.events = {"read": set(), "write": set(), "gate": set(), "drain": set()}
        cocotb.start_soon(self._run())

    def clear(self):
        for cycles in self.events.values():
            cycles.clear()

    async def _run(self):
        monitor, pack, gate = self.monitor, self.pack, self.gate
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            cycle = cycle_now()
            if monitor.reads_in_flight or monitor.ring_reads_in_flight:
                self.events["read"].add(cycle)
            if monitor.writes_waiting:
                self.events["write"].add(cycle)
            if int(gate.enable.value) and int(gate.groups.value):
                self.events["gate"].add(cycle)
            if int(pack.rob_read.value) or int(pack.read_decision.value):
                self.events["drain"].add(cycle)

    def kinds_at(self, cycle):
        return [kind for kind, cycles in self.events.items() if cycle in cycles]

    def after(self, kind, start):
        return sorted(cycle - start for cycle in self.events[kind])


def reset_moments(span, hazards):
    """Cycles after the submit for the resets: an even grid from the first cycle to the
    last status block response, and a few cycles spread over each hazard's cycles."""
    grid = {1 + round(index * (span - 1) / (ONE_CYCLE_GRID - 1)) for index in range(ONE_CYCLE_GRID)}
    aimed = set()
    for cycles in hazards.values():
        assert cycles, "a hazard of the sweep is never seen in the job run whole"
        picks = min(ONE_CYCLE_AIMED, len(cycles))
        aimed.update(cycles[round(index * (len(cycles) - 1) / max(picks - 1, 1))] for index in range(picks))
    return sorted(grid | aimed)


async def submit_placed(env, job, via):
    """Put the job's buffers from the buffer base up, so that every run of one shape has the
    same bursts, submit it over APB or the ring, and return the cycle after the submit."""
    env.place(job, draw_groups(env.rng, job), near_page_end=False)
    if via == "ring":
        await env.ring_push(job)
    else:
        await env.submit(job)
    return cycle_now()


async def forget_traffic(env, keep_errors=True):
    """Settle a reset and forget every job, line and request. Errors noted before it fail
    the test, or are dropped without keep_errors."""
    # Wait for the answers to requests made before the reset, because the block cannot tell
    # them from the next job's
    for _ in range(RESTART_WAIT // 8):
        if env.slave.idle():
            break
        await env.cycles(8)
    assert env.slave.idle(), f"memory still answering {RESTART_WAIT} cycles after the reset"
    noted = (env.errors, env.violations, env.monitor.errors, env.slave.errors)
    if keep_errors:
        errors = [error for kind in noted for error in kind]
        assert not errors, f"{len(errors)} port or scoreboard errors, first: {errors[:3]}"
    for kind in noted:
        kind.clear()

    # Clear memory and every record of the ports
    for lines in (env.memory.lines, env.model.memory.lines):
        lines.clear()
    monitor = env.monitor
    for record in (monitor.reads, monitor.reads_done, monitor.writes, monitor.responses, monitor.watched):
        record.clear()
    env.slave.written.clear()
    monitor.status_order.reset()
    env.forget_status_blocks()
    env.next_address = BUFFER_BASE
    env.read_regions = []


async def reset_one_cycle(env, apb, cycle):
    """Drive rst_n low in the given cycle alone, with the setup phase of an ID read in it,
    and check the ports in that cycle and in the read's access phase, the first cycle after
    it. Returns the group read and write bursts in flight at the reset."""
    dut, monitor = env.dut, env.monitor
    seen = {}

    async def pulse():
        await FallingEdge(dut.clk)
        while cycle_now() < cycle:
            await FallingEdge(dut.clk)
        assert cycle_now() == cycle, f"reset asked for cycle {cycle} in cycle {cycle_now()}"

        # Sample the ports in the reset cycle
        dut.rst_n.value = 0
        await ReadOnly()
        seen["flight"] = len(monitor.reads_in_flight), len(monitor.writes_waiting)
        seen["reset"] = {name: int(getattr(dut, name).value) for name in ("pready", "irq")}
        seen["reset"].update({name: monitor.value(name) for name in RESET_LOW})

        # Let the memory drop the write bursts that the reset cut
        await RisingEdge(dut.clk)
        env.slave.reset()
        await FallingEdge(dut.clk)

        # Release the reset and sample the ports in the first cycle after it
        dut.rst_n.value = 1
        await ReadOnly()
        seen["after"] = monitor.value("rready"), monitor.value("bready")

    task = cocotb.start_soon(pulse())
    access, data, error = await apb.access(pk.ID, at=cycle + 1)
    await task
    env.model.reset()

    # Check the reset cycle and the read
    high = {name: value for name, value in seen["reset"].items() if value}
    assert not high, f"high in the reset cycle {cycle}: {high}"
    assert access == cycle + 1, f"ID read completed in cycle {access}, reset in cycle {cycle}"
    assert (data, error) == (pk.ID_VALUE, 0), f"ID read in the first cycle after reset gave {data:#x}, pslverr {error}"
    assert seen["after"] == (1, 1), f"rready, bready {seen['after']} in the first cycle after reset"
    return seen["flight"]


async def load_cleared(env, via):
    """Check the registers that reset clears, then load those that the jobs need."""
    for address in ONE_CYCLE_CLEARED:
        value = await env.read(address)
        assert value == 0, f"register {address:#05x} reads {value:#x} after reset"

    # Enable the completion interrupt and the ring. The tables keep their contents.
    await env.write(pk.IRQ_ENABLE, pk.IRQ_COMPLETION)
    if via == "ring":
        await env.ring_setup(4)


async def check_clean_job(env, job, via):
    """Wait for the job's record with the completion interrupt, then compare memory,
    records and registers with the model."""
    await env.wait_records(1)
    await env.cycles(2)
    assert int(env.dut.irq.value) == 1, f"irq low with the record of job {job.job_id} waiting"

    # Compare memory, records and registers
    await env.drain()
    await env.check_registers()
    if via == "ring":
        head = await env.read(pk.RING_HEAD)
        assert head == env.model.ring["head"], f"RING_HEAD {head}, expected {env.model.ring['head']}"


async def one_cycle_reset_sweep(dut, det_mode, via, hazards):
    env = await start(dut)
    probe = HazardProbe(env)
    apb = ApbCycles(env.dut, env.apb)
    shape = dict(ONE_CYCLE_SHAPE, det_mode=det_mode)
    moments_most = ONE_CYCLE_GRID + ONE_CYCLE_AIMED * len(hazards)

    async def body():
        # Run the job whole once to find its span and hazards
        await load_cleared(env, via)
        job = descriptor(env, **shape)
        probe.clear()
        start_cycle = await submit_placed(env, job, via)
        await env.wait_records(1)
        span = env.monitor.status_time(cpe.status_address(job, job.group_count - 1)) - start_cycle
        found = {kind: probe.after(kind, start_cycle) for kind in hazards}
        await check_clean_job(env, job, via)
        moments = reset_moments(span, found)
        spans = [f"{kind} in {len(cycles)} cycles from {cycles[0]} to {cycles[-1]}" for kind, cycles in found.items()]
        dut._log.info(
            "job of %d groups, last status block response %d cycles after the submit, %s; %d reset moments",
            job.group_count, span, ", ".join(spans), len(moments),
        )  # fmt: skip

        hits = dict.fromkeys(hazards, 0)
        for moment in moments:
            # Submit a fresh job and reset once in the chosen cycle
            await forget_traffic(env)
            job = descriptor(env, **shape)
            start_cycle = await submit_placed(env, job, via)
            probe.clear()
            reads, writes = await reset_one_cycle(env, apb, start_cycle + moment)
            landed = [kind for kind in probe.kinds_at(start_cycle + moment) if kind in hazards]
            for kind in landed:
                hits[kind] += 1

            # Settle the reset, then run a clean job
            await forget_traffic(env)
            await load_cleared(env, via)
            clean = descriptor(env, **shape)
            await submit_placed(env, clean, via)
            await check_clean_job(env, clean, via)
            dut._log.info(
                "reset %d cycles after the submit, %d read and %d write bursts in flight%s: job %d after it bit-exact",
                moment, reads, writes, "".join(f", {kind}" for kind in landed), clean.job_id,
            )  # fmt: skip

        # Check that the sweep met every hazard several times
        dut._log.info("resets on hazards: %s", ", ".join(f"{kind} {count}" for kind, count in hits.items()))
        short = {kind: count for kind, count in hits.items() if count < ONE_CYCLE_HITS}
        assert not short, f"resets on hazards {short}, fewer than {ONE_CYCLE_HITS}"

    await env.run(body(), (moments_most + 1) * ONE_CYCLE_STEP_CYCLES)


@cocotb.test()
async def one_cycle_reset_kbest(dut):
    await one_cycle_reset_sweep(dut, FORCE_KBEST, "ring", ("read", "gate", "drain", "write"))


@cocotb.test()
async def one_cycle_reset_lmmse(dut):
    await one_cycle_reset_sweep(dut, FORCE_LMMSE, "apb", ("read", "drain", "write"))


# Throughput


class ChannelAheadProbe:
    """Channel reads of one job against the QRD's takes of its groups, both sampled in the
    middle of each cycle. At every AR handshake of a group's first channel burst it counts
    the channels of the job read before it and not yet taken by the QRD, which the
    interface specification (Group input) keeps below two."""

    def __init__(self, dut, job):
        self.dut = dut
        self.job = job
        self.qrd = QrdProbe(dut)
        self.issue = inside(dut, "u_top.u_core.u_re_issue.u_re_issue_checker")
        self.requests = []
        self.issued = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue

            # Note group read requests and issued REs
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) and int(dut.m_axi_arid.value) == 0:
                self.requests.append((cycle_now(), int(dut.m_axi_araddr.value)))
            if int(self.issue.re_valid.value):
                self.issued.append(cycle_now())

    def check(self, log):
        self.task.cancel()
        job = self.job
        size = cpe.channel_bytes(job.layers)
        starts = {job.channel_addr + index * size: index for index in range(job.group_count)}
        read = {}
        for cycle, address in self.requests:
            if address in starts:
                read.setdefault(starts[address], cycle)
        assert len(read) == job.group_count, f"{len(read)} of {job.group_count} channel reads seen"
        taken = {group: cycle for (job_id, group), cycle in self.qrd.accepted.items() if job_id == job.job_id}
        assert len(taken) == job.group_count, f"{len(taken)} of {job.group_count} groups taken by the QRD"

        # A group taken in the cycle of a channel read still counts as ahead of it
        ahead = {
            group: [index for index in range(group) if taken[index] >= cycle] for group, cycle in read.items()
        }
        gaps = [read[index + 1] - read[index] for index in range(job.group_count - 1)]
        intervals = [later - earlier for earlier, later in zip(self.issued, self.issued[1:])]
        assert len(self.issued) == job.group_count * job.res, f"{len(self.issued)} REs issued"
        log.info(
            "channel reads %d to %d cycles apart, at most %d channels read and not taken by the QRD at a channel read, "
            "%d REs issued %d to %d cycles apart",
            min(gaps), max(gaps), max(len(groups) for groups in ahead.values()), len(self.issued), min(intervals),
            max(intervals),
        )  # fmt: skip
        for group in sorted(ahead):
            assert len(ahead[group]) < CHANNELS_AHEAD, (
                f"channel of group {group} read at cycle {read[group]} with groups {ahead[group]} read and "
                f"not yet taken by the QRD"
            )


def placement(env, job):
    """Where the job's buffers lie against the 4 KB boundaries that cut its bursts, and
    the write bursts of its first and last groups."""
    stride = cpe.group_stride(job)
    cuts = []
    for index in range(job.group_count):
        base = cpe.group_base(job, index)
        boundary = (base // PAGE + 1) * PAGE
        if boundary < base + stride:
            cuts.append(f"{index} at line {(boundary - base) // BEAT_BYTES}")

    def bursts(index):
        base = cpe.group_base(job, index)
        return "+".join(str(beats) for _, address, beats in env.monitor.writes if base <= address < base + stride)

    return (
        f"LLR buffer {job.llr_addr:#x} ({job.llr_addr % PAGE:#x} into its page), group stride {stride} bytes, "
        f"channel buffer {job.channel_addr:#x} ({job.channel_addr % PAGE:#x}), "
        f"RE buffer {job.re_addr:#x} ({job.re_addr % PAGE:#x}); 4 KB boundaries in groups "
        f"{', '.join(cuts) or 'none'}; write bursts of the first group {bursts(0)}, "
        f"of the last {bursts(job.group_count - 1)} beats"
    )


async def throughput(
    dut, det_mode, k, target, read_latency=THROUGHPUT_READ_LATENCY, channels_ahead=False, known_excess=None
):
    env = await start(dut, read_latency=read_latency)
    job = descriptor(
        env, layers=8, modulation=2, det_mode=det_mode, k=k, group_rbs=cpe.MIN_RBS, group_count=THROUGHPUT_GROUPS
    )
    probe = ChannelAheadProbe(dut, job) if channels_ahead else None

    async def body():
        first_input = cycle_now()
        await env.start_job(job)
        await env.wait_records(1)
        ends = [env.monitor.status_time(cpe.status_address(job, index)) for index in range(job.group_count)]
        assert None not in ends, "a status block response was not seen"
        span = ends[-1] - ends[0]
        steady = span / (job.res * (job.group_count - 1))
        whole = (ends[-1] - first_input) / (job.res * job.group_count)
        dut._log.info(
            "throughput, mode %d, K %d, 8 layers, 64-QAM, %d groups of %d REs, read latency %d: %.3f cycles per RE "
            "between the first and last status block responses (%d cycles), %.3f from the submit (target %.1f)",
            det_mode, k, job.group_count, job.res, read_latency, steady, span, whole, target,
        )  # fmt: skip
        dut._log.info("placement: %s", placement(env, job))
        await env.drain()
        if probe is not None:
            probe.check(dut._log)

        # Check the rate last, because a known issue mark covers this shortfall alone
        allowed = int(target) * job.res * (job.group_count - 1)
        if span > allowed:
            message = f"{steady:.3f} cycles per RE, target {target}, {span} cycles between the responses for {allowed}"
            assert known_excess is not None and span - allowed <= known_excess, f"{message}, beyond the known issue"
            raise pmd_sim.KnownShortfall(message)

    await env.run(body(), 4 * int(target) * THROUGHPUT_GROUPS * 48 + 20000)


@cocotb.test()
async def throughput_lmmse(dut):
    await throughput(dut, FORCE_LMMSE, 8, RE_INTERVAL)


@cocotb.test()
async def throughput_kbest8(dut):
    await throughput(dut, FORCE_KBEST, 8, RE_INTERVAL)


@cocotb.test()
async def throughput_kbest16(dut):
    await throughput(dut, FORCE_KBEST, 16, 2 * RE_INTERVAL)


# The interface specification (Group input) gives the RE rate for read latencies up to 128
@cocotb.test()
async def throughput_lmmse_slow_read(dut):
    await throughput(dut, FORCE_LMMSE, 8, RE_INTERVAL, THROUGHPUT_READ_LATENCY_MAX, channels_ahead=True)


@cocotb.test()
async def throughput_kbest8_slow_read(dut):
    await throughput(
        dut,
        FORCE_KBEST,
        8,
        RE_INTERVAL,
        THROUGHPUT_READ_LATENCY_MAX,
        channels_ahead=True,
        known_excess=KBEST8_SLOW_READ_EXCESS,
    )


# Short case for the netlist


@cocotb.test()
async def lmmse_then_kbest16(dut):
    """One LMMSE job over APB and one K=16 K-best job through the ring, two 2-RB groups
    each at 8 layers. It uses the ports only, so that make gate can run it on the
    synthesized netlist."""
    env = await start(dut)

    # Read the DUT through the environment, which refuses any probe in a gate-level run
    dut = env.dut

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_COMPLETION)
        await env.ring_setup(4)
        lmmse = descriptor(env, layers=8, modulation=2, det_mode=FORCE_LMMSE, group_rbs=cpe.MIN_RBS)
        kbest = descriptor(env, layers=8, modulation=1, det_mode=FORCE_KBEST, k=16, group_rbs=cpe.MIN_RBS)
        await env.start_job(lmmse)
        await env.start_job(kbest, via="ring")
        kinds = "".join("K" if frame["group"].kbest else "L" for frame in env.model.frames)
        assert kinds == "LLKK", f"model detectors {kinds}, expected LLKK"
        dut._log.info("job %d submitted over APB, job %d pushed to the ring", lmmse.job_id, kbest.job_id)

        # Check the completion interrupt with both records waiting
        await env.wait_records(2)
        await env.cycles(2)
        cause = await env.read(pk.IRQ_STATUS)
        assert cause == pk.IRQ_COMPLETION, f"IRQ_STATUS {cause:#x} with two records waiting"
        assert int(dut.irq.value) == 1, "irq low with two records waiting and COMPLETION enabled"

        # Compare memory and records, then the registers
        await env.drain()
        await env.cycles(2)
        assert int(dut.irq.value) == 0, "irq high after the last record was popped"
        head = await env.read(pk.RING_HEAD)
        assert head == env.model.ring["head"] == 1, f"RING_HEAD {head}, expected 1"
        await env.check_registers()
        dut._log.info("%d groups bit-exact in memory, detectors %s", len(env.model.frames), kinds)

    await env.run(body(), 30000)


# Test list and pytest entry


CASES = {
    "register_map": None,
    "random_qpsk": None,
    "random_16qam": None,
    "random_64qam": None,
    "singular_channel": None,
    "sigma_zero": None,
    "zero_energy_layer": None,
    "saturated_inputs": None,
    "y_overflow_groups": None,
    "identical_peds": None,
    "kbest_fast_then_slow": None,
    "both_detectors_write": None,
    "selector_full": None,
    "qrd_slots_full": None,
    "kbest_abort_k_change": None,
    "abort_queued": None,
    "abort_running_reads_outstanding": None,
    "abort_while_writing": None,
    "completion_after_last_response": None,
    "read_errors": None,
    "write_errors": None,
    "descriptor_read_error": None,
    "fault_capture_latency": None,
    "fault_capture_y_overflow": None,
    "fault_capture_rank_deficient": None,
    "fault_capture_rank_deficient_2rb": None,
    "fault_capture_rank_deficient_worst": None,
    "fault_capture_rank_deficient_slow_read": None,
    "fault_capture_rank_deficient_re_held": None,
    "re_room_threshold_in_flight": None,
    "channel_read_re_room_rule": None,
    "write_bursts_full": None,
    "fault_merge_both_sides": None,
    "abort_flush_channel_packet": None,
    "abort_flush_re_packet": None,
    "abort_flush_between_groups": None,
    "abort_drained_read_error": None,
    "abort_held_re_buffer_full": None,
    "abort_held_unissued_reads": None,
    "abort_held_context_wait": None,
    "ring_busy": None,
    "ring_move": None,
    "ring_wrap_size_1": None,
    "ring_wrap_size_256": None,
    "ring_tail_during_fetch": None,
    "ring_tail_upper_bits": None,
    "ring_malformed_descriptor": None,
    "submit_meets_ring": None,
    "ring_duplicate_popped": None,
    "halted_clear_meets_fetch_error": None,
    "reset_mid_traffic": None,
    "one_cycle_reset_kbest": None,
    "one_cycle_reset_lmmse": None,
    "throughput_lmmse": None,
    "throughput_kbest8": None,
    "throughput_kbest16": None,
    "throughput_lmmse_slow_read": None,
    "throughput_kbest8_slow_read": "8.003 cycles per RE at read latency 128, 2,881 cycles between the first "
    "and last status block responses for 2,880, with every RE issued 8 cycles after the one before",
    "lmmse_then_kbest16": None,
}


def sources():
    return [
        "rtl/pmd_cpe.f",
        *pmd_sim.checker_sources(),
        "dv/macros/pmd_macros.f",
        "dv/tests/top/pmd_top_cpe_tb.sv",
    ]


@pytest.mark.parametrize(
    "testcase",
    [
        pytest.param(name, marks=pytest.mark.known_issue(reason=reason)) if reason else name
        for name, reason in CASES.items()
    ],
)
def test_top_cpe(testcase):
    pmd_sim.run(
        toplevel="pmd_top_cpe_tb",
        sources=sources(),
        test_module="test_top_cpe",
        build_name="top_cpe",
        testcase=testcase,
    )

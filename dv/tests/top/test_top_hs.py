"""Handset top-level tests"""

import copy
import os

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiStreamFrame

import pmd_sim
from pmd_env import (
    QrdProbe,
    TopEnv,
    cycle_now,
    describe_mismatch,
    draw_job,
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
from pmd_model import fixed
from pmd_model import packets as pk

# PMD_SOAK sets the job count of each random test and lengthens the throughput jobs
SOAK_JOBS = int(os.environ.get("PMD_SOAK", "0"))
RANDOM_JOBS = SOAK_JOBS or 8
THROUGHPUT_GROUPS = 64 if SOAK_JOBS else 40
TARGET_CYCLES_PER_RE = 4.0
FAULT_BOUND = 2000
OVERFLOW_GROUPS = 8
RE_BUFFER_DEPTH = 512
RE_BUFFER_GROUPS = 14
RANK_DRAWS = 8
RANK_SWEEP_FIELDS = {
    "rbs": [1, 2, 3, 4],
    "modulation": [0, 1, 2],
    "position": ["first", "middle", "last"],
    "k": [1, 8, 9, 16],
    "groups": [48],
    "layers": [4],
    "throttle": [0],
}
RANK_WORST = {"k": 16, "rbs": 1, "groups": 48, "modulation": 2, "position": "last", "layers": 2}
RANK_RE_HELD = {"k": 16, "rbs": 4, "groups": 4, "modulation": 2, "position": "first", "layers": 4}
RANK_RE_HOLD = 3 * FAULT_BOUND
FORCE_LMMSE = fixed.DET_LMMSE
FORCE_KBEST = fixed.DET_KBEST
AUTO = fixed.DET_AUTO


async def start(dut, input_busy=0.0, output_busy=0.0, labels=None, thresholds=None):
    env = TopEnv(dut, seed_of(dut), input_busy, output_busy)
    await env.reset()
    await env.load_tables(labels=labels, thresholds=thresholds)
    return env


def descriptor(env, **fields):
    values = {"job_id": env.job_id(), "layers": 4, "modulation": 1, "det_mode": FORCE_LMMSE, "group_count": 2}
    values.update(fields)
    return pk.Descriptor(**values)


# Random jobs


async def random_jobs(dut, modulation):
    rng = np.random.default_rng(seed_of(dut) + modulation)
    bits = fixed.BITS[modulation]
    labels = {(1, code): random_labels(rng, fixed.BITS[code]) for code in range(3)}
    thresholds = {(1, code): [int(value) for value in rng.integers(0, 40, 8)] for code in range(3)}
    env = await start(dut, input_busy=0.3, output_busy=0.3, labels=labels, thresholds=thresholds)
    res_total = 0

    async def body():
        nonlocal res_total
        for number in range(RANDOM_JOBS):
            await env.free_slot()
            job = descriptor(
                env,
                layers=int(rng.integers(1, 5)),
                modulation=modulation,
                k=int(rng.choice([1, 2, 4, 8, 16, rng.integers(1, 17)])),
                det_mode=int(rng.choice([FORCE_LMMSE, AUTO, FORCE_KBEST])),
                bank=int(rng.integers(0, 2)),
                gain=int(rng.choice([256, rng.integers(32, 4096)])),
                clip=int(rng.choice([127, 31, rng.integers(1, 128)])),
                group_rbs=int(rng.integers(1, 5)),
                group_count=int(rng.integers(1, 5)),
            )
            snr = float(rng.choice([0.0, 10.0, 20.0, 30.0]))
            correlation = str(rng.choice(["uncorrelated", "moderate", "high"]))
            await env.start_job(job, snr_db=snr, correlation=correlation)
            res_total += job.res * job.group_count
            kinds = "".join("K" if frame["group"].kbest else "L" for frame in env.model.frames[-job.group_count :])
            dut._log.info(
                "job %d: id %d, %d layers, %d bits, %d x %d REs, %s at %.0f dB, mode %d, K %d, bank %d, "
                "gain %d, clip %d, detectors %s",
                number, job.job_id, job.layers, bits, job.group_count, job.res, correlation, snr,
                job.det_mode, job.k, job.bank, job.gain, job.clip, kinds,
            )  # fmt: skip
        await env.drain()
        await env.check_registers()

    await env.run(body(), 20000 + 16000 * RANDOM_JOBS)
    stats = env.model.stats
    dut._log.info(
        "%d jobs, %d REs, %d frames bit-exact, %d LMMSE and %d K-best groups",
        RANDOM_JOBS, res_total, len(env.received), stats["lmmse"], stats["kbest"],
    )  # fmt: skip


@cocotb.test()
async def random_qpsk(dut):
    await random_jobs(dut, 0)


@cocotb.test()
async def random_16qam(dut):
    await random_jobs(dut, 1)


@cocotb.test()
async def random_64qam(dut):
    await random_jobs(dut, 2)


# Robustness of single groups


async def run_corner(dut, jobs, expect_flag=None, input_busy=0.2, output_busy=0.2):
    """Run (descriptor fields, group maker) jobs, then a clean job; all bit-exact."""
    env = await start(dut, input_busy, output_busy)

    async def body():
        for fields, make in jobs:
            job = descriptor(env, **fields)
            groups = draw_job(env.rng, job, snr_db=20.0)
            groups = make(env.rng, job, groups) if make else groups
            await env.submit(job)
            env.send_job(job, groups)
            flags = model_flags(env, job.job_id)
            dut._log.info("job %d sent, model flags %s", job.job_id, flags)
            await env.free_slot()
        if expect_flag:
            flags = [frame["group"].status.flag_names() for frame in env.model.frames]
            assert any(expect_flag in group for group in flags), f"stimulus misses {expect_flag}: {flags}"
        clean = descriptor(env, modulation=2, group_count=2)
        await env.start_job(clean)
        await env.drain()
        await env.check_registers()
        dut._log.info("%d frames bit-exact, clean job %d unaffected", len(env.received), clean.job_id)

    await env.run(body(), 60000)
    return env


def singular(rng, job, groups):
    out = []
    for h_re, h_im, y_re, y_im in groups:
        h_re, h_im = h_re.copy(), h_im.copy()
        h_re[:, 1], h_im[:, 1] = h_re[:, 0], h_im[:, 0]
        if job.layers > 3:
            h_re[:, 3], h_im[:, 3] = -h_im[:, 2], h_re[:, 2]
        out.append((h_re, h_im, y_re, y_im))
    return out


@cocotb.test()
async def singular_channel(dut):
    # The first job is rescued by sigma alone; the second has sigma too small for the rank threshold
    await run_corner(
        dut,
        [
            ({"layers": 4, "modulation": 1}, singular),
            ({"layers": 2, "modulation": 2}, then(singular, tiny_sigma)),
        ],
        expect_flag="RANK_DEFICIENT",
    )


@cocotb.test()
async def sigma_zero(dut):
    await run_corner(
        dut,
        [
            ({"layers": 4, "modulation": 1}, with_sigma(0)),
            ({"layers": 2, "modulation": 0}, then(singular, with_sigma(0))),
        ],
        expect_flag="SIGMA_ZERO",
    )


@cocotb.test()
async def zero_energy_layer(dut):
    env = await run_corner(
        dut,
        [
            ({"layers": 4, "modulation": 2}, zero_layer),
            ({"layers": 2, "modulation": 1}, then(zero_layer, with_sigma(0))),
        ],
        expect_flag="ZERO_LAYER",
    )

    # Check the rule itself on what was received, not only the model
    for frame, received in zip(env.model.frames, env.received):
        job = env.model.job(frame["job_id"]).descriptor
        if "ZERO_LAYER" not in frame["group"].status.flag_names():
            continue
        llrs = np.array(pk.beats_to_llrs(received.tdata[:-1])[: job.res * job.layers * job.bits])
        layer = llrs.reshape(job.res, job.layers, job.bits)[:, job.layers - 2]
        assert not layer.any(), f"job {job.job_id}: zero layer carries non-zero LLRs"


def full_scale(rng, job, groups):
    out = []
    for h_re, h_im, y_re, y_im in groups:
        h_re, h_im, y_re, y_im = (part.copy() for part in (h_re, h_im, y_re, y_im))
        h_re[0, 0], h_im[1, 0] = 32767, -32768
        y_re[::3, 0] = 32767
        y_im[1::5, 2] = -32768
        out.append((h_re, h_im, y_re, y_im))
    return out


@cocotb.test()
async def saturated_inputs(dut):
    await run_corner(dut, [({"layers": 4, "modulation": 1}, full_scale)], expect_flag="INPUT_SAT")


def y_at_limit(rng, job, groups):
    out = []
    for h_re, h_im, y_re, y_im in groups:
        h_re, h_im = h_re // 64, h_im // 64
        y_re = np.where(rng.random(y_re.shape) < 0.5, 32767, -32767).astype(np.int64)
        y_im = np.where(rng.random(y_im.shape) < 0.5, 32766, -32768).astype(np.int64)
        out.append((h_re, h_im, y_re, y_im))
    return out


@cocotb.test()
async def y_overflow(dut):
    await run_corner(
        dut,
        [({"layers": 4, "modulation": 2}, y_at_limit), ({"layers": 1, "modulation": 0}, y_at_limit)],
        expect_flag="Y_OVERFLOW",
    )


# Packet faults


@cocotb.test()
async def malformed_resync(dut):
    env = await start(dut, input_busy=0.2, output_busy=0.2)

    async def body():
        job = descriptor(env, layers=3, modulation=2, group_rbs=2, group_count=7)
        groups = draw_job(env.rng, job)
        await env.submit(job)
        packets = [
            (pk.channel_packet(job.job_id, g, *group[:2]), pk.re_packet(job.job_id, g, *group[2:]))
            for g, group in enumerate(groups)
        ]

        # Group 1: wrong beats field on a packet of the right length
        channel, received = packets[1]
        packets[1] = (channel, [received[0] + (1 << 32)] + received[1:])

        # Group 2: two beats past the expected end
        channel, received = packets[2]
        packets[2] = (channel + [0x1234, 0x5678], received)

        # Group 3: RE packet ends three beats early
        channel, received = packets[3]
        packets[3] = (channel, received[:-3])

        # Group 4: a packet of the wrong type first, then nothing, so group 5 is ahead
        wrong_type = pk.header_word(job.job_id, 4, pk.TYPE_RE, 3)
        packets[4] = None

        for g, pair in enumerate(packets):
            if g == 4:
                env.send("ch", [wrong_type, 1, 2, 3])
                continue
            env.send("ch", pair[0])
            env.send("re", pair[1])
        codes = [frame["group"].code for frame in env.model.frames]
        assert codes == [0, 1, 1, 1, 1, 0, 0], f"stimulus gives group codes {codes}"

        clean = descriptor(env, modulation=1, group_count=3)
        await env.start_job(clean)
        await env.drain()
        await env.check_registers()
        dut._log.info("groups 1 to 4 MALFORMED as predicted, job %d clean", clean.job_id)

    await env.run(body(), 40000)


@cocotb.test()
async def stray_packet(dut):
    env = await start(dut, input_busy=0.3, output_busy=0.3)

    async def body():
        first = descriptor(env, layers=2, modulation=1, group_count=5)
        second = descriptor(env, layers=4, modulation=2, group_count=2)
        third = descriptor(env, layers=1, modulation=0, group_count=3)
        data = {}
        for job in (first, second, third):
            data[job.job_id] = draw_job(env.rng, job)
            await env.submit(job)

        stray_channel = pk.channel_packet(99, 1, *data[first.job_id][1][:2])
        stray_re = pk.re_packet(99, 1, *data[first.job_id][1][2:])
        for g, group in enumerate(data[first.job_id]):
            # Insert strays between groups 1 and 2, and let one replace group 3's channel packet
            if g == 2:
                env.send("ch", stray_channel)
                env.send("re", stray_re)
            env.send("ch", stray_channel if g == 3 else pk.channel_packet(first.job_id, g, *group[:2]))
            env.send("re", pk.re_packet(first.job_id, g, *group[2:]))
        env.send_job(second, data[second.job_id])
        env.send_job(third, data[third.job_id])

        codes = [(frame["job_id"], frame["group"].code) for frame in env.model.frames]
        dut._log.info("model group codes %s", codes)
        assert [code for _, code in codes] == [0, 0, 0, 1, 0, 0, 0, 0, 0, 0]
        await env.drain()
        await env.check_registers()

    await env.run(body(), 40000)


@cocotb.test()
async def surplus_packet(dut):
    env = await start(dut, input_busy=0.2)

    async def body():
        job = descriptor(env, layers=2, modulation=1, group_count=2)
        groups = await env.start_job(job)
        extra = groups[0]
        env.send("ch", pk.channel_packet(job.job_id, 2, *extra[:2]))
        env.send("re", pk.re_packet(job.job_id, 2, *extra[2:]))
        await env.drain()
        await env.check_registers()
        dut._log.info("job %d done with its surplus packets held at the inputs", job.job_id)

        # The next job meets the surplus packets first and drops them
        following = descriptor(env, layers=4, modulation=0, group_count=2)
        await env.start_job(following)
        await env.drain()
        await env.check_registers()
        assert env.model.count_range(pk.FAULT_PKT_STRAY) == (2, 2)

    await env.run(body(), 30000)


@cocotb.test()
async def last_job_without_groups(dut):
    env = await start(dut)

    async def body():
        job = descriptor(env, group_count=2)
        await env.start_job(job)
        empty = descriptor(env, group_count=0)
        await env.submit(empty)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_DESC_FIELD, empty.job_id, 0))
        dut._log.info("rejected job %d completed with no job behind it", empty.job_id)

    await env.run(body(), 20000)


def bad_descriptors(env):
    return [
        descriptor(env, layers=0),
        descriptor(env, modulation=3),
        descriptor(env, k=17),
        descriptor(env, det_mode=3),
        descriptor(env, clip=0),
        descriptor(env, group_rbs=5),
        descriptor(env, group_rbs=0),
        descriptor(env, k=0),
        descriptor(env, layers=5),
    ]


@cocotb.test()
async def placeholders_then_submit(dut):
    env = await start(dut)

    async def body():
        bad = bad_descriptors(env)
        for first in range(0, len(bad), 4):
            for job in bad[first : first + 4]:
                refused = await env.submit(job)
                assert not refused
            if len(bad[first : first + 4]) == 4:
                # Every slot holds a placeholder now, so a fifth submit is refused
                late = descriptor(env, layers=2, group_count=2)
                assert await env.submit(late)
                await env.wait_records(4)
                await env.pop_all()
        job = descriptor(env, layers=2, modulation=2, group_count=2)
        await env.start_job(job)
        await env.drain()
        await env.check_registers()
        status = await env.read(pk.STATUS)
        assert status & pk.STATUS_SUBMIT_OVERFLOW, "SUBMIT_OVERFLOW not set by the refused submits"

    await env.run(body(), 20000)


@cocotb.test()
async def duplicate_job_id(dut):
    env = await start(dut, input_busy=0.2)

    async def body():
        job = descriptor(env, group_count=3)
        groups = draw_job(env.rng, job)
        await env.submit(job)
        twin = descriptor(env, job_id=job.job_id, layers=2)
        await env.submit(twin)
        both = descriptor(env, job_id=job.job_id, clip=0)
        await env.submit(both)
        env.send_job(job, groups)
        await env.drain()
        await env.check_registers()
        assert env.model.count_range(pk.FAULT_DESC_DUP_ID) == (1, 1)
        assert env.model.count_range(pk.FAULT_DESC_FIELD) == (1, 1)

    await env.run(body(), 20000)


async def queued_job_removed(dut, cases):
    env = await start(dut, input_busy=0.2, output_busy=0.2)

    async def body():
        for case in cases:
            first = descriptor(env, layers=2, group_count=2)
            middle = descriptor(env, layers=3, modulation=2, group_count=2)
            last = descriptor(env, layers=4, modulation=0, group_count=2)
            data = {}
            for job in (first, middle, last):
                data[job.job_id] = draw_job(env.rng, job)
                if job is middle and case.startswith("rejected"):
                    job.clip = 0
                await env.submit(job)
            if case.startswith("aborted"):
                await env.abort(middle.job_id)
            for job in (first, middle, last):
                if job is not middle or case.endswith("sent"):
                    env.send_job(job, data[job.job_id])
            await env.drain()
            await env.check_registers()
            dut._log.info("job %d %s: jobs %d and %d bit-exact", middle.job_id, case, first.job_id, last.job_id)

    await env.run(body(), 40000)


@cocotb.test()
async def queued_job_aborted(dut):
    await queued_job_removed(dut, ("aborted, packets sent", "aborted, packets absent"))


@cocotb.test()
async def queued_job_rejected(dut):
    await queued_job_removed(dut, ("rejected, packets sent", "rejected, packets absent"))


@cocotb.test()
async def abort_running(dut):
    env = await start(dut, input_busy=0.1)

    async def body():
        env.watch_inputs()
        env.watch_ports()
        env.sink.pause = True
        running = descriptor(env, layers=4, modulation=2, group_count=6)
        await env.start_job(running)
        queued = descriptor(env, layers=2, group_count=2)
        queued_groups = draw_job(env.rng, queued)
        await env.submit(queued)
        while env.packets_in["re"] < running.group_count:
            await RisingEdge(dut.clk)

        # Let two groups out, stall again and abort
        env.sink.pause = False
        while len(env.received) < 2:
            await RisingEdge(dut.clk)
        env.sink.pause = True
        await env.cycles(20)
        groups_in = env.packets_in["re"]
        dut._log.info("%d groups in, %d out, aborting job %d", groups_in, len(env.received), running.job_id)
        await env.abort(running.job_id, started=True)
        dut._log.info("ABORT write completed in cycle %d", env.abort_cycle)
        env.set_pauses(output_busy=0.3)
        await env.wait_records(1)
        await env.cycles(16)
        whole, aborted = env.settle_abort(running.job_id)
        dut._log.info("job %d aborted: %d groups whole, %d closed ABORTED", running.job_id, whole, aborted)

        # The job behind runs as if nothing happened
        env.send_job(queued, queued_groups)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_ABORTED, running.job_id, 0))
        dut._log.info("job %d after the abort bit-exact", queued.job_id)

    await env.run(body(), 30000)


@cocotb.test()
async def abort_status_held(dut):
    """Abort while an OK status beat of the job, not its last, is offered and held."""
    env = await start(dut)

    async def body():
        env.watch_ports()
        running = descriptor(env, layers=2, modulation=1, group_count=4)
        queued = descriptor(env, layers=3, modulation=0, group_count=2)
        await env.start_job(running)
        queued_groups = draw_job(env.rng, queued)
        await env.submit(queued)

        # Hold the status beat of group 1 and abort while it waits
        offered = await env.hold_status(running.job_id, 1)
        await env.abort(running.job_id, started=True)
        act = env.abort_cycle + 2
        released = await env.release_output(at=act + 8)
        dut._log.info(
            "status beat of group 1 offered in cycle %d and held, ABORT written in cycle %d, acting in cycle %d, "
            "released in cycle %d", offered, env.abort_cycle, act, released,
        )  # fmt: skip
        assert offered < env.abort_cycle, "status beat not on offer when the ABORT write completed"
        await env.wait_records(1)
        await env.cycles(16)
        whole, aborted = env.settle_abort(running.job_id)
        statuses = [frame["group"].status for frame in env.model.frames if frame["job_id"] == running.job_id]
        assert statuses[1].code == pk.GROUP_OK, f"held status beat of group 1 left as {statuses[1]}"
        dut._log.info("held OK status beat left unchanged, %d groups whole, %d ABORTED", whole, aborted)

        env.send_job(queued, queued_groups)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_ABORTED, running.job_id, 0))

    await env.run(body(), 20000)


def stray_range(env, job_id, act, groups):
    """PKT_STRAY faults of the job's packets once the abort acted: (group indices,
    certain count). A header taken after the abort acted is STRAY. One taken before it
    may still sit in the two-beat input buffer, so it may be STRAY too."""
    certain, possible = [], []
    for stream in ("ch", "re"):
        taken = [cycle for cycle in env.ports.beats[stream] if cycle <= act]
        recent = set(taken[-2:])
        for group_index in groups:
            packet = env.ports.packet(stream, job_id, group_index)
            assert packet is not None and packet["end"] is not None, f"{stream} packet of group {group_index} not taken"
            if packet["start"] > act:
                certain.append(group_index)
            elif packet["start"] in recent:
                possible.append(group_index)
    return certain + possible, len(certain)


def read_by(ports, stream, job_id, group_index, cycle):
    packet = ports.packet(stream, job_id, group_index)
    return packet is not None and packet["end"] is not None and packet["end"] <= cycle


def check_allocations(env, job_id, act, frames):
    """Every group of the job that got a context sends exactly one status beat. After the
    abort acted, only the group in hand, read whole by then, may still get one."""
    ports = env.ports
    allocations = [(cycle, group) for cycle, job, group in ports.allocations if job == job_id]
    late = [group for cycle, group in allocations if cycle > act]
    full = ports.hit_cycles("abort_contexts_full")
    env.dut._log.info(
        "job %d: contexts allocated in cycles %s, %d after the abort acted, contexts full at the abort: %s",
        job_id, [cycle for cycle, _ in allocations][-3:], len(late), bool(full),
    )  # fmt: skip
    assert len(allocations) == frames, f"job {job_id}: {len(allocations)} contexts allocated, {frames} status beats"
    assert len(late) <= 1, f"job {job_id}: groups {late} got a context after the abort"
    for group in late:
        assert read_by(ports, "ch", job_id, group, act) and read_by(ports, "re", job_id, group, act), (
            f"job {job_id}: group {group} got a context after the abort but was not read whole by then"
        )


async def abort_partial(env, point):
    """Abort a job whose input ingest has partly read, at one point of its input."""
    dut = env.dut
    ports = env.ports
    running = descriptor(env, layers=4, modulation=1, group_rbs=1, group_count=4)
    following = descriptor(env, layers=2, modulation=2, group_count=2)
    running_groups = draw_job(env.rng, running)
    following_groups = draw_job(env.rng, following)
    await env.submit(running)
    await env.submit(following)
    job_id = running.job_id

    # Place the abort
    if point == "between groups":
        for index in (0, 1):
            env.send_group(job_id, index, running_groups[index])
        while any(ports.packet(name, job_id, 1) is None or ports.packet(name, job_id, 1)["end"] is None
                  for name in ("ch", "re")):  # fmt: skip
            await FallingEdge(dut.clk)
        await env.cycles(40)
        await env.abort(job_id, started=True)
        for index in (2, 3):
            env.send_group(job_id, index, running_groups[index])
        sent_before = [0, 1]
    else:
        stream = "ch" if point == "channel packet" else "re"
        env.send_job(running, running_groups)
        while ports.packet(stream, job_id, 2) is None:
            await FallingEdge(dut.clk)
        await env.abort(job_id, started=True, at=ports.packet(stream, job_id, 2)["start"] + 4)
        sent_before = list(range(running.group_count))
    act = env.abort_cycle + 2
    env.send_job(following, following_groups)

    # Show where the abort acted
    await env.wait_records(1)
    while not all(read_by(ports, name, job_id, index, cycle_now()) for name in ("ch", "re") for index in sent_before):
        await FallingEdge(dut.clk)
    spans = {
        name: [(ports.packet(name, job_id, index)["start"], ports.packet(name, job_id, index)["end"]) for index in sent_before]
        for name in ("ch", "re")
    }
    dut._log.info("%s: ABORT written in cycle %d, acting in cycle %d, packets of job %d by group %s",
                  point, env.abort_cycle, act, job_id, spans)  # fmt: skip
    inside = {
        name: [index for index, (first, last) in zip(sent_before, spans[name]) if first < act < last] for name in spans
    }
    if point == "channel packet":
        assert inside["ch"] == [2], f"abort acted in cycle {act}, not inside channel packet 2: {spans['ch']}"
    elif point == "RE packet":
        assert inside["re"] == [2], f"abort acted in cycle {act}, not inside RE packet 2: {spans['re']}"
    else:
        assert not inside["ch"] and not inside["re"], f"abort acted in cycle {act} inside a packet: {spans}"

    # Check the job's frames against the allowed outcomes
    await env.cycles(16)
    read = sum(read_by(ports, "ch", job_id, index, act) and read_by(ports, "re", job_id, index, act) for index in sent_before)
    whole, aborted = env.settle_abort(job_id, most=read)
    check_allocations(env, job_id, act, whole + aborted)
    groups, certain = stray_range(env, job_id, act, sent_before)
    env.model.stray_faults(job_id, groups, certain)
    dut._log.info(
        "%s: %d groups read, %d whole, %d ABORTED, PKT_STRAY from groups %s (%d certain)",
        point, read, whole, aborted, groups, certain,
    )  # fmt: skip

    # The job behind runs as if nothing happened
    await env.drain()
    await env.check_registers(exact_first=(pk.FAULT_ABORTED, job_id, 0))
    await env.clear_faults()
    dut._log.info("%s: job %d after the abort bit-exact", point, following.job_id)


@cocotb.test()
async def abort_partial_input(dut):
    env = await start(dut)

    async def body():
        env.watch_ports()
        for point in ("channel packet", "RE packet", "between groups"):
            await abort_partial(env, point)

    await env.run(body(), 40000)


@cocotb.test()
async def abort_context_wait(dut):
    """Abort while every context is held and a read group waits for one."""
    env = await start(dut)

    async def body():
        ports = env.watch_ports()
        running = descriptor(env, layers=1, modulation=0, group_rbs=1, group_count=40)
        following = descriptor(env, layers=2, modulation=1, group_count=2)
        env.hold_output()
        await env.start_job(running)
        following_groups = draw_job(env.rng, following)
        await env.submit(following)
        job_id = running.job_id

        # Wait until the input stalls
        quiet, seen = 0, 0
        while quiet < 200:
            await FallingEdge(dut.clk)
            taken = len(ports.beats["ch"]) + len(ports.beats["re"])
            quiet = 0 if taken != seen else quiet + 1
            seen = taken
        allocated = len([group for _, job, group in ports.allocations if job == job_id])
        waiting = ports.packet("ch", job_id, allocated)
        dut._log.info(
            "input stalled: %d contexts held, %d of job %d allocated, channel packet of group %d %s",
            ports.contexts_held(), allocated, job_id, allocated,
            "taken whole" if waiting and waiting["end"] is not None else "not taken whole",
        )  # fmt: skip
        assert ports.contexts_held() == pk.CONTEXTS, f"input stalled with {ports.contexts_held()} contexts held"
        assert waiting is not None and waiting["end"] is not None, f"no group waits for a context after {allocated}"

        # Abort, then let the output go
        await env.abort(job_id, started=True)
        act = env.abort_cycle + 2
        await env.release_output(at=act + 20)
        full = ports.hit_cycles("abort_contexts_full")
        dut._log.info("ABORT written in cycle %d, contexts full when ingest aborted in cycles %s", env.abort_cycle, full)
        assert full, "the abort did not reach ingest while every context was held"
        await env.wait_records(1)
        await env.cycles(16)

        # Check the frames, then the job behind
        sent = list(range(running.group_count))
        read = sum(read_by(ports, "ch", job_id, index, act) and read_by(ports, "re", job_id, index, act) for index in sent)
        whole, aborted = env.settle_abort(job_id, most=read)
        check_allocations(env, job_id, act, whole + aborted)
        env.send_job(following, following_groups)
        while not all(read_by(ports, name, job_id, index, cycle_now()) for name in ("ch", "re") for index in sent):
            await FallingEdge(dut.clk)
        groups, certain = stray_range(env, job_id, act, sent)
        env.model.stray_faults(job_id, groups, certain)
        dut._log.info("%d groups read, %d whole, %d ABORTED, %d packets STRAY", read, whole, aborted, len(groups))
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_ABORTED, job_id, 0))

    await env.run(body(), 40000)


@cocotb.test()
async def abort_all_then_clean(dut):
    # Abort a running K-best job and the job behind it, then change K
    env = await start(dut, input_busy=0.1)

    async def body():
        env.watch_inputs()
        env.watch_ports()
        env.sink.pause = True
        running = descriptor(env, modulation=2, det_mode=FORCE_KBEST, k=16, group_count=5)
        await env.start_job(running)
        queued = descriptor(env, layers=2, det_mode=FORCE_KBEST, k=8, group_count=3)
        await env.submit(queued)
        while env.packets_in["re"] < running.group_count:
            await RisingEdge(dut.clk)

        # Let one group out and stall
        env.sink.pause = False
        while len(env.received) < 1:
            await RisingEdge(dut.clk)
        env.sink.pause = True
        await env.cycles(10)
        # Ingest has already started the job behind, which has no packet yet
        dut._log.info("aborting waiting job %d and running job %d", queued.job_id, running.job_id)
        await env.abort(queued.job_id, started=True)
        await env.abort(running.job_id, started=True)
        env.set_pauses(output_busy=0.3)
        await env.wait_records(2)
        await env.cycles(16)
        whole, aborted = env.settle_abort(running.job_id)
        dut._log.info("job %d aborted: %d groups whole, %d closed ABORTED", running.job_id, whole, aborted)

        # A clean job with another K runs as if nothing happened
        clean = descriptor(env, modulation=1, det_mode=FORCE_KBEST, k=4, group_count=3)
        await env.start_job(clean)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_ABORTED, queued.job_id, 0))
        dut._log.info("job %d after both aborts bit-exact", clean.job_id)

    await env.run(body(), 40000)


@cocotb.test()
async def abort_started_idle(dut):
    # Ingest has started the job, but none of its packets has arrived
    env = await start(dut)

    async def body():
        first = descriptor(env, group_count=2)
        await env.start_job(first)
        await env.drain()
        idle = descriptor(env, layers=2, group_count=3)
        await env.submit(idle)
        await env.cycles(20)
        await env.abort(idle.job_id, started=True)
        clean = descriptor(env, layers=3, modulation=2, group_count=2)
        await env.start_job(clean)
        await env.drain()
        await env.check_registers()
        dut._log.info("job %d aborted with nothing read, job %d bit-exact", idle.job_id, clean.job_id)

    await env.run(body(), 20000)


@cocotb.test()
async def aborted_id_reused_packet_queued(dut):
    # A late packet of an aborted job waits at the input and is matched to the job that reuses its ID
    env = await start(dut)

    async def body():
        aborted = descriptor(env, layers=2, group_count=2)
        await env.submit(aborted)
        await env.cycles(20)
        await env.abort(aborted.job_id, started=True)
        await env.wait_records(1)

        # Send group 1 of the aborted job after its input has ended
        late = draw_job(env.rng, aborted)
        env.send_group(aborted.job_id, 1, late[1])
        await env.cycles(100)
        await FallingEdge(dut.clk)
        waiting = [name for name in ("ch", "re") if int(getattr(dut, f"{name}_tvalid").value)]
        held = [name for name in ("ch", "re") if not int(getattr(dut, f"{name}_tready").value)]
        assert waiting == held == ["ch", "re"], f"late packets not held at the input: valid {waiting}, held {held}"
        dut._log.info("group 1 of aborted job %d held at both inputs with no job started", aborted.job_id)

        # Reuse the ID once the record is popped, then start a job with a new ID
        await env.pop_available()
        reuse = descriptor(env, job_id=aborted.job_id, layers=2, group_count=2)
        groups = draw_job(env.rng, reuse)
        await env.submit(reuse)
        env.send_job(reuse, groups)
        clean = descriptor(env, layers=3, modulation=2, group_count=1)
        await env.start_job(clean)
        reused = [frame["group"].code for frame in env.model.frames if frame["job_id"] == reuse.job_id]
        assert reused == [pk.GROUP_MALFORMED, pk.GROUP_OK], f"model codes of the reusing job: {reused}"
        assert env.model.count_range(pk.FAULT_PKT_STRAY) == (4, 4)
        await env.drain()
        await env.check_registers()
        dut._log.info(
            "job %d reused the ID: group 0 MALFORMED, group 1 detected from the aborted job's late packets, "
            "its own four packets STRAY at job %d, all as the model predicts",
            reuse.job_id, clean.job_id,
        )  # fmt: skip

    await env.run(body(), 30000)


# Requests that meet


def hit_at(env, name, cycle):
    """Fail unless the checker saw the collision in exactly the aimed cycle."""
    cycles = env.ports.hit_cycles(name)
    env.dut._log.info("%s: aimed at cycle %d, checker saw it in cycles %s", name, cycle, cycles)
    assert cycle in cycles, f"{name} not hit in cycle {cycle}, seen in cycles {cycles}"


async def wait_event(env, events, after, what, limit=5000):
    """First cycle at or after after among the event cycles that events() lists."""
    for _ in range(limit):
        found = [cycle for cycle in events() if cycle >= after]
        if found:
            return found[0]
        await FallingEdge(env.dut.clk)
    raise AssertionError(f"no {what} within {limit} cycles of cycle {after}")


async def stage(env, job):
    """Write staging words 0 to 3 of a descriptor. Returns the image."""
    image = job.words()
    for index in range(4):
        await env.write(pk.JOB_WORD + 4 * index, image[index])
    return image


@cocotb.test()
async def meet_completion_push_pop(dut):
    env = await start(dut)

    async def body():
        ports = env.watch_ports()

        async def held_job():
            job = descriptor(env, layers=2, group_count=1)
            await env.start_job(job)
            await env.hold_status(job.job_id, 0)
            return job

        # Measure the push after the last status beat handshake
        await held_job()
        released = await env.release_output()
        delay = await wait_event(env, lambda: ports.pushes, released, "completion push") - released
        dut._log.info("record pushed %d cycles after the last status beat handshake", delay)

        # Pop the first record in the cycle the second is pushed
        await held_job()
        release = cycle_now() + 4
        cocotb.start_soon(env.release_output(at=release))
        cycle, record, _ = await env.apb_cycles.access(pk.COMPLETION, at=release + delay)
        want = env.model.pop()
        assert record == want, f"completion {pk.parse_completion(record)}, expected {pk.parse_completion(want)}"
        hit_at(env, "push_pop", cycle)
        level = await env.read(pk.COMPLETION_LEVEL)
        assert level == 1, f"COMPLETION_LEVEL {level} after a push and a pop in one cycle"
        await env.pop_available()

        # Read the empty FIFO in the cycle a record is pushed
        await held_job()
        release = cycle_now() + 4
        cocotb.start_soon(env.release_output(at=release))
        cycle, record, _ = await env.apb_cycles.access(pk.COMPLETION, at=release + delay)
        assert record == 0, f"read of the empty FIFO returned {pk.parse_completion(record)}"
        hit_at(env, "push_empty_read", cycle)
        level = await env.read(pk.COMPLETION_LEVEL)
        assert level == 1, f"COMPLETION_LEVEL {level} after a push during a read of the empty FIFO"
        await env.drain()
        await env.check_registers()
        dut._log.info("both collisions hit, every record returned once and in order")

    await env.run(body(), 20000)


async def table_race(env, kind):
    """Write a table entry in the cycle a lone group reads it, and accept the LLRs of the old
    or the new table only."""
    dut = env.dut
    ports = env.ports
    if kind == "threshold":
        fields = {"layers": 4, "modulation": 1, "det_mode": AUTO, "bank": 0, "k": 8}
        events = ports.selects
    else:
        fields = {"layers": 4, "modulation": 1, "det_mode": FORCE_LMMSE, "bank": 1}
        events = ports.params

    # Measure the read after the end of the channel packet
    probe = descriptor(env, group_count=1, **fields)
    await env.start_job(probe)
    await env.drain()
    end = ports.packet("ch", probe.job_id, 0)["end"]
    delay = [cycle for cycle in events if cycle > end][0] - end
    dut._log.info("%s read %d cycles after the channel packet's last beat", kind, delay)

    # Prepare the group and the new table word
    job = descriptor(env, group_count=1, **fields)
    group = draw_job(env.rng, job)[0]
    bank, modulation = job.bank, job.modulation
    if kind == "threshold":
        norm = fixed.normalize(group[0], group[1], job.sigma, modulation)
        decomposition = fixed.qrd(norm["hc_re"], norm["hc_im"], norm["sigma_e"], job.layers, pk.NR)
        choice = fixed.select(np.diagonal(decomposition["r_re"]), norm["sigma_e"], modulation, AUTO,
                              np.array(env.model.thresholds[(bank, modulation)]))  # fmt: skip
        row = list(env.model.thresholds[(bank, modulation)])
        word = int(choice["bucket"]) // 4
        row[4 * word : 4 * word + 4] = [0] * 4
        address = pk.threshold_address(bank, modulation) + 4 * word
        value = pk.threshold_words(row)[word]
    else:
        axis_word, map_word = env.model.labels[(bank, modulation)]
        axis_label, bit_map = fixed.unpack_labels(axis_word, map_word, modulation)
        axis_word, map_word = pk.label_words(axis_label, bit_map[::-1])
        address, value = pk.label_address(bank, modulation) + 4, map_word

    # Predict the group with either table
    await env.submit(job)
    other = copy.deepcopy(env.model)
    if kind == "threshold":
        other.write_threshold(bank, modulation, row)
    else:
        other.write_labels(bank, modulation, axis_word, map_word)
    channel = pk.channel_packet(job.job_id, 0, *group[:2])
    received = pk.re_packet(job.job_id, 0, *group[2:])
    for model in (env.model, other):
        model.send("ch", channel)
        model.send("re", received)
    env.sources["ch"].send_nowait(AxiStreamFrame(channel))
    env.sources["re"].send_nowait(AxiStreamFrame(received))
    index = len(env.model.frames) - 1
    old, new = env.model.frames[index], other.frames[index]
    assert old["beats"] != new["beats"], f"{kind}: old and new tables give the same LLRs"
    old["settled"] = False

    # Write the table in the cycle the group reads it
    def channel_end():
        packet = ports.packet("ch", job.job_id, 0)
        return [packet["end"]] if packet and packet["end"] is not None else []

    end = await wait_event(env, channel_end, 0, "channel packet")
    cycle, _, error = await env.apb_cycles.access(address, value, at=end + delay)
    assert not error
    hit_at(env, f"{kind}_write", cycle)

    # Accept exactly the old or the new table's frame
    while len(env.received) <= index:
        await FallingEdge(dut.clk)
    received_frame = env.received[index]
    seen = list(zip(received_frame.tdata, received_frame.tuser, [0] * (len(received_frame.tdata) - 1) + [1]))
    if seen == new["beats"]:
        env.model = other
        used = "new"
    else:
        assert seen == old["beats"], f"{kind} race: " + describe_mismatch(seen, old["beats"]) + ", and not the new table's"
        old["settled"] = True
        if kind == "threshold":
            env.model.write_threshold(bank, modulation, row)
        else:
            env.model.write_labels(bank, modulation, axis_word, map_word)
        used = "old"
    await env.drain()
    await env.check_registers()
    dut._log.info("%s written in the cycle of the read: the group used the %s table", kind, used)


@cocotb.test()
async def meet_table_write(dut):
    env = await start(dut)

    async def body():
        env.watch_ports()
        await table_race(env, "threshold")
        await table_race(env, "label")

    await env.run(body(), 20000)


async def stray_at(env, cycle):
    """Send a stray channel packet that the paused source presents after cycle."""
    env.sources["ch"].pause = True
    env.send("ch", pk.channel_packet(99, 7, np.ones((pk.NR, 2), dtype=np.int64), np.zeros((pk.NR, 2), dtype=np.int64)))
    await env.release_input("ch", cycle)


async def stray_delay(env):
    """Cycles from the release of a stray packet to its fault at the ingest fault port."""
    release = cycle_now() + 4
    await stray_at(env, release)
    fault = await wait_event(env, lambda: [cycle for cycle, bits in env.ports.faults if bits & 2], release, "PKT_STRAY")
    env.dut._log.info("PKT_STRAY raised %d cycles after the stray packet was released", fault - release)
    return fault - release


async def start_holder(env):
    """Submit a job that ingest starts and that gets no packet until the end."""
    holder = descriptor(env, layers=2, group_count=1)
    groups = draw_job(env.rng, holder)
    await env.submit(holder)
    return holder, groups


@cocotb.test()
async def meet_irq_cause(dut):
    env = await start(dut)

    async def body():
        env.watch_ports()
        await env.write(pk.IRQ_ENABLE, pk.IRQ_FAULT)
        holder, groups = await start_holder(env)
        delay = await stray_delay(env)
        await env.write(pk.IRQ_CLEAR, pk.IRQ_FAULT)
        assert not await env.read(pk.IRQ_STATUS) & pk.IRQ_FAULT, "IRQ_CLEAR alone leaves the FAULT cause set"

        # Clear the FAULT cause in the cycle a fault sets it
        release = cycle_now() + 4
        cocotb.start_soon(stray_at(env, release))
        cycle, _, _ = await env.apb_cycles.access(pk.IRQ_CLEAR, pk.IRQ_FAULT, at=release + delay)
        hit_at(env, "cause_clear", cycle)
        status = await env.read(pk.IRQ_STATUS)
        assert status & pk.IRQ_FAULT, f"IRQ_STATUS {status:#x}: FAULT cleared by a clear in the cycle it was set"
        await env.cycles(2)
        assert int(dut.irq.value) == 1, "irq low with the FAULT cause set and enabled"

        env.send_job(holder, groups)
        await env.drain()
        await env.check_registers()

    await env.run(body(), 20000)


@cocotb.test()
async def meet_fault_counter(dut):
    env = await start(dut)

    async def body():
        env.watch_ports()
        holder, groups = await start_holder(env)
        delay = await stray_delay(env)
        address = pk.fault_count_address(pk.FAULT_PKT_STRAY)

        # Write the counter a cycle before, in and a cycle after the increment
        for offset, expected in ((-1, 1), (0, 0), (1, 0)):
            await env.write(address, 0)
            release = cycle_now() + 4
            cocotb.start_soon(stray_at(env, release))
            cycle, _, _ = await env.apb_cycles.access(address, 0, at=release + delay + offset)
            await env.cycles(4)
            count = await env.read(address)
            dut._log.info("FAULT_COUNT PKT_STRAY written %+d cycles from the fault: reads %d", offset, count)
            if offset == 0:
                hit_at(env, "count_write", cycle)
            assert count == expected, f"counter written {offset:+d} cycles from its increment reads {count}, expected {expected}"
            env.model.set_count(pk.FAULT_PKT_STRAY, count)

        env.send_job(holder, groups)
        await env.drain()
        await env.check_registers()

    await env.run(body(), 20000)


@cocotb.test()
async def meet_two_faults(dut):
    env = await start(dut)

    async def body():
        ports = env.watch_ports()
        holder, groups = await start_holder(env)
        stray = await stray_delay(env)

        # Measure the DESC_FIELD fault after the submit
        bad = descriptor(env, clip=0)
        image = await stage(env, bad)
        cycle, _, _ = await env.apb_cycles.access(pk.JOB_SUBMIT, 1)
        env.model.submit(image)
        submit = await wait_event(env, lambda: [fault for fault, bits in ports.faults if bits & 1], cycle, "DESC_FIELD")
        submit -= cycle
        dut._log.info("DESC_FIELD raised %d cycles after the submit", submit)
        await env.clear_faults()

        # Raise both in one cycle
        second = descriptor(env, layers=0)
        image = await stage(env, second)
        release = cycle_now() + 6 + max(0, submit - stray)
        cocotb.start_soon(stray_at(env, release))
        cycle, _, _ = await env.apb_cycles.access(pk.JOB_SUBMIT, 1, at=release + stray - submit)
        env.model.submit(image)
        await env.cycles(8)
        hit_at(env, "two_faults", release + stray)

        env.send_job(holder, groups)
        await env.drain()
        await env.check_registers(exact_first=(pk.FAULT_DESC_FIELD, second.job_id, 0))
        dut._log.info("DESC_FIELD and PKT_STRAY in one cycle: both counted, DESC_FIELD captured")

    await env.run(body(), 20000)


@cocotb.test()
async def meet_duplicate_id(dut):
    env = await start(dut)

    async def submit_at(job, at=None):
        image = await stage(env, job)
        cycle, _, error = await env.apb_cycles.access(pk.JOB_SUBMIT, 1, at=at)
        refused = env.model.submit(image)
        assert bool(error) == refused
        slots = (await env.read(pk.STATUS) >> 4) & 7
        dut._log.info("job ID %d submitted in cycle %d, %d slots in use", job.job_id, cycle, slots)
        return cycle

    async def body():
        # A running job's ID
        running = descriptor(env, group_count=2)
        await env.start_job(running)
        await submit_at(descriptor(env, job_id=running.job_id, layers=2))

        # The ID of a job whose record waits in the FIFO
        await env.wait_frames()
        await env.wait_records(2)
        await submit_at(descriptor(env, job_id=running.job_id, modulation=0))
        await env.wait_records(3)

        # Submit the ID two cycles after a pop, with another holder left and with none
        record = await env.read(pk.COMPLETION)
        assert record == env.model.pop()
        for holders in (1, 0):
            if not holders:
                await env.wait_records(2)
                record = await env.read(pk.COMPLETION)
                assert record == env.model.pop()
            again = descriptor(env, job_id=running.job_id, layers=3, modulation=2, group_count=1)
            image = await stage(env, again)
            (pop, record, _), (submit, _, error) = await env.apb_cycles.sequence(
                [(pk.COMPLETION, None, 0), (pk.JOB_SUBMIT, 1, 0xF)]
            )
            assert record == env.model.pop(), f"completion {pk.parse_completion(record)}"
            refused = env.model.submit(image)
            assert bool(error) == refused
            rejected = env.model.jobs[-1].placeholder
            dut._log.info(
                "record popped in cycle %d, job ID %d submitted in cycle %d with %d other holders: %s",
                pop, again.job_id, submit, holders, "rejected" if rejected else "taken",
            )  # fmt: skip
            assert submit == pop + 2
            assert rejected == bool(holders), "the model does not follow the holders of the ID"
        env.send_job(again, draw_job(env.rng, again))
        await env.drain()
        await env.check_registers()
        assert env.model.count_range(pk.FAULT_DESC_DUP_ID) == (3, 3)

    await env.run(body(), 20000)


@cocotb.test()
async def meet_abort_last_status(dut):
    env = await start(dut)

    async def body():
        ports = env.watch_ports()

        # Abort while the job's last status beat is offered
        job = descriptor(env, group_count=2)
        await env.start_job(job)
        offered = await env.hold_status(job.job_id, 1)
        await env.abort(job.job_id)
        released = await env.release_output(at=env.abort_cycle + 4)
        dut._log.info("last status beat offered in cycle %d, ABORT in cycle %d, beat taken in cycle %d",
                      offered, env.abort_cycle, released)  # fmt: skip
        assert offered < env.abort_cycle < released
        await env.drain()

        # Abort in the cycle of the last status beat handshake
        job = descriptor(env, layers=3, modulation=0, group_count=2)
        await env.start_job(job)
        await env.hold_status(job.job_id, 1)
        handshake = cycle_now() + 4
        cocotb.start_soon(env.release_output(at=handshake))
        await env.abort(job.job_id, at=handshake)
        await env.wait_frames()
        taken = ports.frames[-1][-1]["taken"]
        dut._log.info("ABORT in cycle %d, last status beat taken in cycle %d", env.abort_cycle, taken)
        assert taken == env.abort_cycle == handshake
        await env.drain()
        await env.check_registers()

    await env.run(body(), 20000)


# Registers


@cocotb.test()
async def register_map(dut):
    env = await start(dut)

    async def body():
        assert await env.read(pk.ID) == pk.ID_VALUE
        build = await env.read(pk.BUILD)
        assert build == pk.build_word(4, 4, 0), f"BUILD reads {build:#x}"
        version = await env.read(pk.VERSION)
        assert version == pk.VERSION_VALUE, f"VERSION reads {version:#x}"
        dut._log.info("VERSION reads release %d.%d", version >> 8 & 0xFF, version & 0xFF)

        # Check byte strobes on a staging word
        word = pk.JOB_WORD + 4 * 5
        await env.write(word, 0x11223344)
        await env.apb.write(word, 0xAABBCCDD, strb=0b0101)
        assert await env.read(word) == 0x11BB33DD

        # Check unmapped and CPE-only addresses
        for address in (0x06C, 0x078, 0x07C, 0x0A0, 0x114, 0x1F0, pk.RING_BASE_LO, pk.RING_CTRL, 0x800, 0xFFC):
            await env.write(address, 0xFFFFFFFF, error=True)
            value = await env.read(address, error=True)
            assert value == 0, f"unmapped {address:#05x} reads {value:#x}"

        # Check write-only reads, read-only writes and command strobes
        assert await env.read(pk.JOB_SUBMIT) == 0
        await env.write(pk.ID, 0)
        assert await env.read(pk.ID) == pk.ID_VALUE
        await env.write(pk.VERSION, 0)
        assert await env.read(pk.VERSION) == pk.VERSION_VALUE, "VERSION changed by a write"
        await env.apb.write(pk.JOB_SUBMIT, 1, strb=0b1110)
        assert (await env.read(pk.STATUS) >> 4) & 7 == 0, "JOB_SUBMIT acted without pstrb[0]"
        dut._log.info("ID, BUILD, VERSION, strobes and unmapped addresses as specified")

        # Abort an unknown job
        await env.abort(200)

        # Raise a completion interrupt, then pop it away
        await env.write(pk.IRQ_ENABLE, pk.IRQ_COMPLETION)
        job = descriptor(env, group_count=1)
        await env.start_job(job)
        await env.wait_frames()
        await env.wait_records(1)
        await env.cycles(2)
        assert int(dut.irq.value) == 1, "irq low with a record waiting and COMPLETION enabled"
        await env.pop_all()
        await env.cycles(2)
        assert int(dut.irq.value) == 0, "irq high after the last record was popped"

        # Clear a fault counter by writing it, and the statistics by STAT_CLEAR
        bad = descriptor(env, layers=0)
        await env.submit(bad)
        await env.wait_records(1)
        await env.pop_all()
        await env.check_registers(exact_first=(pk.FAULT_DESC_FIELD, bad.job_id, 0))
        await env.apb.write(pk.fault_count_address(pk.FAULT_DESC_FIELD), 0, strb=0b1100)
        assert await env.read(pk.fault_count_address(pk.FAULT_DESC_FIELD)) == 1, "counter cleared without pstrb[1:0]"
        await env.clear_faults()
        await env.write(pk.STAT_CLEAR, 1)
        env.model.clear_stats()
        await env.check_registers()
        dut._log.info("interrupt, counters and statistics clear as specified")

    await env.run(body(), 10000)


# Fault capture latency


async def measure_capture(env, latencies, name, expected, inject):
    """Clear the faults, inject one, and time its capture through the FAULT interrupt.
    Returns the cycle of the interrupt."""
    dut = env.dut
    await env.clear_faults()
    assert await env.wait_signal(dut.irq, 0, 20) is not None, "irq stays high after the clear"
    start_cycle = await inject()
    waited = await env.wait_signal(dut.irq, 1, 3 * FAULT_BOUND)
    assert waited is not None, f"{name}: no fault interrupt within {3 * FAULT_BOUND} cycles"
    raised = cycle_now()
    latency = raised - start_cycle
    capture = pk.parse_fault_capture(await env.read(pk.FAULT_CAPTURE))
    latencies[name] = latency
    dut._log.info("%s: captured %s after %d cycles", name, capture, latency)
    assert capture.valid and capture.key() == expected, f"{name}: FAULT_CAPTURE {capture}, expected {expected}"
    return raised


@cocotb.test()
async def fault_capture_latency(dut):
    env = await start(dut)
    latencies = {}
    from_input = {}

    async def measure(name, expected, inject):
        return await measure_capture(env, latencies, name, expected, inject)

    def time_from_input(name, raised, job_id, index):
        group_end = input_end(ports, job_id, index)
        assert group_end is not None, f"{name}: the group's packets never ended"
        from_input[name] = raised - group_end
        dut._log.info("%s: captured %d cycles after the group's last beat", name, from_input[name])

    def slow(**fields):
        values = {"layers": 4, "modulation": 2, "group_rbs": 4, "group_count": 2}
        values.update(fields)
        return descriptor(env, **values)

    async def submit_now(job):
        await env.submit(job)
        return cycle_now()

    def send_now(job, groups, skip=()):
        start_cycle = cycle_now()
        for g, group in enumerate(groups):
            if g not in skip:
                env.send_group(job.job_id, g, group)
        return start_cycle

    ports = env.watch_ports()

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_FAULT)

        # Descriptor faults
        bad = slow(group_count=0)
        await measure("DESC_FIELD", (pk.FAULT_DESC_FIELD, bad.job_id, 0), lambda: submit_now(bad))
        held = slow()
        held_groups = draw_job(env.rng, held)
        await env.submit(held)
        twin = slow(job_id=held.job_id)
        await measure("DESC_DUP_ID", (pk.FAULT_DESC_DUP_ID, held.job_id, 0), lambda: submit_now(twin))
        env.send_job(held, held_groups)
        await env.drain()

        # Packet faults
        job = slow(group_count=3)
        groups = draw_job(env.rng, job)
        await env.submit(job)

        async def missing():
            return send_now(job, groups, skip=(0,))

        await measure("PKT_HEADER", (pk.FAULT_PKT_HEADER, job.job_id, 0), missing)
        await env.drain()

        job = slow(group_count=2)
        groups = draw_job(env.rng, job)
        await env.submit(job)

        async def wrong_length():
            start_cycle = cycle_now()
            env.send("ch", pk.channel_packet(job.job_id, 0, *groups[0][:2]))
            received = pk.re_packet(job.job_id, 0, *groups[0][2:])
            env.send("re", received[:-1])
            env.send_group(job.job_id, 1, groups[1])
            return start_cycle

        await measure("PKT_LENGTH", (pk.FAULT_PKT_LENGTH, job.job_id, 0), wrong_length)
        await env.drain()

        job = slow(group_count=1)
        groups = draw_job(env.rng, job)
        await env.submit(job)

        async def stray():
            start_cycle = cycle_now()
            env.send("ch", pk.channel_packet(99, 7, *groups[0][:2]))
            env.send_group(job.job_id, 0, groups[0])
            return start_cycle

        await measure("PKT_STRAY", (pk.FAULT_PKT_STRAY, 99, 7), stray)
        await env.drain()

        # Group faults
        for name, code, make in (
            ("SIGMA_ZERO", pk.FAULT_SIGMA_ZERO, with_sigma(0)),
            ("RANK_DEFICIENT", pk.FAULT_RANK_DEFICIENT, then(singular, tiny_sigma)),
            ("ZERO_LAYER", pk.FAULT_ZERO_LAYER, zero_layer),
            ("INPUT_SAT", pk.FAULT_INPUT_SAT, full_scale),
            ("INPUT_SAT y", pk.FAULT_INPUT_SAT, y_at_limit),
        ):
            job = slow(group_count=1)
            groups = make(env.rng, job, draw_job(env.rng, job))
            if name == "INPUT_SAT y":
                groups = [(h_re * 4, h_im * 4, y_re // 2, y_im // 2) for h_re, h_im, y_re, y_im in groups]
            await env.submit(job)

            async def group_fault():
                return send_now(job, groups)

            # A later unit may find a second fault in the same group, but this one comes first
            raised = await measure(name, (code, job.job_id, 0), group_fault)
            assert (code, job.job_id, 0) in env.model.fault_keys(), f"{name}: the model sees no such fault"
            await env.drain()
            time_from_input(name, raised, job.job_id, 0)

        # Overflow in a group queued behind six others, timed from its RE header's handshake
        job = slow(group_count=7)
        groups = draw_job(env.rng, job)
        h_re, h_im, y_re, y_im = groups[-1]
        groups[-1] = y_at_limit(env.rng, job, [(h_re * 4, h_im * 4, y_re, y_im)])[0]
        groups[-1] = groups[-1][:2] + (groups[-1][2] // 2, groups[-1][3] // 2)
        await env.submit(job)
        env.watch_inputs()

        async def loaded():
            send_now(job, groups)
            while env.header_cycle("re", job.job_id, 6) is None:
                await RisingEdge(dut.clk)
            return env.header_cycle("re", job.job_id, 6)

        raised = await measure("INPUT_SAT y, loaded", (pk.FAULT_INPUT_SAT, job.job_id, 6), loaded)
        keys = env.model.fault_keys()
        assert keys == {(pk.FAULT_INPUT_SAT, job.job_id, 6)}, f"loaded case: stimulus gives faults {keys}"
        await env.drain()
        time_from_input("INPUT_SAT y, loaded", raised, job.job_id, 6)

        table = ", ".join(f"{name} {cycles}" for name, cycles in latencies.items())
        dut._log.info("fault capture latency in cycles: %s", table)
        table = ", ".join(f"{name} {cycles}" for name, cycles in from_input.items())
        dut._log.info("group faults, cycles from the group's last beat: %s", table)
        worst = max(latencies, key=latencies.get)
        assert latencies[worst] <= FAULT_BOUND, f"{worst} captured after {latencies[worst]} cycles"
        worst = max(from_input, key=from_input.get)
        cycles = from_input[worst]
        assert cycles <= FAULT_BOUND, f"{worst} captured {cycles} cycles after the group's last beat"

    await env.run(body(), 60000)


@cocotb.test()
async def fault_capture_y_overflow(dut):
    # K=16 and 4-RB groups are the slowest setting, so the overflowing sample sits in the
    # last RE of the last of eight groups, far ahead of its issue to the detector
    env = await start(dut)

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_FAULT)
        ports = env.watch_ports()
        job = descriptor(
            env, layers=4, modulation=2, det_mode=FORCE_KBEST, k=16, group_rbs=4, group_count=OVERFLOW_GROUPS
        )
        groups = draw_job(env.rng, job, amplitude=512.0)
        last = job.group_count - 1
        groups[last] = overflow_last_re(job, groups[last], "hs")
        await env.submit(job)
        env.send_job(job, groups)
        keys = env.model.fault_keys()
        assert keys == {(pk.FAULT_INPUT_SAT, job.job_id, last)}, f"stimulus gives faults {keys}"
        flags = model_flags(env, job.job_id)[last]
        assert "Y_OVERFLOW" in flags and "INPUT_SAT" not in flags, f"group {last} flags {flags}"

        # Time the capture from the handshake of the RE beat that holds the sample, and from
        # that of the last beat of the group's input
        waited = await env.wait_signal(dut.irq, 1, 20 * FAULT_BOUND)
        assert waited is not None, f"no fault interrupt within {20 * FAULT_BOUND} cycles"
        raised = cycle_now()
        packet = ports.packet("re", job.job_id, last)
        assert packet is not None, "fault interrupt before the RE packet of the group arrived"
        beat = 1 + (job.res - 1) * pk.NR // 2
        first = ports.beats["re"].index(packet["start"])
        assert len(ports.beats["re"]) > first + beat, "fault interrupt before the overflowing sample arrived"
        taken = ports.beats["re"][first + beat]
        group_end = input_end(ports, job.job_id, last)
        assert group_end is not None, "fault interrupt before the group's packets ended"
        capture = pk.parse_fault_capture(await env.read(pk.FAULT_CAPTURE))
        assert capture.valid and capture.key() == (pk.FAULT_INPUT_SAT, job.job_id, last), f"FAULT_CAPTURE {capture}"
        dut._log.info(
            "Y_OVERFLOW in the last RE of group %d at K=16: taken at cycle %d, the group's last beat at %d, "
            "interrupt at %d, %d cycles from the sample's beat and %d from the group's last beat",
            last, taken, group_end, raised, raised - taken, raised - group_end,
        )  # fmt: skip
        await env.drain()
        await env.check_registers()
        assert raised - taken <= FAULT_BOUND, f"captured {raised - taken} cycles after the sample was taken"
        assert raised - group_end <= FAULT_BOUND, f"captured {raised - group_end} cycles after the group's last beat"

    await env.run(body(), 60000)


@cocotb.test()
async def fault_capture_abort(dut):
    env = await start(dut)
    latencies = {}

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_FAULT)
        running = descriptor(env, layers=4, modulation=2, group_rbs=4, group_count=1)
        queued = descriptor(env, layers=4, modulation=2, group_rbs=4, group_count=1)
        running_groups = draw_job(env.rng, running)
        await env.submit(running)
        await env.submit(queued)

        async def abort():
            start_cycle = cycle_now()
            await env.abort(queued.job_id)
            return start_cycle

        await measure_capture(env, latencies, "ABORTED", (pk.FAULT_ABORTED, queued.job_id, 0), abort)
        env.send_job(running, running_groups)
        await env.drain()
        assert latencies["ABORTED"] <= FAULT_BOUND

    await env.run(body(), 20000)


def group_packets(ports, job_id, index):
    """The group's channel and RE packets taken at the ports, the latest of each, since a
    sweep's job IDs wrap."""
    return tuple(
        next(
            (
                packet
                for packet in reversed(ports.packets[stream])
                if (packet["header"].job_id, packet["header"].group_index) == (job_id, index)
            ),
            None,
        )
        for stream in ("ch", "re")
    )


def input_end(ports, job_id, index):
    """The handshake of the last beat of the later of the group's two packets, or None
    while either is still open."""
    ends = [packet and packet["end"] for packet in group_packets(ports, job_id, index)]
    return None if None in ends else max(ends)


async def rank_deficient_capture(env, qrd, k, rbs, groups, modulation=2, position="last", layers=4, re_hold=0):
    """Run a job with one singular channel and time RANK_DEFICIENT from the handshake of
    the last beat of the group's input (latency) and from that of the channel packet's
    last beat (channel). Returns both with the split at the RE packet's last beat, the
    QRD's input handshake and the QRD's fault. With re_hold, the RE stream is held off
    from the end of the group's channel packet for re_hold cycles."""
    dut = env.dut
    ports = env.ports or env.watch_ports()
    qrd.clear()
    await env.write(pk.IRQ_ENABLE, pk.IRQ_FAULT)
    job = descriptor(
        env, layers=layers, modulation=modulation, det_mode=FORCE_KBEST, k=k, group_rbs=rbs, group_count=groups
    )
    index = group_position(position, groups)

    inputs = draw_singular(env.rng, job, index, draw_job, singular, "hs", RANK_DRAWS)
    await env.submit(job)
    env.send_job(job, inputs)
    keys = env.model.fault_keys()
    assert keys == {(pk.FAULT_RANK_DEFICIENT, job.job_id, index)}, f"stimulus gives faults {keys}"
    dut._log.info(
        "job %d: K=%d, %d groups of %d RBs, modulation %d, sigma %d, group %d singular",
        job.job_id, k, groups, rbs, modulation, job.sigma, index,
    )  # fmt: skip

    # Hold the RE stream off for re_hold cycles once the group's channel packet is in.
    # Ingest reads a group only once both headers are in, so the hold starts inside the
    # RE packet.
    if re_hold:
        while (group_packets(ports, job.job_id, index)[0] or {}).get("end") is None:
            await RisingEdge(dut.clk)
        env.sources["re"].pause = True
        await env.cycles(re_hold)
        env.sources["re"].pause = False

    # Time the capture from the handshake of the last beat of the group's input, and from
    # that of the channel packet's last beat
    # The wait covers the whole job at the slowest RE rate, because the group may be the last.
    limit = 20 * FAULT_BOUND + groups * job.res * 2 * int(TARGET_CYCLES_PER_RE)
    waited = await env.wait_signal(dut.irq, 1, limit)
    assert waited is not None, f"no fault interrupt within {limit} cycles"
    raised = cycle_now()
    channel, received = group_packets(ports, job.job_id, index)
    assert channel is not None and channel["end"] is not None, "fault interrupt before the channel was taken"
    last = input_end(ports, job.job_id, index)
    assert last is not None, "fault interrupt before the RE packet was taken"
    capture = pk.parse_fault_capture(await env.read(pk.FAULT_CAPTURE))
    expected = (pk.FAULT_RANK_DEFICIENT, job.job_id, index)
    assert capture.valid and capture.key() == expected, f"FAULT_CAPTURE {capture}"
    beat = channel["end"]

    # Split the figure at the RE packet's last beat, the QRD input and the QRD fault
    accepted = qrd.accepted.get((job.job_id, index))
    assert accepted is not None, "fault interrupt before the QRD took the singular channel"
    decided = qrd.fault_after(accepted)
    assert decided is not None and decided <= raised, f"no QRD fault between cycles {accepted} and {raised}"
    figures = {
        "group": index,
        "re": received["end"] - beat,
        "qrd": accepted - last,
        "rank": decided - accepted,
        "capture": raised - decided,
        "latency": raised - last,
        "channel": raised - beat,
    }
    dut._log.info(
        "RANK_DEFICIENT in group %d: channel taken at cycle %d, the group's last beat at %d, interrupt at %d: "
        "%d cycles from the group's last beat, %d from the channel's. The RE packet ended %d cycles after "
        "the channel, the QRD took the group %d cycles after the group's last beat, decided %d cycles later, "
        "and the interrupt followed %d cycles after that",
        index, beat, last, raised, figures["latency"], figures["channel"], figures["re"], figures["qrd"],
        figures["rank"], figures["capture"],
    )  # fmt: skip
    await env.drain()
    await env.check_registers()
    return figures


@cocotb.test()
async def fault_capture_rank_deficient_worst(dut):
    # The worst point of make rank-sweep
    env = await start(dut)

    async def body():
        figures = await rank_deficient_capture(env, QrdProbe(dut), **RANK_WORST)
        assert figures["latency"] <= FAULT_BOUND, f"captured {figures['latency']} cycles after the group's last beat"

    await env.run(body(), 60000)


@cocotb.test()
async def fault_capture_rank_deficient_re_held(dut):
    # The singular group's RE packet held off, inside the packet, far past the capture
    # bound after its channel packet
    env = await start(dut)

    async def body():
        figures = await rank_deficient_capture(env, QrdProbe(dut), **RANK_RE_HELD, re_hold=RANK_RE_HOLD)
        assert figures["re"] >= RANK_RE_HOLD, f"RE packet ended {figures['re']} cycles after the channel"
        assert figures["latency"] <= FAULT_BOUND, f"captured {figures['latency']} cycles after the group's last beat"

    await env.run(body(), 60000)


# Rank sweep, run by make rank-sweep and not by make test


async def restart(env):
    """Reset the block and forget every earlier frame and error."""
    await env.reset()
    env.errors.clear()
    env.violations.clear()
    await env.load_tables()


@cocotb.test()
async def rank_sweep(dut):
    points = sweep_points(os.environ.get("PMD_RANK_POINTS", ""), RANK_SWEEP_FIELDS)
    env = await start(dut)
    qrd = QrdProbe(dut)
    dut._log.info(
        "rank sweep: latency from the handshake of the last beat of the group's input, which the bound is "
        "judged on, and channel from that of the channel packet's last beat"
    )

    async def measure(point):
        await restart(env)

        # Stall both input streams at random, given in percent. The LLR stream stays ready,
        # because the capture bound exempts its hold-off.
        env.set_pauses(input_busy=point["throttle"] / 100)
        arguments = {name: value for name, value in point.items() if name != "throttle"}
        figures = await rank_deficient_capture(env, qrd, **arguments)
        assert not env.violations, f"violation: {env.violations[0]}"
        return figures

    def limit_of(point):
        interval = 2 * int(TARGET_CYCLES_PER_RE) if point["k"] > 8 else int(TARGET_CYCLES_PER_RE)
        return 4 * point["groups"] * point["rbs"] * pk.RES_PER_RB * interval + 20000

    columns = ("rbs", "k", "modulation", "position", "groups", "layers", "throttle")
    shown = ("group", "re", "qrd", "rank", "capture", "latency", "channel")
    _, failures = await sweep(dut._log, points, columns, shown, measure, limit_of, FAULT_BOUND)
    assert not failures, f"{len(failures)} of {len(points)} points failed or missed the bound, first {failures[0]}"


# Reset


async def reset_in_traffic(dut, reset_cycles):
    env = await start(dut, input_busy=0.2, output_busy=0.6)
    outputs = ("pready", "ch_tready", "re_tready", "llr_tvalid", "irq")

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_COMPLETION | pk.IRQ_FAULT)
        busy = descriptor(env, layers=4, modulation=2, group_rbs=2, group_count=6)
        await env.start_job(busy)
        queued = descriptor(env, layers=1, group_rbs=4, group_count=4)
        queued_groups = draw_job(env.rng, queued)
        await env.submit(queued)
        await env.wait_frames(2)
        env.check_scoreboard()
        env.send_job(queued, queued_groups)

        # Wait for an LLR beat held by backpressure inside a group
        while True:
            await FallingEdge(dut.clk)
            if int(dut.llr_tvalid.value) and not int(dut.llr_tready.value) and not int(dut.llr_tlast.value):
                break
        inputs_busy = [name for name, source in env.sources.items() if not source.idle()]
        dut._log.info("%d frames out, reset with an LLR beat held and inputs %s busy", len(env.received), inputs_busy)

        # Hold every input active through the reset and check that nothing is taken
        dut.rst_n.value = 0
        for source in env.sources.values():
            source.clear()
        for cycle in range(reset_cycles):
            # Drive after the stream models, which clear their buses when rst_n falls
            await Timer(1, unit="ns")
            dut.psel.value, dut.penable.value, dut.paddr.value, dut.pwrite.value = 1, int(cycle > 0), pk.ID, 0
            dut.ch_tvalid.value, dut.re_tvalid.value, dut.llr_tready.value = 1, 1, 1
            await ReadOnly()
            driven = {name: int(getattr(dut, name).value) for name in ("psel", "ch_tvalid", "re_tvalid", "llr_tready")}
            assert all(driven.values()), f"reset cycle {cycle}: inputs {driven}"
            seen = {name: int(getattr(dut, name).value) for name in outputs}
            assert not any(seen.values()), f"reset cycle {cycle}, at its edge: {seen}"
            await RisingEdge(dut.clk)
            await ReadOnly()
            seen = {name: int(getattr(dut, name).value) for name in outputs}
            assert not any(seen.values()), f"reset cycle {cycle}: {seen}"
            await FallingEdge(dut.clk)
        env.model.reset()
        env.received, env.compared, env.frame_times = [], 0, []

        # Release reset with a channel header beat in the first cycle. After a one-cycle reset
        # that cycle is the access phase of the ID read set up in the reset cycle, and after a
        # longer one the read starts again with its setup phase. The source takes over the
        # packet after the header's handshake.
        job = descriptor(env, layers=2, modulation=1, group_count=2)
        groups = draw_job(env.rng, job)
        channel = pk.channel_packet(job.job_id, 0, *groups[0][:2])
        dut.rst_n.value = 1
        dut.psel.value, dut.penable.value, dut.paddr.value, dut.pwrite.value = 1, int(reset_cycles == 1), pk.ID, 0
        dut.ch_tvalid.value, dut.ch_tdata.value, dut.ch_tlast.value = 1, channel[0], 0
        dut.re_tvalid.value = 0
        env.sources["ch"].send_nowait(AxiStreamFrame(channel[1:]))
        if reset_cycles == 1:
            await ReadOnly()
            assert int(dut.ch_tready.value) == 1, "channel header beat not taken in the first cycle after reset"
            assert int(dut.pready.value) == 1, "APB access phase in the first cycle after reset waits"
        else:
            await RisingEdge(dut.clk)
            assert int(dut.ch_tready.value) == 1, "channel header beat not taken in the first cycle after reset"
            dut.penable.value = 1
            await FallingEdge(dut.clk)
            assert int(dut.pready.value) == 1, "APB access started in the first cycle after reset waits"
        assert int(dut.prdata.value) == pk.ID_VALUE, f"ID reads {int(dut.prdata.value):#x}"
        assert int(dut.pslverr.value) == 0
        await RisingEdge(dut.clk)
        dut.psel.value, dut.penable.value = 0, 0
        await FallingEdge(dut.clk)

        # Registers are back at their reset values
        for address, name in ((pk.STATUS, "STATUS"), (pk.COMPLETION_LEVEL, "COMPLETION_LEVEL"),
                              (pk.FAULT_CAPTURE, "FAULT_CAPTURE"), (pk.IRQ_STATUS, "IRQ_STATUS"),
                              (pk.IRQ_ENABLE, "IRQ_ENABLE"), (pk.STAT_JOBS, "STAT_JOBS"),
                              (pk.fault_count_address(pk.FAULT_DESC_FIELD), "FAULT_COUNT1")):  # fmt: skip
            value = await env.read(address)
            assert value == 0, f"{name} reads {value:#x} after reset"

        # The beats taken without a job are classified once it exists, and the job is bit-exact
        await env.submit(job)
        env.model.send("ch", channel)
        env.send("re", pk.re_packet(job.job_id, 0, *groups[0][2:]))
        env.send_group(job.job_id, 1, groups[1])
        await env.drain()
        await env.check_registers()
        dut._log.info("job %d after a %d-cycle reset bit-exact", job.job_id, reset_cycles)

    await env.run(body(), 40000)


@cocotb.test()
async def reset_mid_traffic(dut):
    await reset_in_traffic(dut, 6)


@cocotb.test()
async def reset_mid_traffic_one_cycle(dut):
    await reset_in_traffic(dut, 1)


# One-cycle resets over a job

RESET_COARSE_STEP = 19
RESET_DRAIN_STEP = 3
RESET_DRAIN_MOMENTS = 4
RESET_RECORD_CYCLES = 5
RESET_STEP_CYCLES = 8000
RESET_IRQ_ENABLE = pk.IRQ_COMPLETION | pk.IRQ_FAULT
RESET_ABORT_ID = 99
RESET_CLEARED = (
    (pk.STATUS, "STATUS"),
    (pk.IRQ_ENABLE, "IRQ_ENABLE"),
    (pk.IRQ_STATUS, "IRQ_STATUS"),
    (pk.JOB_WORD, "JOB_WORD0"),
    (pk.ABORT_STATUS, "ABORT_STATUS"),
    (pk.COMPLETION_LEVEL, "COMPLETION_LEVEL"),
    (pk.FAULT_CAPTURE, "FAULT_CAPTURE"),
    (pk.STAT_RES, "STAT_RES"),
    (pk.STAT_JOBS, "STAT_JOBS"),
)


async def submit_cycle(env, job):
    """Stage and submit a descriptor, and return the cycle of the JOB_SUBMIT access."""
    image = job.words()
    for index in range(4):
        await env.write(pk.JOB_WORD + 4 * index, image[index])
    refused = env.model.submit(image)
    cycle, _, error = await env.apb_cycles.access(pk.JOB_SUBMIT, 1)
    assert error == int(refused), f"JOB_SUBMIT returned PSLVERR {error}, expected {int(refused)}"
    return cycle


async def reset_moments(env, make_job):
    """Run one job without a reset and return the sweep's reset moments, in cycles after
    its submit, with each group's span on the LLR stream. The moments are spaced
    RESET_COARSE_STEP apart up to the last status beat, RESET_DRAIN_STEP apart while a
    group leaves, and one apart until the completion record is due."""
    job = make_job(env)
    groups = draw_job(env.rng, job)
    submitted = await submit_cycle(env, job)
    env.send_job(job, groups)
    await env.drain()
    await env.check_registers()
    windows = [(start - submitted, end - submitted) for start, end in env.frame_times[-job.group_count :]]
    assert len(windows) == job.group_count, f"{len(windows)} frames of {job.group_count} groups"

    # Start two cycles on, because the submit holds the bus until then
    last = windows[-1][1]
    moments = set(range(2, last, RESET_COARSE_STEP)) | set(range(last, last + RESET_RECORD_CYCLES + 1))
    for start, end in windows:
        moments |= set(range(start, end + 1, RESET_DRAIN_STEP))
    return sorted(moments), windows


async def reset_step(env, make_job, delay):
    """Reset the block for one cycle, delay cycles after a job's submit, with a read of ID
    across the reset. Then check the registers and a clean job. Returns the frames that
    left before the reset."""
    dut = env.dut
    await env.write(pk.IRQ_ENABLE, RESET_IRQ_ENABLE)

    # Set ABORT_STATUS with an abort of an ID in no slot, so that the reset has it to clear
    await env.abort(RESET_ABORT_ID)

    # Submit the job and cut it
    job = make_job(env)
    groups = draw_job(env.rng, job)
    submitted = await submit_cycle(env, job)
    env.send_job(job, groups)
    earlier = len(env.received)
    at = submitted + delay
    env.log.info("job %d submitted in cycle %d, reset in cycle %d", job.job_id, submitted, at)
    in_reset, frames, (cycle, ready, data, error) = await env.pulse_reset(at)

    # Check the ports in the reset cycle and the read in the cycle after it
    assert not any(in_reset.values()), f"reset in cycle {at}: outputs {in_reset}"
    assert cycle == at + 1, f"ID read in cycle {cycle}, reset in cycle {at}"
    assert ready, f"APB read in cycle {cycle}, the first after reset, waited"
    assert (data, error) == (pk.ID_VALUE, 0), f"ID reads {data:#x} with PSLVERR {error} in the first cycle after reset"
    env.check_scoreboard()

    # Check what reset clears and what it keeps
    for address, name in RESET_CLEARED:
        value = await env.read(address)
        assert value == 0, f"{name} reads {value:#x} after a reset {delay} cycles after the submit"
    axis_word, map_word = env.model.labels[(job.bank, job.modulation)]
    label = (await env.read(pk.label_address(job.bank, job.modulation)),
             await env.read(pk.label_address(job.bank, job.modulation) + 4))  # fmt: skip
    assert label == (axis_word, map_word), f"bit labels read {label}, loaded {(axis_word, map_word)}"
    assert not int(dut.irq.value), "irq high after reset"

    # Reload the interrupt enables and run a clean job
    await env.write(pk.IRQ_ENABLE, RESET_IRQ_ENABLE)
    await env.start_job(make_job(env))
    await env.wait_frames()
    await env.wait_records(1)
    await env.cycles(2)
    assert int(dut.irq.value), "irq low with a completion record waiting and its cause enabled"
    await env.drain()
    await env.check_registers()
    return frames - earlier


async def one_cycle_reset_sweep(dut, make_job):
    labels = {(0, 1): random_labels(np.random.default_rng(seed_of(dut)), fixed.BITS[1])}
    env = await start(dut, labels=labels)
    moments, windows = await env.run(reset_moments(env, make_job), RESET_STEP_CYCLES)
    in_drains = [sum(start <= moment <= end for moment in moments) for start, end in windows]
    dut._log.info(
        "groups leave %s cycles after the submit; %d reset moments, %s of them while a group leaves",
        windows, len(moments), in_drains,
    )  # fmt: skip
    assert min(in_drains) >= RESET_DRAIN_MOMENTS, f"only {in_drains} moments while the groups leave"

    for number, delay in enumerate(moments):
        frames = await env.run(reset_step(env, make_job, delay), delay + RESET_STEP_CYCLES)
        dut._log.info(
            "step %d of %d: reset %d cycles after the submit with %d frames out, ID read, clean job bit-exact",
            number + 1, len(moments), delay, frames,
        )  # fmt: skip


@cocotb.test()
async def one_cycle_reset_kbest(dut):
    await one_cycle_reset_sweep(
        dut, lambda env: descriptor(env, modulation=1, det_mode=FORCE_KBEST, k=8, group_rbs=1, group_count=2)
    )


@cocotb.test()
async def one_cycle_reset_lmmse(dut):
    await one_cycle_reset_sweep(
        dut, lambda env: descriptor(env, modulation=1, det_mode=FORCE_LMMSE, group_rbs=1, group_count=2)
    )


# Submit with every slot taken


@cocotb.test()
async def submit_overflow(dut):
    env = await start(dut)

    async def body():
        await env.write(pk.IRQ_ENABLE, pk.IRQ_SUBMIT_OVERFLOW)
        jobs = [descriptor(env, layers=2, group_count=1) for _ in range(4)]
        data = []
        for job in jobs:
            data.append(draw_job(env.rng, job))
            assert not await env.submit(job)
        refused = descriptor(env, layers=2, group_count=1)
        assert await env.submit(refused), "model does not refuse the fifth submit"

        status = await env.read(pk.STATUS)
        assert status & pk.STATUS_SUBMIT_OVERFLOW, f"STATUS {status:#x} without SUBMIT_OVERFLOW"
        assert (status >> 4) & 7 == 4, f"STATUS {status:#x} does not show four slots in use"
        irq_status = await env.read(pk.IRQ_STATUS)
        assert irq_status & pk.IRQ_SUBMIT_OVERFLOW, f"IRQ_STATUS {irq_status:#x}"
        await env.cycles(2)
        assert int(dut.irq.value) == 1, "irq low with SUBMIT_OVERFLOW enabled and set"
        assert await env.read(pk.COMPLETION_LEVEL) == 0

        # Clear the sticky bits
        await env.write(pk.STATUS, pk.STATUS_SUBMIT_OVERFLOW)
        await env.write(pk.IRQ_CLEAR, pk.IRQ_SUBMIT_OVERFLOW)
        assert not await env.read(pk.STATUS) & pk.STATUS_SUBMIT_OVERFLOW, "SUBMIT_OVERFLOW stays after write 1"
        assert not await env.read(pk.IRQ_STATUS) & pk.IRQ_SUBMIT_OVERFLOW, "IRQ cause stays after IRQ_CLEAR"

        for job, groups in zip(jobs, data):
            env.send_job(job, groups)
        await env.drain()
        await env.check_registers()

        # The refused descriptor left no trace, so its ID is free
        await env.start_job(refused)
        await env.drain()
        await env.check_registers()

    await env.run(body(), 20000)


# Throughput


async def throughput(dut, modulation, det_mode=FORCE_LMMSE, k=8, target=TARGET_CYCLES_PER_RE):
    env = await start(dut)
    job = descriptor(
        env, layers=4, modulation=modulation, det_mode=det_mode, k=k, group_rbs=1, group_count=THROUGHPUT_GROUPS
    )
    res = 12 * THROUGHPUT_GROUPS

    async def body():
        groups = draw_job(env.rng, job)
        await env.submit(job)
        first_input = cycle_now()
        env.send_job(job, groups)
        await env.wait_frames()

        # Rate between the first and last status beats, and over the whole job
        ends = [end for _, end in env.frame_times]
        steady = (ends[-1] - ends[0]) / (res - 12)
        whole = (ends[-1] - first_input) / res
        dut._log.info(
            "throughput, mode %d, K %d, %d layers, %d bits, %d groups of 12 REs: %.3f cycles per RE from the "
            "first to the last status beat, %.3f from the first input beat (target %.1f)",
            det_mode, k, job.layers, job.bits, THROUGHPUT_GROUPS, steady, whole, target,
        )  # fmt: skip
        await env.drain()
        assert steady <= target, f"{steady:.3f} cycles per RE, target {target}"

    await env.run(body(), 40 * THROUGHPUT_GROUPS * 48)


@cocotb.test()
async def throughput_64qam(dut):
    await throughput(dut, 2)


@cocotb.test()
async def throughput_qpsk(dut):
    await throughput(dut, 0)


@cocotb.test()
async def throughput_kbest8(dut):
    await throughput(dut, 2, det_mode=FORCE_KBEST, k=8)


@cocotb.test()
async def throughput_kbest16(dut):
    await throughput(dut, 1, det_mode=FORCE_KBEST, k=16, target=2 * TARGET_CYCLES_PER_RE)


@cocotb.test()
async def throughput_kbest16_then_lmmse(dut):
    """A K=16 K-best job straight before an LMMSE job at the smallest group size (DR5)."""
    env = await start(dut)
    slow = descriptor(env, layers=4, modulation=1, det_mode=FORCE_KBEST, k=16, group_rbs=1, group_count=16)
    fast = descriptor(env, layers=4, modulation=2, det_mode=FORCE_LMMSE, group_rbs=1, group_count=THROUGHPUT_GROUPS)

    async def body():
        slow_groups = draw_job(env.rng, slow)
        fast_groups = draw_job(env.rng, fast)
        await env.submit(slow)
        await env.submit(fast)
        env.send_job(slow, slow_groups)
        env.send_job(fast, fast_groups)
        await env.wait_frames()

        # Rate of the LMMSE job between its first and last status beats
        ends = [end for _, end in env.frame_times][slow.group_count:]
        steady = (ends[-1] - ends[0]) / (12 * (THROUGHPUT_GROUPS - 1))
        dut._log.info(
            "LMMSE job after a K=16 job: %.3f cycles per RE from its first to its last status beat (target %.1f)",
            steady, TARGET_CYCLES_PER_RE,
        )  # fmt: skip
        await env.drain()
        assert steady <= TARGET_CYCLES_PER_RE, f"{steady:.3f} cycles per RE, target {TARGET_CYCLES_PER_RE}"

    await env.run(body(), 40 * (THROUGHPUT_GROUPS + 16) * 48)


# Output backpressure


@cocotb.test()
async def long_backpressure(dut):
    env = await start(dut, input_busy=0.1)

    async def body():
        env.watch_inputs()
        env.sink.pause = True
        job = descriptor(env, layers=4, modulation=1, group_rbs=1, group_count=12)
        await env.start_job(job)
        await env.cycles(3000)
        groups_in = min(env.packets_in.values())
        held = groups_in - len(env.received)
        dut._log.info("output stalled 3000 cycles: %d groups taken in, %d out", groups_in, len(env.received))
        env.set_pauses(output_busy=0.5)
        await env.drain()
        await env.check_registers()
        assert held >= 4, f"only {held} groups held in the block during the stall"

    await env.run(body(), 40000)


@cocotb.test()
async def re_buffer_full(dut):
    # Hold the LLR stream while 4-RB groups arrive, so that ingest fills the RE buffer
    # before it runs out of contexts
    env = await start(dut)
    checker = inside(dut, "u_top.u_core.u_ingest.u_ingest_checker")

    async def body():
        env.watch_inputs()
        env.hold_output()
        job = descriptor(env, layers=4, modulation=1, group_rbs=4, group_count=RE_BUFFER_GROUPS)
        await env.start_job(job)

        # Wait until the RE stream stops, then look at the buffer from the checker
        quiet = 0
        taken = -1
        for cycle in range(20000):
            await RisingEdge(dut.clk)
            moved = env.packets_in["re"] != taken or (int(dut.re_tvalid.value) and int(dut.re_tready.value))
            taken = env.packets_in["re"]
            quiet = 0 if moved else quiet + 1
            if quiet == 400:
                break
        assert quiet == 400, "the RE stream never stopped with the LLR stream held"
        await ReadOnly()
        occupancy = int(checker.occupancy.value)
        contexts = int(checker.held.value)
        dut._log.info(
            "RE stream stopped in cycle %d after %d RE packets: %d REs in the buffer, %d contexts held",
            cycle_now(), env.packets_in["re"], occupancy, contexts,
        )  # fmt: skip
        assert occupancy == RE_BUFFER_DEPTH, f"RE buffer holds {occupancy} REs, depth {RE_BUFFER_DEPTH}"
        assert int(dut.re_tvalid.value) and not int(dut.re_tready.value), "RE beat not offered and held"

        await RisingEdge(dut.clk)
        await env.release_output()
        env.set_pauses(output_busy=0.3)
        await env.drain()
        await env.check_registers()

    await env.run(body(), 40000)


# K-best path


@cocotb.test()
async def kbest_forced(dut):
    env = await start(dut, input_busy=0.2, output_busy=0.2)

    async def body():
        for fields in (
            {"modulation": 1, "k": 8},
            {"modulation": 2, "k": 16, "layers": 2},
            {"modulation": 0, "k": 1, "layers": 3, "group_rbs": 2},
        ):
            job = descriptor(env, det_mode=FORCE_KBEST, **fields)
            await env.free_slot()
            await env.start_job(job, snr_db=15.0)
        await env.drain()
        await env.check_registers()

    await env.run(body(), 20000)


@cocotb.test()
async def kbest_k_sequence(dut):
    env = await start(dut)

    async def body():
        for k, modulation, layers in ((16, 2, 4), (8, 2, 4), (4, 0, 4), (1, 0, 1)):
            await env.free_slot()
            job = descriptor(env, det_mode=FORCE_KBEST, k=k, modulation=modulation, layers=layers, group_count=3)
            await env.start_job(job, snr_db=15.0)
        await env.drain()
        await env.check_registers()

    await env.run(body(), 20000)


@cocotb.test()
async def kbest_mixed_backpressure(dut):
    # Set the threshold at the median spread of the drawn channels, so that about half
    # of the groups take each detector
    rng = np.random.default_rng(seed_of(dut))
    probe = pk.Descriptor(job_id=1, layers=4, modulation=1, det_mode=AUTO, k=8, group_count=12)
    groups = draw_job(rng, probe, snr_db=15.0, correlation="high")
    spreads = []
    for h_re, h_im, _, _ in groups:
        norm = fixed.normalize(h_re, h_im, probe.sigma, probe.modulation)
        decomposition = fixed.qrd(norm["hc_re"], norm["hc_im"], norm["sigma_e"], probe.layers, pk.NR)
        spreads.append(fixed.select(np.diagonal(decomposition["r_re"]), norm["sigma_e"], 1, FORCE_LMMSE)["spread"])
    threshold = int(np.median(spreads))
    thresholds = {(0, 1): [threshold] * 8}
    env = await start(dut, input_busy=0.1, thresholds=thresholds)

    async def body():
        env.watch_inputs()
        probe.job_id = env.job_id()
        await env.submit(probe)
        env.sink.pause = True
        env.send_job(probe, groups)
        kinds = ["K" if frame["group"].kbest else "L" for frame in env.model.frames]
        dut._log.info("threshold %d, detectors per group %s", threshold, "".join(kinds))
        assert "K" in kinds and "L" in kinds
        await env.cycles(3000)
        held = min(env.packets_in.values()) - len(env.received)
        dut._log.info("output stalled 3000 cycles with %d groups held in the block", held)
        env.set_pauses(output_busy=0.5)
        await env.drain()
        await env.check_registers()
        assert held >= 4, f"only {held} groups held in the block during the stall"

    await env.run(body(), 20000)


# Short case for the netlist


@cocotb.test()
async def lmmse_then_kbest16(dut):
    """One LMMSE job and one K=16 K-best job of two groups each. It uses the ports
    only, so that make gate can run it on the synthesized netlist."""
    env = await start(dut)

    async def body():
        lmmse = descriptor(env, modulation=2, det_mode=FORCE_LMMSE, group_count=2)
        kbest = descriptor(env, modulation=1, det_mode=FORCE_KBEST, k=16, group_count=2)
        await env.start_job(lmmse)
        await env.start_job(kbest)
        kinds = "".join("K" if frame["group"].kbest else "L" for frame in env.model.frames)
        assert kinds == "LLKK", f"model detectors {kinds}, expected LLKK"
        await env.drain()
        await env.check_registers()
        dut._log.info("%d frames bit-exact, detectors %s", len(env.received), kinds)

    await env.run(body(), 20000)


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
    "y_overflow": None,
    "malformed_resync": None,
    "stray_packet": None,
    "surplus_packet": None,
    "last_job_without_groups": None,
    "placeholders_then_submit": None,
    "duplicate_job_id": None,
    "queued_job_aborted": None,
    "queued_job_rejected": None,
    "abort_running": None,
    "abort_status_held": None,
    "abort_partial_input": None,
    "abort_context_wait": None,
    "abort_started_idle": None,
    "aborted_id_reused_packet_queued": None,
    "abort_all_then_clean": None,
    "meet_completion_push_pop": None,
    "meet_table_write": None,
    "meet_irq_cause": None,
    "meet_fault_counter": None,
    "meet_two_faults": None,
    "meet_duplicate_id": None,
    "meet_abort_last_status": None,
    "fault_capture_latency": None,
    "fault_capture_y_overflow": None,
    "fault_capture_abort": None,
    "fault_capture_rank_deficient_worst": None,
    "fault_capture_rank_deficient_re_held": None,
    "reset_mid_traffic": None,
    "reset_mid_traffic_one_cycle": None,
    "one_cycle_reset_kbest": None,
    "one_cycle_reset_lmmse": None,
    "submit_overflow": None,
    "throughput_64qam": None,
    "throughput_qpsk": None,
    "throughput_kbest8": None,
    "throughput_kbest16": None,
    "throughput_kbest16_then_lmmse": None,
    "long_backpressure": None,
    "re_buffer_full": None,
    "kbest_forced": None,
    "kbest_k_sequence": None,
    "kbest_mixed_backpressure": None,
    "lmmse_then_kbest16": None,
}


def sources():
    return [
        "rtl/pmd_hs.f",
        *pmd_sim.checker_sources(),
        "dv/macros/pmd_macros.f",
        "dv/tests/top/pmd_top_hs_tb.sv",
    ]


@pytest.mark.parametrize(
    "testcase",
    [
        pytest.param(name, marks=pytest.mark.known_issue(reason=reason)) if reason else name
        for name, reason in CASES.items()
    ],
)
def test_top_hs(testcase):
    pmd_sim.run(
        toplevel="pmd_top_hs_tb",
        sources=sources(),
        test_module="test_top_hs",
        build_name="top_hs",
        testcase=testcase,
    )

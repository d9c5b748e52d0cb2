"""DMA rules of the CPE transaction model"""

import numpy as np
import pytest

from pmd_cpe_env import StatusOrder
from pmd_model import cpe, fixed, txn
from pmd_model import packets as pk

RING_BASE = 0x4000


@pytest.fixture
def model():
    built = cpe.CpeModel()
    for bank in (0, 1):
        for modulation in range(3):
            built.write_labels(bank, modulation, *pk.label_words(*fixed.default_labels(modulation)))
            built.write_threshold(bank, modulation, [255] * 8)
    return built


def job(job_id, **fields):
    values = {"job_id": job_id, "layers": 3, "modulation": 1, "det_mode": 1, "sigma": 200}
    values.update({"group_rbs": 2, "group_count": 2})
    values.update(fields)
    descriptor = pk.Descriptor(**values)
    base = 0x100000 * job_id
    descriptor.channel_addr = fields.get("channel_addr", base)
    descriptor.re_addr = fields.get("re_addr", base + 0x20000)
    descriptor.llr_addr = fields.get("llr_addr", base + 0x40000)
    return descriptor


def groups_of(descriptor, seed=1):
    rng = np.random.default_rng(seed)
    out = []
    for _ in range(descriptor.group_count):
        h = rng.integers(-3000, 3000, size=(2, cpe.NR, descriptor.layers))
        y = rng.integers(-8000, 8000, size=(2, descriptor.res, cpe.NR))
        out.append((h[0], h[1], y[0], y[1]))
    return out


def load(model, descriptor, seed=1):
    groups = groups_of(descriptor, seed)
    for address, data in cpe.input_image(descriptor, groups):
        model.load(address, data)
    return groups


def records(model):
    return [(record.job_id, record.code, record.bad_groups) for record in map(pk.parse_completion, model.records)]


def status_at(lines, descriptor, index):
    return pk.parse_status(int.from_bytes(lines[cpe.status_address(descriptor, index)][:8], "little"))


def ring_setup(model, size, entries):
    model.write_ring_base(low=RING_BASE, high=0)
    model.write_ring_size(size)
    for index, descriptor in enumerate(entries):
        model.load(model.ring_entry(index), cpe.descriptor_bytes(descriptor.words()))
    model.write_ctrl(cpe.CTRL_RING_ENABLE)


def test_group_geometry():
    cases = [((2, 8, 2), 1152, 72), ((2, 1, 0), 48, 3), ((2, 3, 0), 144, 9), ((3, 5, 1), 720, 45)]
    for (rbs, layers, modulation), llrs, lines in cases:
        descriptor = pk.Descriptor(layers=layers, modulation=modulation, group_rbs=rbs)
        assert cpe.llr_count(descriptor) == llrs
        assert cpe.group_stride(descriptor) == 16 * lines + 16
    descriptor = pk.Descriptor(layers=1, modulation=0, group_rbs=2, llr_addr=0x1000)
    assert cpe.status_address(descriptor, 2) == 0x1000 + 2 * 64 + 48


def test_memory_reads_give_the_handset_packets(model):
    descriptor = job(1)
    groups = load(model, descriptor)
    for index, (h_re, h_im, y_re, y_im) in enumerate(groups):
        group = model._read_group(txn.Job(0, descriptor, descriptor.words()), index)
        assert pk.channel_payload(*group.h) == pk.channel_payload(h_re, h_im)
        assert pk.re_payload(*group.y) == pk.re_payload(y_re, y_im)


def test_cpe_validation(model):
    assert not model.submit(job(1, group_rbs=1).words())
    assert not model.submit(job(2, llr_addr=0x40008).words())
    assert not model.submit(job(3, layers=9).words())
    assert [fault.key() for fault in model.faults] == [(pk.FAULT_DESC_FIELD, job_id, 0) for job_id in (1, 2, 3)]
    assert records(model) == [(job_id, pk.JOB_DESC_ERROR, 0) for job_id in (1, 2, 3)]


def test_llr_lines_match_the_stream_frames(model):
    descriptor = job(1, layers=8, modulation=2)
    groups = load(model, descriptor)
    model.submit(descriptor.words())
    lines = model.expected_lines()
    for index, group in enumerate(groups):
        result = fixed.detect_group(*group, descriptor.sigma, 2, det_mode=1, build="cpe", job_id=1, group_index=index)
        values = bytes(int(value) & 0xFF for value in np.ravel(result["llr"]))
        base = cpe.group_base(descriptor, index)
        stored = b"".join(lines[base + 16 * line] for line in range(cpe.llr_lines(descriptor)))
        assert stored == values + bytes(-len(values) % 16)
        assert status_at(lines, descriptor, index).word() == result["status"]["word"]
    assert records(model) == [(1, pk.JOB_OK, 0)]


def test_ring_fetch_and_wrap(model):
    entries = [job(job_id, group_count=1) for job_id in (1, 2, 3)]
    for descriptor in entries:
        load(model, descriptor, descriptor.job_id)
    ring_setup(model, 1, entries[:1])
    model.write_tail(1)
    assert model.ring["head"] == 1
    model.load(model.ring_entry(1), cpe.descriptor_bytes(entries[1].words()))
    model.write_tail(0)
    assert model.ring["head"] == 0, "size 1 counts entries modulo 2"
    model.load(model.ring_entry(0), cpe.descriptor_bytes(entries[2].words()))
    model.write_tail(1)
    assert model.ring["head"] == 1 and model.ring_entry(1) == RING_BASE
    assert records(model) == [(1, 0, 0), (2, 0, 0), (3, 0, 0)]


def test_ring_waits_for_a_slot(model):
    entries = [job(job_id, group_count=1) for job_id in range(1, 7)]
    for descriptor in entries:
        load(model, descriptor, descriptor.job_id)
    ring_setup(model, 8, entries)
    model.write_tail(6)
    assert model.ring["head"] == 4 and model.slots_in_use() == 4
    model.pop()
    assert model.ring["head"] == 5
    model.write_ctrl(0)
    model.pop()
    assert model.ring["head"] == 5, "a cleared RING_ENABLE stops fetches"
    model.write_ctrl(cpe.CTRL_RING_ENABLE)
    assert model.ring["head"] == 6


def test_base_or_size_write_clears_the_head(model):
    entries = [job(job_id, group_count=1) for job_id in (1, 2)]
    for descriptor in entries:
        load(model, descriptor, descriptor.job_id)
    ring_setup(model, 4, entries)
    for write in (
        lambda: model.write_ring_base(low=RING_BASE),
        lambda: model.write_ring_base(high=0),
        lambda: model.write_ring_size(4),
    ):
        model.write_tail(2)
        assert model.ring["head"] == 2
        model.pop()
        model.pop()
        model.write_ctrl(0)
        write()
        assert model.ring["head"] == 0
        model.write_tail(0)
        model.write_ctrl(cpe.CTRL_RING_ENABLE)
    assert model.ring["head"] == 0 and len(model.jobs) == 6


def test_ring_tail_upper_bits_ignored(model):
    entries = [job(job_id, group_count=1) for job_id in (1, 2, 3)]
    for descriptor in entries:
        load(model, descriptor, descriptor.job_id)
    ring_setup(model, 4, entries)
    print("RING_SIZE 4: RING_TAIL 0x1F8 equals RING_HEAD 0 modulo 8")
    model.write_tail(0x1F8)
    assert model.ring["head"] == 0 and not model.jobs, "the upper tail bits made the ring look full"
    assert model.ring["tail"] == 0x1F8, "RING_TAIL keeps bits 8:0 as written"
    print("RING_TAIL 0x1FA and 0x43 fetch entries 0 to 2")
    model.write_tail(0x1FA)
    assert model.ring["head"] == 2
    model.write_tail(0x43)
    assert model.ring["head"] == 3
    print("bits above 8 are dropped on the write")
    model.write_tail(0xFFFFFE03)
    assert model.ring["tail"] == 0x003 and model.ring["head"] == 3
    assert records(model) == [(1, 0, 0), (2, 0, 0), (3, 0, 0)]


def test_ring_size_not_a_power_of_two(model):
    ring_setup(model, 3, [job(1)])
    model.write_tail(1)
    assert model.ring["head"] == 0 and not model.jobs


def test_descriptor_read_error_halts(model):
    entries = [job(1, group_count=1), job(2, group_count=1)]
    for descriptor in entries:
        load(model, descriptor, descriptor.job_id)
    ring_setup(model, 4, entries)
    entry = model.ring_entry(1)
    model.read_errors.append((entry + 32, entry + 48, cpe.SLVERR))
    model.write_tail(2)
    assert model.ring["halted"] and model.ring["head"] == 1
    assert model.faults[-1].key() == (pk.FAULT_RING_FETCH, 0, 1)
    model.clear_halted()
    assert model.ring["halted"] and model.ring_halts == [1, 1], "the same entry is read again"
    model.read_errors.clear()
    model.clear_halted()
    assert model.ring["head"] == 2 and records(model) == [(1, 0, 0), (2, 0, 0)]


def test_read_error_makes_a_bus_error_group(model):
    descriptor = job(1, group_count=3)
    load(model, descriptor)
    model.read_errors.append((descriptor.re_addr + 16 * 50, descriptor.re_addr + 16 * 51, cpe.DECERR))
    model.submit(descriptor.words())
    lines = model.expected_lines()
    status = status_at(lines, descriptor, 1)
    assert (status.code, status.flags, status.exponent, status.input_sat_count, status.llr_sat_count) == (3, 0, 0, 0, 0)
    base = cpe.group_base(descriptor, 1)
    assert all(lines[base + 16 * line] == bytes(16) for line in range(cpe.llr_lines(descriptor)))
    assert status_at(lines, descriptor, 0).code == status_at(lines, descriptor, 2).code == pk.GROUP_OK
    assert records(model) == [(1, pk.JOB_BUS_ERROR, 1)]
    assert model.count_range(pk.FAULT_BUS_ERROR) == (1, 1)
    assert model.faults[0].key() == (pk.FAULT_BUS_ERROR, 1, 1)


def test_write_error_on_llrs_keeps_the_status_fields(model):
    descriptor = job(1, group_count=2)
    load(model, descriptor)
    clean = cpe.CpeModel()
    clean.labels, clean.thresholds = model.labels, model.thresholds
    load(clean, descriptor)
    clean.submit(descriptor.words())
    failing = cpe.group_base(descriptor, 0) + 32
    model.write_errors.append((failing, failing + 16, cpe.SLVERR))
    model.submit(descriptor.words())
    lines, reference = model.expected_lines(), clean.expected_lines()
    assert failing not in lines
    status, original = status_at(lines, descriptor, 0), status_at(reference, descriptor, 0)
    assert status.code == pk.GROUP_BUS_ERROR
    kept = (status.flags, status.exponent, status.llr_sat_count)
    assert kept == (original.flags, original.exponent, original.llr_sat_count)
    assert records(model) == [(1, pk.JOB_BUS_ERROR, 1)]
    assert model.stats["lmmse"] == 1 and model.stats["res_all"] == 2 * descriptor.res


def test_write_error_on_a_status_block(model):
    descriptor = job(1, group_count=2)
    load(model, descriptor)
    failing = cpe.status_address(descriptor, 1)
    model.write_errors.append((failing, failing + 16, cpe.SLVERR))
    model.submit(descriptor.words())
    assert failing not in model.expected_lines()
    assert records(model) == [(1, pk.JOB_BUS_ERROR, 1)]
    assert model.faults[-1].key() == (pk.FAULT_BUS_ERROR, 1, 1)


def test_queued_abort_reads_nothing(model):
    first, middle, last = job(1), job(2), job(3)
    for descriptor in (first, middle, last):
        load(model, descriptor, descriptor.job_id)
    model.reads_held = True
    for descriptor in (first, middle, last):
        model.submit(descriptor.words())
    assert model.abort(2)["found"] == 1
    model.release_reads()
    assert records(model) == [(1, 0, 0), (2, pk.JOB_ABORTED, 0), (3, 0, 0)]
    assert [frame["job_id"] for frame in model.frames] == [1, 1, 3, 3]


def aborted_memory(model, descriptor, whole, closed_lines, lone):
    """Lines an aborted job could write: whole groups, one closed group, lone status blocks."""
    written = {}
    frames = [frame for frame in model.frames if frame["job_id"] == descriptor.job_id]
    for frame in frames[:whole]:
        written.update(frame["lines"])
    position = whole
    for index, group_frame in enumerate(frames[position : position + 1 + lone]):
        group_index = group_frame["group"].group_index
        abort_status = pk.Status(pk.GROUP_ABORTED, 0, descriptor.job_id, group_index, 0, 0, 0)
        written[group_frame["status_address"]] = cpe.status_line(abort_status.word())
        if index == 0:
            for address in group_frame["llr_addresses"][:closed_lines]:
                written[address] = group_frame["lines"][address]
            if closed_lines:
                last = group_frame["llr_addresses"][closed_lines - 1]
                written[last] = written[last][:8] + bytes(8)
    return written


def test_abort_of_a_running_job_settles_from_memory(model):
    descriptor = job(1, group_count=5)
    following = job(2, group_count=1)
    for item in (descriptor, following):
        load(model, item, item.job_id)
        model.submit(item.words())
    assert model.abort_running(1)["found"] == 1
    written = aborted_memory(model, descriptor, whole=1, closed_lines=2, lone=1)
    acknowledged = {cpe.status_address(descriptor, 0)}
    with pytest.raises(txn.NotModeled):
        model.pop()
    assert model.settle_abort(1, written, acknowledged) == (1, 2, 2, 2)
    codes = [frame["group"].code for frame in model.frames if not frame.get("dropped")]
    assert codes == [0, 2, 2, 0]
    assert records(model)[:1] == [(1, 0, 0)] and pk.parse_completion(model.pop()).code == pk.JOB_ABORTED
    assert model.stats["res_all"] == 4 * descriptor.res and model.stats["lmmse"] == 2
    assert model.count_range(pk.FAULT_PKT_STRAY) == (0, 0), "the flush after an abort raises no PKT_STRAY"


def test_read_error_of_a_group_never_read_may_stay_unraised(model):
    descriptor = job(1, group_count=3)
    load(model, descriptor)
    model.read_errors.append((descriptor.re_addr + 16 * 40, descriptor.re_addr + 16 * 41, cpe.SLVERR))
    model.submit(descriptor.words())
    assert model.abort_running(1)["found"] == 1
    assert model.settle_abort(1, {}, set()) == (0, 0, 3, 0)
    assert model.count_range(pk.FAULT_BUS_ERROR) == (0, 1)
    assert (pk.FAULT_BUS_ERROR, 1, 0) in model.fault_keys()
    assert model.pop() == pk.Completion(1, pk.JOB_ABORTED, 1, 0).word()


def test_abort_settle_rejects_a_group_left_out(model):
    descriptor = job(1, group_count=4)
    load(model, descriptor)
    model.submit(descriptor.words())
    model.abort_running(1)
    written = aborted_memory(model, descriptor, whole=1, closed_lines=0, lone=2)
    del written[cpe.status_address(descriptor, 2)]
    with pytest.raises(AssertionError, match="not in order"):
        model.settle_abort(1, written, set())


def test_abort_settle_rejects_a_late_whole_group(model):
    descriptor = job(1, group_count=3)
    load(model, descriptor)
    model.submit(descriptor.words())
    model.abort_running(1)
    written = aborted_memory(model, descriptor, whole=0, closed_lines=1, lone=2)
    with pytest.raises(AssertionError, match="left whole"):
        model.settle_abort(1, written, {cpe.status_address(descriptor, 0)})


# Status block order of the port monitor


def status_order(aborted=False):
    llr_lines = [0x1000, 0x1010, 0x1020]
    order = StatusOrder(lambda address: (llr_lines, aborted) if address == 0x1030 else None)
    return order, llr_lines


def test_status_order_checker_fires():
    # A status block issued before the last LLR burst of its group, so before its response
    order, lines = status_order()
    assert order.burst(lines[0], 2) == []
    order.response(lines[0], 2)
    errors = order.burst(0x1030, 1)
    print(f"status block before the last LLR burst: {errors}")
    assert len(errors) == 1 and "before the responses of 1 LLR lines" in errors[0]

    # The last LLR burst issued but not yet answered
    order, lines = status_order()
    assert order.burst(lines[0], 2) == [] and order.burst(lines[2], 1) == []
    order.response(lines[0], 2)
    errors = order.burst(0x1030, 1)
    print(f"status block before the last response: {errors}")
    assert len(errors) == 1

    # An LLR burst of a closed group
    order, lines = status_order(aborted=True)
    assert order.burst(lines[0], 1) == []
    order.response(lines[0], 1)
    assert order.burst(0x1030, 1) == [], "an aborted group closed after its first line was refused"
    errors = order.burst(lines[1], 2)
    print(f"LLR burst after the status block of an aborted group: {errors}")
    assert len(errors) == 1 and "after the status block" in errors[0]


def test_status_order_passes_in_order():
    order, lines = status_order()
    assert order.burst(lines[0], 2) == [] and order.burst(lines[2], 1) == []
    order.response(lines[0], 2)
    order.response(lines[2], 1)
    assert order.burst(0x1030, 1) == []
    order.response(0x1030, 1)
    assert order.burst(0x2000, 16) == [], "a burst of another buffer was refused"
    print("status block after every LLR response passes")

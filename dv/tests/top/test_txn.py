"""Job rules of the transaction model"""

import re

import numpy as np
import pytest

from pmd_model import fixed, txn
from pmd_model import packets as pk


@pytest.fixture
def model():
    built = txn.Model()
    for bank in (0, 1):
        for modulation in range(3):
            built.write_labels(bank, modulation, *pk.label_words(*fixed.default_labels(modulation)))
            built.write_threshold(bank, modulation, [255] * 8)
    return built


def job(job_id, **fields):
    values = {"job_id": job_id, "layers": 2, "modulation": 1, "det_mode": 1, "sigma": 200, "group_count": 2}
    values.update(fields)
    return pk.Descriptor(**values)


def group_data(descriptor, seed):
    rng = np.random.default_rng(seed)
    h = rng.integers(-3000, 3000, size=(2, pk.NR, descriptor.layers))
    y = rng.integers(-8000, 8000, size=(2, descriptor.res, pk.NR))
    return h[0], h[1], y[0], y[1]


def send_group(model, descriptor, index, seed=None, skip=()):
    h_re, h_im, y_re, y_im = group_data(descriptor, index if seed is None else seed)
    if "ch" not in skip:
        model.send("ch", pk.channel_packet(descriptor.job_id, index, h_re, h_im))
    if "re" not in skip:
        model.send("re", pk.re_packet(descriptor.job_id, index, y_re, y_im))


def codes(model):
    return [(frame["job_id"], frame["group_index"], frame["group"].code) for frame in model.frames]


def records(model):
    return [(record.job_id, record.code, record.bad_groups) for record in map(pk.parse_completion, model.records)]


def test_descriptor_round_trip():
    original = job(7, k=13, det_mode=2, bank=1, gain=300, clip=90, group_rbs=3, group_count=999)
    assert pk.Descriptor.from_words(original.words()) == original


def test_validation_order(model):
    assert not model.submit(job(5).words())
    assert not model.submit(job(5, clip=0).words())
    assert not model.submit(job(5).words())
    assert not model.submit(job(6, group_count=0).words())
    assert [(fault.code, fault.job_id) for fault in model.faults] == [
        (pk.FAULT_DESC_FIELD, 5),
        (pk.FAULT_DESC_DUP_ID, 5),
        (pk.FAULT_DESC_FIELD, 6),
    ]
    assert model.submit(job(8).words()), "a fifth submit with every slot held is refused"
    assert model.submit_overflow


def test_placeholder_waits_for_earlier_jobs(model):
    model.submit(job(1).words())
    model.submit(job(2, layers=0).words())
    assert records(model) == []
    send_group(model, job(1), 0)
    send_group(model, job(1), 1)
    assert records(model) == [(1, pk.JOB_OK, 0), (2, pk.JOB_DESC_ERROR, 0)]


def test_stray_packet_harms_no_job(model):
    first, second = job(1), job(2, layers=1)
    model.submit(first.words())
    model.submit(second.words())
    send_group(model, first, 0)
    model.send("ch", pk.channel_packet(99, 0, *group_data(first, 0)[:2]))
    send_group(model, first, 1)
    send_group(model, second, 0)
    send_group(model, second, 1)
    assert [code for *_, code in codes(model)] == [pk.GROUP_OK] * 4
    assert model.count_range(pk.FAULT_PKT_STRAY) == (1, 1)


def test_missing_group_and_early_end(model):
    first, second = job(1, group_count=3), job(2)
    model.submit(first.words())
    model.submit(second.words())
    send_group(model, first, 0)
    send_group(model, first, 2)
    send_group(model, second, 0)
    send_group(model, second, 1)
    assert codes(model) == [
        (1, 0, pk.GROUP_OK),
        (1, 1, pk.GROUP_MALFORMED),
        (1, 2, pk.GROUP_OK),
        (2, 0, pk.GROUP_OK),
        (2, 1, pk.GROUP_OK),
    ]
    assert records(model) == [(1, pk.JOB_GROUP_ERROR, 1), (2, pk.JOB_OK, 0)]


def test_packet_of_a_queued_job_ends_the_running_one(model):
    first, second = job(1, group_count=3), job(2)
    model.submit(first.words())
    model.submit(second.words())
    send_group(model, first, 0)
    send_group(model, second, 0)
    send_group(model, second, 1)
    assert [code for *_, code in codes(model)] == [0, 1, 1, 0, 0]
    assert model.count_range(pk.FAULT_PKT_HEADER) == (2, 2)


def test_wrong_length_is_malformed_and_read_to_tlast(model):
    descriptor = job(3)
    model.submit(descriptor.words())
    h_re, h_im, y_re, y_im = group_data(descriptor, 0)
    model.send("ch", pk.channel_packet(3, 0, h_re, h_im) + [0, 0])
    model.send("re", pk.re_packet(3, 0, y_re, y_im))
    send_group(model, descriptor, 1)
    assert [code for *_, code in codes(model)] == [pk.GROUP_MALFORMED, pk.GROUP_OK]
    malformed = model.frames[0]["beats"]
    assert len(malformed) == pk.llr_data_beats(descriptor.res, 2, 4) + 1
    assert all(word == 0 for word, user, last in malformed[:-1])
    assert model.count_range(pk.FAULT_PKT_LENGTH) == (1, 1)


def test_aborted_queued_job_drops_its_packets(model):
    first, middle, last = job(1), job(2), job(3)
    for descriptor in (first, middle, last):
        model.submit(descriptor.words())
    assert model.abort(2) == {"done": 1, "found": 1, "job_id": 2}
    for descriptor in (first, middle, last):
        send_group(model, descriptor, 0)
        send_group(model, descriptor, 1)
    assert [job_id for job_id, *_ in codes(model)] == [1, 1, 3, 3]
    assert records(model) == [(1, pk.JOB_OK, 0), (2, pk.JOB_ABORTED, 0), (3, pk.JOB_OK, 0)]
    assert model.count_range(pk.FAULT_PKT_STRAY) == (4, 4)
    assert model.abort(2)["found"] == 0, "an abort after the job's record is not found"
    assert model.abort(77)["found"] == 0


def test_slot_released_by_pop(model):
    for job_id in range(1, 5):
        model.submit(job(job_id, layers=0).words())
    assert model.submit(job(9).words())
    assert pk.parse_completion(model.pop()).job_id == 1
    assert not model.submit(job(9).words())


def test_group_waits_for_both_headers(model):
    descriptor = job(4, group_count=3)
    model.submit(descriptor.words())
    send_group(model, descriptor, 1, skip=("re",))
    assert codes(model) == [], "decided with one stream's header only"
    send_group(model, descriptor, 0, skip=("ch",))
    send_group(model, descriptor, 1, skip=("ch",))
    send_group(model, descriptor, 2)
    assert [code for *_, code in codes(model)] == [pk.GROUP_MALFORMED, pk.GROUP_OK, pk.GROUP_OK]
    assert model.count_range(pk.FAULT_PKT_STRAY) == (0, 0)
    assert model.count_range(pk.FAULT_PKT_HEADER) == (1, 1)


def test_abort_not_found_cases(model):
    model.submit(job(1).words())
    model.submit(job(1, clip=0).words())
    model.submit(job(2, layers=0).words())
    model.submit(job(3).words())
    assert model.abort(2)["found"] == 0, "an ID held only by a placeholder"
    assert model.abort(3)["found"] == 1
    assert model.abort(3)["found"] == 0, "a job already aborted"


def frame_beats(model, job_id):
    return [frame["beats"] for frame in model.frames if frame["job_id"] == job_id]


def aborted_beat(job_id, group_index):
    return (pk.Status(pk.GROUP_ABORTED, 0, job_id, group_index, 0, 0, 0).word(), 1, 1)


def test_abort_of_a_partly_read_job(model):
    running, following = job(1, group_count=4), job(2)
    model.submit(running.words())
    model.submit(following.words())
    send_group(model, running, 0)
    send_group(model, running, 1)
    send_group(model, running, 2, skip=("re",))
    assert codes(model) == [], "groups detected before the job's input ended"
    assert model.abort_started(1)["found"] == 1
    assert [group for _, group, _ in codes(model)] == [0, 1], "groups read before the abort are not held"
    assert model.count_range(pk.FAULT_PKT_STRAY) == (0, 0), "a packet of the job queued at the abort was counted"

    # Later packets of the job are stray, and the job behind runs
    send_group(model, running, 3)
    send_group(model, following, 0)
    send_group(model, following, 1)
    assert model.count_range(pk.FAULT_PKT_STRAY) == (2, 2)
    assert [job_id for job_id, *_ in codes(model)] == [1, 1, 2, 2]

    # Group 0 left whole, group 1 was closed, and nothing else of the job is held
    predicted = frame_beats(model, 1)
    seen = [predicted[0], predicted[1][:2] + [aborted_beat(1, 1)]]
    assert model.settle_abort(1, seen, 1, most=2) == 1
    assert records(model)[0] == (1, pk.JOB_ABORTED, 1)
    assert model.stats["res_all"] == 4 * running.res


def test_abort_drops_groups_never_given_a_context(model):
    running = job(1, group_count=3)
    model.submit(running.words())
    for index in range(3):
        send_group(model, running, index)
    model.abort_started(1)
    before = dict(model.stats)
    model.settle_abort(1, [[aborted_beat(1, 0)]], 0, most=2)
    assert [group for _, group, _ in codes(model)] == [0]
    assert records(model) == [(1, pk.JOB_ABORTED, 1)]
    assert model.stats["res_all"] == before["res_all"] - 2 * running.res
    assert model.stats["lmmse"] == before["lmmse"] - 3


# Each case breaks one abort rule and must fail on that rule, not on another
ABORT_RULES = {
    "within the rules": None,
    "too many": "3 frames, expected 1 to 2",
    "whole differs": "group 0 left before the abort and differs",
    "flags": "carries flags, exponent or counts",
    "data after the closed group": "data beats after the closed group",
    "out of order": "expected ABORTED for group 1",
}


@pytest.mark.parametrize("case", ABORT_RULES)
def test_abort_outcomes_outside_the_rules(model, case):
    running = job(1, group_count=3)
    model.submit(running.words())
    for index in range(3):
        send_group(model, running, index)
    model.abort_started(1)
    predicted = frame_beats(model, 1)
    seen = [predicted[0], [aborted_beat(1, 1)], [aborted_beat(1, 2)]]
    most, whole = 3, 1
    if case == "too many":
        most = 2
    elif case == "whole differs":
        seen[0] = [(predicted[0][0][0] ^ 1, 0, 0)] + predicted[0][1:]
    elif case == "flags":
        seen[1] = [(aborted_beat(1, 1)[0] | 1 << 8, 1, 1)]
    elif case == "data after the closed group":
        seen[2] = [predicted[2][0], aborted_beat(1, 2)]
    elif case == "out of order":
        seen[1], seen[2] = seen[2], seen[1]
    rule = ABORT_RULES[case]
    if rule is None:
        assert model.settle_abort(1, seen, whole, most) == whole
        return
    with pytest.raises(AssertionError, match=re.escape(rule)):
        model.settle_abort(1, seen, whole, most)


def test_stray_faults_of_an_aborted_job(model):
    model.stray_faults(5, [3, 3, 2], certain=2)
    assert model.count_range(pk.FAULT_PKT_STRAY) == (2, 3)
    assert (pk.FAULT_PKT_STRAY, 5, 2) in model.fault_keys()

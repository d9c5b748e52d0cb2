"""Handset transaction model"""

import collections
import dataclasses

import numpy as np

from . import fixed
from . import packets as pk


class NotModeled(Exception):
    """A request whose outcome depends on timing that the model does not follow."""


@dataclasses.dataclass
class Fault:
    code: int
    job_id: int
    group_index: int

    def key(self):
        return (self.code, self.job_id, self.group_index)

    def __str__(self):
        return f"{pk.FAULT_NAMES.get(self.code, self.code)} job {self.job_id} group {self.group_index}"


@dataclasses.dataclass
class Group:
    job_id: int
    group_index: int
    code: int
    h: tuple = None
    y: tuple = None
    frame: list = None
    status: pk.Status = None
    kbest: bool = False


@dataclasses.dataclass
class Job:
    number: int
    descriptor: pk.Descriptor
    image: list
    placeholder: bool = False
    completion_code: int = pk.JOB_OK
    started: bool = False
    input_done: bool = False
    next_group: int = 0
    groups: list = dataclasses.field(default_factory=list)
    record: int = None
    popped: bool = False
    aborted: bool = False

    @property
    def job_id(self):
        return self.descriptor.job_id


class Stream:
    def __init__(self, name, kind):
        self.name = name
        self.kind = kind
        self.packets = collections.deque()

    def head(self):
        return pk.parse_header(self.packets[0][0]) if self.packets else None


class Model:
    """Register, stream and job rules of the handset, with fixed.py for the arithmetic.

    Feed it every APB request and every packet in the order the testbench makes them,
    and submit a job before any of its packets is sent. It then predicts the LLR
    stream frame by frame, the completion records, the faults and their counters.
    """

    def __init__(self, nr=pk.NR, build="hs"):
        self.nr = nr
        self.build = build
        self.reset()
        self.thresholds = {}
        self.labels = {}

    def reset(self):
        """Block reset. The threshold and bit-label tables keep their contents."""
        self.jobs = []
        self.streams = {"ch": Stream("ch", pk.TYPE_CHANNEL), "re": Stream("re", pk.TYPE_RE)}
        self.frames = []
        self.records = []
        self.faults = []
        self.counts = collections.defaultdict(lambda: [0, 0])
        self.popped = 0
        self.submit_overflow = False
        self.clear_stats()

    def clear_stats(self):
        self.stats = {"lmmse": 0, "kbest": 0, "res_ok": 0, "res_all": 0, "jobs": 0}

    # Tables

    def write_threshold(self, bank, modulation, values):
        self.thresholds[(bank, modulation)] = [int(value) & 0xFF for value in values]

    def write_labels(self, bank, modulation, axis_word, map_word):
        self.labels[(bank, modulation)] = (axis_word & 0xFFFFFFFF, map_word & 0xFFFFFFFF)

    # Faults

    def _fault(self, code, job_id, group_index, low=1, high=1):
        self.faults.append(Fault(code, job_id, group_index))
        self.counts[code][0] += low
        self.counts[code][1] += high

    def count_range(self, code):
        low, high = self.counts.get(code, (0, 0))
        return low, high

    def fault_keys(self):
        return {fault.key() for fault in self.faults}

    def set_count(self, code, value):
        """A FAULT_COUNT write and the increments around it left the counter at value."""
        self.counts[code] = [value, value]

    def clear_faults(self):
        """Firmware cleared the capture register and every counter."""
        self.faults = []
        self.counts = collections.defaultdict(lambda: [0, 0])

    # Job queue

    def held(self):
        return [job for job in self.jobs if not job.popped]

    def slots_in_use(self):
        return len(self.held())

    def submit(self, image):
        """JOB_SUBMIT with the staged image. Returns True when the write gets PSLVERR."""
        if self.slots_in_use() >= pk.SLOTS:
            self.submit_overflow = True
            return True
        descriptor = pk.Descriptor.from_words(image)
        job = Job(len(self.jobs), descriptor, list(image))
        if descriptor.field_fault(self.nr, cpe=self.build == "cpe"):
            job.placeholder, job.completion_code = True, pk.JOB_DESC_ERROR
            self._fault(pk.FAULT_DESC_FIELD, descriptor.job_id, 0)
        elif any(other.job_id == descriptor.job_id for other in self.held()):
            job.placeholder, job.completion_code = True, pk.JOB_DESC_ERROR
            self._fault(pk.FAULT_DESC_DUP_ID, descriptor.job_id, 0)
        self.jobs.append(job)
        self.advance()
        return False

    def abort(self, job_id):
        """ABORT write. Returns the expected ABORT_STATUS fields."""
        for job in self.held():
            if job.job_id != job_id or job.record is not None or job.placeholder or job.aborted:
                continue
            if job.started:
                raise NotModeled(f"abort of job {job_id}, which has started")
            job.placeholder, job.completion_code = True, pk.JOB_ABORTED
            self._fault(pk.FAULT_ABORTED, job_id, 0)
            self.advance()
            return {"done": 1, "found": 1, "job_id": job_id}
        return {"done": 1, "found": 0, "job_id": job_id}

    def abort_started(self, job_id):
        """ABORT of a job that ingest has started.

        Ingest ends the job's input at once, so the groups read so far are detected
        here, and packets of the job that the model still queues are dropped without a
        fault. The block may instead take some of them as STRAY, which the caller counts
        with stray_faults. Which groups are still held in the block depends on timing,
        so the job's frames are held back from comparison until settle_abort is given
        the frames seen.
        """
        job = next((job for job in self.held() if job.job_id == job_id and not job.placeholder), None)
        if job is None or not job.started:
            raise NotModeled(f"job {job_id} is not a started job")
        if not job.input_done:
            for stream in self.streams.values():
                kept = [words for words in stream.packets if pk.parse_header(words[0]).job_id != job_id]
                stream.packets = collections.deque(kept)
            job.input_done = True
            self._detect(job)
        job.aborted = True
        job.completion_code = pk.JOB_ABORTED
        self._fault(pk.FAULT_ABORTED, job_id, 0)
        for frame in self.frames:
            if frame["group"] in job.groups:
                frame["settled"] = False
        if job.record is not None:
            self._rewrite_record(job)
        self.advance()
        return {"done": 1, "found": 1, "job_id": job_id}

    def stray_faults(self, job_id, group_indices, certain):
        """PKT_STRAY faults of packets of an aborted job that the model dropped silently.

        certain of them are STRAY for sure, and the others may instead have been read
        before the abort acted.
        """
        for index, group_index in enumerate(group_indices):
            self._fault(pk.FAULT_PKT_STRAY, job_id, group_index, int(index < certain), 1)

    def settle_abort(self, job_id, seen, whole, most=None):
        """Check the frames seen for an aborted started job and take them as expected.

        seen holds one list of (data, user, last) beats per frame not yet compared, and
        whole counts those whose status beat was offered before the abort acted. Those
        leave as predicted. The rest of the groups that held a context follow in order:
        at most one group closed with its data beats so far, then one-beat ABORTED
        status frames. Groups beyond them were never handed a context, and most bounds
        their number from what ingest had read. Returns the number of whole groups.
        """
        job = next(job for job in self.jobs if job.job_id == job_id and job.aborted)
        predicted = [frame for frame in self.frames if frame["group"] in job.groups and not frame.get("settled", True)]
        limit = len(predicted) if most is None else min(most, len(predicted))
        assert whole <= len(seen) <= limit, (
            f"job {job_id}: {len(seen)} frames, expected {whole} to {limit} ({len(predicted)} groups read by the model)"
        )
        for index in range(whole):
            assert seen[index] == predicted[index]["beats"], f"job {job_id}: group {index} left before the abort and differs"
        for index in range(whole, len(seen)):
            frame, want = seen[index], predicted[index]
            status = pk.parse_status(frame[-1][0])
            where = f"job {job_id} frame {index}"
            assert frame[-1][1:] == (1, 1), f"{where}: last beat is not a status beat"
            assert all(beat[1:] == (0, 0) for beat in frame[:-1]), f"{where}: tuser or tlast inside the data beats"
            fields = (status.code, status.job_id, status.group_index)
            assert fields == (pk.GROUP_ABORTED, job_id, want["group_index"]), (
                f"{where}: status {status}, expected ABORTED for group {want['group_index']}"
            )
            assert status.word() == pk.Status(pk.GROUP_ABORTED, 0, job_id, want["group_index"], 0, 0, 0).word(), (
                f"{where}: ABORTED status beat carries flags, exponent or counts: {status}"
            )
            assert status.reserved == 0, f"{where}: reserved status bits set"
            data = frame[:-1]
            if index > whole:
                assert not data, f"{where}: {len(data)} data beats after the closed group"
            else:
                assert data == want["beats"][: len(data)], f"{where}: closed group's data beats differ"

        # Take the aborted groups as seen
        for index, frame in enumerate(seen):
            group = predicted[index]["group"]
            if index >= whole:
                self._uncount(job, group)
                group.code = pk.GROUP_ABORTED
                group.status = pk.parse_status(frame[-1][0])
            predicted[index]["beats"] = list(frame)
            predicted[index]["settled"] = True

        # Drop the groups that never held a context
        for frame in predicted[len(seen) :]:
            group = frame["group"]
            self._uncount(job, group)
            self.stats["res_all"] -= job.descriptor.res
            job.groups = [other for other in job.groups if other is not group]
            self.frames = [other for other in self.frames if other is not frame]
        self._rewrite_record(job)
        return whole

    def _rewrite_record(self, job):
        """Replace a pushed record of an aborted job with its final code and count."""
        bad = sum(group.code != pk.GROUP_OK for group in job.groups)
        record = pk.Completion(1, pk.JOB_ABORTED, job.job_id, bad).word()
        if job.record in self.records:
            self.records[self.records.index(job.record)] = record
        job.record = record

    def _uncount(self, job, group):
        """Take back what a predicted OK group added to the statistics, and refuse a
        group whose faults would then depend on how far it got."""
        group_faults = {pk.FAULT_SIGMA_ZERO, pk.FAULT_RANK_DEFICIENT, pk.FAULT_ZERO_LAYER, pk.FAULT_INPUT_SAT}
        if any(
            fault.code in group_faults and (fault.job_id, fault.group_index) == (job.job_id, group.group_index)
            for fault in self.faults
        ):
            raise NotModeled(f"aborted group {group.group_index} of job {job.job_id} raised a group fault")
        if group.code == pk.GROUP_OK:
            self.stats["kbest" if group.kbest else "lmmse"] -= 1
            self.stats["res_ok"] -= job.descriptor.res

    def pop(self):
        """COMPLETION read. Returns the record expected once it has been pushed."""
        pending = [job for job in self.jobs if job.record is not None and not job.popped]
        if not pending:
            return 0
        job = pending[0]
        job.popped = True
        self.popped += 1
        return job.record

    def pending_records(self):
        return [job.record for job in self.jobs if job.record is not None and not job.popped]

    # Streams

    def send(self, stream, words):
        """Queue one packet (header first, tlast on the last word) on "ch" or "re"."""
        self.streams[stream].packets.append(list(words))
        self.advance()

    def _expected_job(self):
        for job in self.jobs:
            if job.placeholder or job.input_done:
                continue
            return job
        return None

    def _classify(self, stream, job):
        header = stream.head()
        if header.kind != stream.kind:
            return "stray"
        if header.job_id == job.job_id:
            if header.group_index == job.next_group:
                return "match"
            if header.group_index > job.next_group:
                return "ahead"
            return "stray"
        behind = self.jobs[job.number + 1 :]
        if any(other.job_id == header.job_id and not other.placeholder and not other.popped for other in behind):
            return "ahead"
        return "stray"

    def _finish_group(self, job, group):
        job.groups.append(group)
        job.next_group += 1
        if job.next_group == job.descriptor.group_count:
            job.input_done = True
            self._detect(job)

    def advance(self):
        """Run ingest over the queued packets, then push the records that are due."""
        while True:
            job = self._expected_job()
            if job is None:
                break
            job.started = True
            descriptor = job.descriptor

            # Drop stray packets at the heads
            heads = {}
            for name, stream in self.streams.items():
                while stream.packets and self._classify(stream, job) == "stray":
                    header = stream.head()
                    stream.packets.popleft()
                    self._fault(pk.FAULT_PKT_STRAY, header.job_id, header.group_index)
                heads[name] = self._classify(stream, job) if stream.packets else None
            if None in heads.values():
                break

            # A packet ahead ends the expected group
            if "ahead" in heads.values():
                for name, state in heads.items():
                    if state == "match":
                        self.streams[name].packets.popleft()
                self._fault(pk.FAULT_PKT_HEADER, job.job_id, job.next_group)
                self._finish_group(job, Group(job.job_id, job.next_group, pk.GROUP_MALFORMED))
                continue

            # Read the group and check both lengths
            channel = self.streams["ch"].packets.popleft()
            received = self.streams["re"].packets.popleft()
            expected = {
                "ch": pk.channel_beats(descriptor.layers, self.nr),
                "re": pk.re_beats(descriptor.res, self.nr),
            }
            bad = 0
            for name, words in (("ch", channel), ("re", received)):
                header = pk.parse_header(words[0])
                bad += header.beats != expected[name] or len(words) - 1 != expected[name]
            if bad:
                self._fault(pk.FAULT_PKT_LENGTH, job.job_id, job.next_group, 1, bad)
                self._finish_group(job, Group(job.job_id, job.next_group, pk.GROUP_MALFORMED))
                continue
            h_re, h_im = pk.beats_to_samples(channel[1:])
            y_re, y_im = pk.beats_to_samples(received[1:])
            group = Group(job.job_id, job.next_group, pk.GROUP_OK)
            group.h = (
                h_re.reshape(descriptor.layers, self.nr).T.copy(),
                h_im.reshape(descriptor.layers, self.nr).T.copy(),
            )
            group.y = (y_re.reshape(descriptor.res, self.nr), y_im.reshape(descriptor.res, self.nr))
            self._finish_group(job, group)
        self._push_records()

    # Detection and output

    def _tables(self, descriptor):
        key = (descriptor.bank, descriptor.modulation)
        if key not in self.labels:
            raise NotModeled(f"bit labels of bank {key[0]}, modulation {key[1]} were never written")
        axis_label, bit_map = fixed.unpack_labels(*self.labels[key], descriptor.modulation)
        thresholds = None
        if descriptor.det_mode == fixed.DET_AUTO:
            if key not in self.thresholds:
                raise NotModeled(f"thresholds of bank {key[0]}, modulation {key[1]} were never written")
            thresholds = np.array(self.thresholds[key], dtype=np.int64)
        return axis_label, bit_map, thresholds

    def _detect(self, job):
        descriptor = job.descriptor
        bits = descriptor.bits
        data_beats = pk.llr_data_beats(descriptor.res, descriptor.layers, bits)
        ok = [group for group in job.groups if group.code == pk.GROUP_OK]
        if ok:
            axis_label, bit_map, thresholds = self._tables(descriptor)
            result = fixed.detect_batch(
                np.stack([group.h[0] for group in ok]),
                np.stack([group.h[1] for group in ok]),
                np.stack([group.y[0] for group in ok]),
                np.stack([group.y[1] for group in ok]),
                descriptor.sigma,
                descriptor.modulation,
                k=descriptor.k,
                det_mode=descriptor.det_mode,
                gain=descriptor.gain,
                clip=descriptor.clip,
                thresholds=thresholds,
                axis_label=axis_label,
                bit_map=bit_map,
                build=self.build,
            )
            for position, group in enumerate(ok):
                flags = result["flag_values"]
                group.kbest = bool(flags["kbest"][position])
                group.status = pk.Status(
                    code=pk.GROUP_OK,
                    flags=int(result["flags"][position]),
                    job_id=job.job_id,
                    group_index=group.group_index,
                    exponent=int(result["exponent"][position]),
                    input_sat_count=int(result["input_sat_count"][position]),
                    llr_sat_count=int(result["llr_sat_count"][position]),
                )
                group.frame = pk.llrs_to_beats(result["llr"][position])
                assert len(group.frame) == data_beats

                # Group faults
                index = group.group_index
                if flags["sigma_zero"][position]:
                    self._fault(pk.FAULT_SIGMA_ZERO, job.job_id, index)
                if flags["rank_deficient"][position]:
                    self._fault(pk.FAULT_RANK_DEFICIENT, job.job_id, index)
                if flags["zero_layer"][position]:
                    layers = int(np.count_nonzero(np.all((group.h[0] == 0) & (group.h[1] == 0), axis=0)))
                    self._fault(pk.FAULT_ZERO_LAYER, job.job_id, index, 1, layers)
                found = [flags["input_sat"][position], flags["y_overflow"][position]]
                if any(found):
                    self._fault(pk.FAULT_INPUT_SAT, job.job_id, index, 1, sum(bool(value) for value in found))
        for group in job.groups:
            if group.code != pk.GROUP_OK:
                group.status = pk.Status(group.code, 0, job.job_id, group.group_index, 0, 0, 0)
                group.frame = [0] * data_beats
            beats = [(word, 0, 0) for word in group.frame] + [(group.status.word(), 1, 1)]
            self.frames.append(
                {
                    "job_id": job.job_id,
                    "group_index": group.group_index,
                    "clip": descriptor.clip,
                    "group": group,
                    "beats": beats,
                }
            )
            self.stats["res_all"] += descriptor.res
            if group.code == pk.GROUP_OK:
                self.stats["res_ok"] += descriptor.res
                self.stats["kbest" if group.kbest else "lmmse"] += 1

    def _push_records(self):
        for job in self.jobs:
            if job.record is not None:
                continue
            if not job.placeholder and not job.input_done:
                break
            bad = sum(group.code != pk.GROUP_OK for group in job.groups)
            code = job.completion_code
            if not job.placeholder and not job.aborted and bad:
                code = pk.JOB_GROUP_ERROR
            job.record = pk.Completion(1, code, job.job_id, bad).word()
            self.records.append(job.record)
            self.stats["jobs"] += 1

    # Queries

    def unfinished_jobs(self):
        return [job for job in self.jobs if job.record is None]

    def job(self, job_id):
        matches = [job for job in self.jobs if job.job_id == job_id and not job.placeholder]
        return matches[-1] if matches else None

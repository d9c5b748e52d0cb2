"""Job queue model: descriptor checks, slots, completion records and aborts."""

from dataclasses import dataclass, field

SLOTS = 4
DESC_WORDS = 16
MAX_RBS = 4
K_MAX = 16

# Fault codes
FAULT_DESC_FIELD = 1
FAULT_DESC_DUP_ID = 2
FAULT_ABORTED = 10

# Group status codes
GRP_OK = 0
GRP_MALFORMED = 1
GRP_ABORTED = 2
GRP_BUS_ERROR = 3

# Completion codes
JOB_OK = 0
JOB_DESC_ERROR = 1
JOB_GROUP_ERROR = 2
JOB_ABORTED = 3
JOB_BUS_ERROR = 4


@dataclass
class Descriptor:
    """Descriptor fields as firmware writes them."""

    job_id: int = 0
    layers: int = 1
    modulation: int = 0
    k: int = 1
    det_mode: int = 0
    bank: int = 0
    sigma: int = 16
    gain: int = 256
    clip: int = 127
    group_rbs: int = 1
    group_count: int = 1
    channel_addr: int = 0
    re_addr: int = 0
    llr_addr: int = 0
    reserved: list = field(default_factory=lambda: [0] * 6)

    def words(self):
        """Return the sixteen-word image."""
        mask = (1 << 64) - 1
        channel, re, llr = self.channel_addr & mask, self.re_addr & mask, self.llr_addr & mask
        image = [
            (self.job_id & 0xFF)
            | (self.layers & 0xF) << 8
            | (self.modulation & 0x3) << 12
            | (self.k & 0x1F) << 16
            | (self.det_mode & 0x3) << 24
            | (self.bank & 0x1) << 28,
            self.sigma & 0xFFFFF,
            (self.gain & 0xFFF) | (self.clip & 0x7F) << 16,
            (self.group_rbs & 0x7) | (self.group_count & 0xFFFF) << 16,
            channel & 0xFFFFFFFF,
            channel >> 32,
            re & 0xFFFFFFFF,
            re >> 32,
            llr & 0xFFFFFFFF,
            llr >> 32,
        ]
        return image + [word & 0xFFFFFFFF for word in self.reserved]


def field_error(words, nr, cpe):
    """Return True when a descriptor field is out of range (DESC_FIELD)."""
    word0, word2, word3 = words[0], words[2], words[3]
    layers = (word0 >> 8) & 0xF
    modulation = (word0 >> 12) & 0x3
    k = (word0 >> 16) & 0x1F
    det_mode = (word0 >> 24) & 0x3
    clip = (word2 >> 16) & 0x7F
    group_rbs = word3 & 0x7
    group_count = (word3 >> 16) & 0xFFFF
    min_rbs = 2 if cpe else 1
    if layers == 0 or layers > nr or modulation == 3 or k == 0 or k > K_MAX:
        return True
    if det_mode == 3 or clip == 0 or group_count == 0:
        return True
    if group_rbs < min_rbs or group_rbs > MAX_RBS:
        return True
    if cpe and any(words[index] & 0xF for index in (4, 6, 8)):
        return True
    return False


def check_descriptor(words, nr, cpe, held_ids):
    """Return the fault code of a descriptor entering a slot, or 0."""
    if field_error(words, nr, cpe):
        return FAULT_DESC_FIELD
    if (words[0] & 0xFF) in held_ids:
        return FAULT_DESC_DUP_ID
    return 0


def record_word(code, job_id, bad_groups):
    """Return a COMPLETION register value."""
    return 1 | (code & 0xF) << 4 | (job_id & 0xFF) << 8 | (bad_groups & 0xFFFF) << 16


@dataclass
class Job:
    """One descriptor in a slot, from submit until its record is popped."""

    job_id: int
    sequence: int
    group_count: int
    rejected: bool = False
    queued_abort: bool = False
    started: bool = False
    finished: bool = False
    aborted: bool = False
    pushed: bool = False
    group_codes: list = field(default_factory=list)

    @property
    def placeholder(self):
        return self.rejected or self.queued_abort

    @property
    def running(self):
        return self.started and not self.finished

    def record(self):
        bad = min(sum(code != GRP_OK for code in self.group_codes), 0xFFFF)
        if self.rejected:
            code = JOB_DESC_ERROR
        elif self.queued_abort or self.aborted or GRP_ABORTED in self.group_codes:
            code = JOB_ABORTED
        elif GRP_BUS_ERROR in self.group_codes:
            code = JOB_BUS_ERROR
        elif GRP_MALFORMED in self.group_codes:
            code = JOB_GROUP_ERROR
        else:
            code = JOB_OK
        return record_word(code, self.job_id, bad)


class JobQueueModel:
    """Slots, placeholders, start order, aborts and in-order completion records."""

    def __init__(self, nr, cpe):
        self.nr = nr
        self.cpe = cpe
        self.jobs = []
        self.sequence = 0

    def held_ids(self):
        return {job.job_id for job in self.jobs}

    def slots_used(self):
        return len(self.jobs)

    def submit(self, words):
        """Return None when refused for lack of a slot, else the fault code (0 if accepted)."""
        if len(self.jobs) == SLOTS:
            return None
        fault = check_descriptor(words, self.nr, self.cpe, self.held_ids())
        job = Job(
            job_id=words[0] & 0xFF,
            sequence=self.sequence,
            group_count=(words[3] >> 16) & 0xFFFF,
            rejected=fault != 0,
        )
        self.sequence += 1
        self.jobs.append(job)
        self._push()
        return fault

    def next_start(self):
        """Return the job ingest should be offered next, or None."""
        for job in self.jobs:
            if not job.placeholder and not job.started:
                return job
        return None

    def pending_ids(self):
        """Return the IDs of queued jobs that have not started."""
        return sorted(job.job_id for job in self.jobs if not job.placeholder and not job.started)

    def start(self):
        job = self.next_start()
        assert job is not None, "no job to start"
        job.started = True
        return job

    def running(self):
        return [job for job in self.jobs if job.running]

    def abort(self, job_id, last_status_job=None):
        """Apply an abort; return (found, job) with job set when it was running.

        last_status_job is the job whose last group status beat leaves in the
        cycle of the write, which makes that job's abort too late.
        """
        for job in self.jobs:
            if job.job_id != job_id or job.placeholder or job.pushed:
                continue
            if not job.started:
                job.queued_abort = True
                self._push()
                return True, None
            if job.finished or job.aborted or job is last_status_job:
                continue
            job.aborted = True
            return True, job
        return False, None

    def group_status(self, job, code, last):
        assert job.running, f"status for job {job.job_id}, which is not running"
        job.group_codes.append(code)
        if last:
            job.finished = True
        self._push()

    def input_cut(self, job):
        """Finish an aborted job whose input ended early, once none of its groups is left in the block."""
        assert job.running and job.aborted, f"job {job.job_id} is not an aborted running job"
        job.finished = True
        self._push()

    def _push(self):
        for job in self.jobs:
            if job.pushed:
                continue
            if job.placeholder or job.finished:
                job.pushed = True
            else:
                break

    def level(self):
        return sum(job.pushed for job in self.jobs)

    def head(self):
        """Return the COMPLETION value a read would return."""
        if self.jobs and self.jobs[0].pushed:
            return self.jobs[0].record()
        return 0

    def pop(self):
        value = self.head()
        if value:
            self.jobs.pop(0)
        return value

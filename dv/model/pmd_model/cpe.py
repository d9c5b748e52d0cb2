"""CPE transaction model"""

import numpy as np

from . import fixed, txn
from . import packets as pk

NR = fixed.BUILDS["cpe"]["nr"]
NT_MAX = fixed.BUILDS["cpe"]["nt_max"]
MIN_RBS = 2
LINE = 16
SAMPLE_BYTES = 4
DESCRIPTOR_BYTES = 64
RING_SIZE_MAX = 256
ADDRESS_MASK = (1 << 64) - 1

# AXI responses
OKAY = 0
SLVERR = 2
DECERR = 3

# Register bits of the ring
CTRL_RING_ENABLE = 1 << 1
RING_CTRL_HALTED = 1 << 0
RING_CTRL_BUSY = 1 << 1
RING_BASE_MASK = 0xFFFFFFC0
RING_INDEX_MASK = 0x1FF


# Memory image


class Memory:
    """Sparse byte memory held as 16-byte lines."""

    def __init__(self):
        self.lines = {}

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            line = (address + offset) & ~(LINE - 1)
            start = (address + offset) - line
            count = min(LINE - start, len(data) - offset)
            current = bytearray(self.lines.get(line, bytes(LINE)))
            current[start : start + count] = data[offset : offset + count]
            self.lines[line] = bytes(current)
            offset += count

    def read(self, address, size):
        out = bytearray()
        while len(out) < size:
            line = (address + len(out)) & ~(LINE - 1)
            start = (address + len(out)) - line
            count = min(LINE - start, size - len(out))
            out += self.lines.get(line, bytes(LINE))[start : start + count]
        return bytes(out)

    def word(self, address):
        return int.from_bytes(self.read(address, 4), "little")


def lines_of(address, size):
    """Addresses of the 16-byte lines that [address, address + size) touches."""
    first = address & ~(LINE - 1)
    return list(range(first, address + size, LINE))


def overlaps(ranges, address, size=LINE):
    return any(start < address + size and address < end for start, end, _ in ranges)


def samples_to_bytes(real, imag):
    """Samples in order, 4 bytes each: real part in bytes 0 and 1, imaginary in 2 and 3."""
    real = np.ravel(np.asarray(real, dtype=np.int64)) & 0xFFFF
    imag = np.ravel(np.asarray(imag, dtype=np.int64)) & 0xFFFF
    words = (real | imag << 16).astype("<u4")
    return words.tobytes()


def bytes_to_samples(data):
    words = np.frombuffer(bytes(data), dtype="<u4").astype(np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = ((words >> 16) ^ 0x8000) - 0x8000
    return real, imag


def descriptor_bytes(image):
    words = list(image) + [0] * (pk.DESCRIPTOR_WORDS - len(image))
    return b"".join((int(word) & 0xFFFFFFFF).to_bytes(4, "little") for word in words)


# Group geometry


def channel_bytes(layers):
    return layers * NR * SAMPLE_BYTES


def re_bytes(res):
    return res * NR * SAMPLE_BYTES


def llr_count(descriptor):
    return descriptor.res * descriptor.layers * descriptor.bits


def llr_lines(descriptor):
    return -(-llr_count(descriptor) // LINE)


def group_stride(descriptor):
    return LINE * llr_lines(descriptor) + LINE


def group_base(descriptor, group_index):
    return (descriptor.llr_addr + group_index * group_stride(descriptor)) & ADDRESS_MASK


def status_address(descriptor, group_index):
    return group_base(descriptor, group_index) + group_stride(descriptor) - LINE


def status_line(word):
    return int(word).to_bytes(8, "little") + bytes(8)


def llr_bytes(frame_words):
    """LLR data beats in stream order, padded with zero bytes to whole lines."""
    data = b"".join(int(word).to_bytes(8, "little") for word in frame_words)
    return data + bytes(-len(data) % LINE)


class CpeModel(txn.Model):
    """The handset job rules plus the CPE DMA: ring fetch, group reads and memory writes.

    The memory image is loaded through load(), and read and write error ranges are
    set in read_errors and write_errors as (start, end, response). A group's reads
    and writes are predicted when its job starts, and the expected content of every
    line written is kept per group in its frame's "lines".
    """

    def __init__(self):
        self.memory = Memory()
        self.read_errors = []
        self.write_errors = []
        super().__init__(nr=NR, build="cpe")

    def reset(self):
        super().reset()
        self.ring = {"base": 0, "size": 0, "head": 0, "tail": 0, "enable": False, "halted": False}
        self.ring_halts = []
        self.reads_held = False

    def load(self, address, data):
        self.memory.write(address, data)

    # Ring

    def ring_valid(self):
        size = self.ring["size"]
        return 1 <= size <= RING_SIZE_MAX and size & (size - 1) == 0

    def ring_entry(self, index):
        return (self.ring["base"] + DESCRIPTOR_BYTES * (index % max(self.ring["size"], 1))) & ADDRESS_MASK

    def write_ctrl(self, value):
        self.ring["enable"] = bool(value & CTRL_RING_ENABLE)
        self.fetch()

    def write_ring_base(self, low=None, high=None):
        base = self.ring["base"]
        if low is not None:
            base = (base & ~0xFFFFFFFF) | (low & RING_BASE_MASK)
        if high is not None:
            base = (base & 0xFFFFFFFF) | (high & 0xFFFFFFFF) << 32
        self.ring["base"] = base
        self.ring["head"] = 0

    def write_ring_size(self, value):
        self.ring["size"] = value & RING_INDEX_MASK
        self.ring["head"] = 0

    def write_tail(self, value):
        self.ring["tail"] = value & RING_INDEX_MASK
        self.fetch()

    def clear_halted(self):
        self.ring["halted"] = False
        self.fetch()

    def ring_pending(self):
        ring = self.ring
        if not (ring["enable"] and not ring["halted"] and self.ring_valid()):
            return False

        # Compare the tail modulo twice the size, ignoring its upper bits
        return ring["head"] != ring["tail"] % (2 * ring["size"])

    def fetch(self):
        """Enter ring descriptors while a slot is free, or halt on a read error."""
        ring = self.ring
        while self.ring_pending() and self.slots_in_use() < pk.SLOTS:
            address = self.ring_entry(ring["head"])
            if overlaps(self.read_errors, address, DESCRIPTOR_BYTES):
                ring["halted"] = True
                self.ring_halts.append(ring["head"])
                self._fault(pk.FAULT_RING_FETCH, 0, ring["head"])
                return
            image = [self.memory.word(address + 4 * index) for index in range(pk.DESCRIPTOR_WORDS)]
            self.submit(image)
            ring["head"] = (ring["head"] + 1) % (2 * ring["size"])

    def pop(self):
        job = next((job for job in self.jobs if job.record is not None and not job.popped), None)
        if job is not None and getattr(job, "unsettled", False):
            raise txn.NotModeled(f"record of aborted job {job.job_id} popped before its groups were settled")
        record = super().pop()
        self.fetch()
        return record

    # Group input

    def release_reads(self):
        self.reads_held = False
        self.advance()

    def advance(self):
        if not self.reads_held:
            for job in self.jobs:
                if job.placeholder or job.input_done:
                    continue
                job.started = True
                for index in range(job.descriptor.group_count):
                    self._finish_group(job, self._read_group(job, index))
        self._push_records()

    def _read_group(self, job, index):
        descriptor = job.descriptor
        layers, res = descriptor.layers, descriptor.res
        channel_address = (descriptor.channel_addr + index * channel_bytes(layers)) & ADDRESS_MASK
        re_address = (descriptor.re_addr + index * re_bytes(res)) & ADDRESS_MASK
        failed = [
            line
            for address, size in ((channel_address, channel_bytes(layers)), (re_address, re_bytes(res)))
            for line in lines_of(address, size)
            if overlaps(self.read_errors, line)
        ]
        if failed:
            self._fault(pk.FAULT_BUS_ERROR, job.job_id, index, 1, len(failed))
            return txn.Group(job.job_id, index, pk.GROUP_BUS_ERROR)
        h_re, h_im = bytes_to_samples(self.memory.read(channel_address, channel_bytes(layers)))
        y_re, y_im = bytes_to_samples(self.memory.read(re_address, re_bytes(res)))
        group = txn.Group(job.job_id, index, pk.GROUP_OK)
        group.h = (h_re.reshape(layers, NR).T.copy(), h_im.reshape(layers, NR).T.copy())
        group.y = (y_re.reshape(res, NR), y_im.reshape(res, NR))
        return group

    # Group output

    def _detect(self, job):
        first = len(self.frames)
        super()._detect(job)
        for frame in self.frames[first:]:
            self._place(job, frame)

    def _place(self, job, frame):
        """Turn a frame into the lines the write engine stores, with write errors applied."""
        descriptor, group = job.descriptor, frame["group"]
        index = group.group_index
        base = group_base(descriptor, index)
        data = llr_bytes([word for word, user, _ in frame["beats"] if not user])
        llr_addresses = [base + offset for offset in range(0, len(data), LINE)]
        status_at = status_address(descriptor, index)
        failed_llr = [address for address in llr_addresses if overlaps(self.write_errors, address)]
        failed_status = overlaps(self.write_errors, status_at)
        status = pk.parse_status(frame["beats"][-1][0])
        if failed_llr and status.code != pk.GROUP_ABORTED:
            status.code = pk.GROUP_BUS_ERROR
        if failed_llr or failed_status:
            self._fault(pk.FAULT_BUS_ERROR, job.job_id, index, 1, len(failed_llr) + failed_status)
            self._retire_as(job, group, pk.GROUP_BUS_ERROR)
        lines = {}
        for offset, address in enumerate(llr_addresses):
            if address not in failed_llr:
                lines[address] = data[LINE * offset : LINE * (offset + 1)]
        if not failed_status:
            lines[status_at] = status_line(status.word())
        frame["lines"] = lines
        frame["llr_base"] = base
        frame["llr_count"] = llr_count(descriptor)
        frame["status_address"] = status_at
        frame["llr_addresses"] = llr_addresses

    def _retire_as(self, job, group, code):
        if group.code == pk.GROUP_OK:
            self.stats["kbest" if group.kbest else "lmmse"] -= 1
            self.stats["res_ok"] -= job.descriptor.res
        if group.code != pk.GROUP_ABORTED:
            group.code = code

    def _push_records(self):
        for job in self.jobs:
            if job.record is not None:
                continue
            if not job.placeholder and not job.input_done:
                break
            job.record = self._record(job)
            self.records.append(job.record)
            self.stats["jobs"] += 1

    def _record(self, job):
        codes = [group.code for group in job.groups]
        bad = min(sum(code != pk.GROUP_OK for code in codes), 0xFFFF)
        if job.placeholder:
            code = job.completion_code
        elif job.aborted or pk.GROUP_ABORTED in codes:
            code = pk.JOB_ABORTED
        elif pk.GROUP_BUS_ERROR in codes:
            code = pk.JOB_BUS_ERROR
        elif pk.GROUP_MALFORMED in codes:
            code = pk.JOB_GROUP_ERROR
        else:
            code = pk.JOB_OK
        return pk.Completion(1, code, job.job_id, bad).word()

    # Abort of a running job

    def abort_running(self, job_id):
        """ABORT of a job that ingest has started. Returns the expected ABORT_STATUS fields.

        Which of its groups were read and which left whole depends on timing, so the
        job stays unsettled until settle_abort is given the memory written.
        """
        job = next(
            (job for job in self.held() if job.job_id == job_id and not job.placeholder and not job.aborted),
            None,
        )
        if job is None:
            return {"done": 1, "found": 0, "job_id": job_id}
        if not job.started:
            raise txn.NotModeled(f"job {job_id} has not started")
        job.aborted = True
        job.unsettled = True
        job.completion_code = pk.JOB_ABORTED
        self._fault(pk.FAULT_ABORTED, job_id, 0)
        return {"done": 1, "found": 1, "job_id": job_id}

    def settle_abort(self, job_id, written, acknowledged):
        """Check what an aborted running job wrote and take it as expected.

        written maps line address to the 16 bytes stored, and acknowledged holds the
        status block addresses whose write response arrived before the ABORT write.
        Returns the numbers of groups that left whole, that left ABORTED and that were
        never read, and the LLR lines of the group closed by the abort.
        """
        job = next(job for job in self.jobs if job.job_id == job_id and getattr(job, "unsettled", False))
        descriptor = job.descriptor
        frames = [frame for frame in self.frames if frame["group"] in job.groups]
        stored = [frame["status_address"] in written for frame in frames]
        count = sum(stored)
        assert stored == [True] * count + [False] * (len(frames) - count), (
            f"job {job_id}: status blocks written for groups {[i for i, s in enumerate(stored) if s]}, not in order"
        )

        # Groups that left whole
        whole = 0
        for frame in frames[:count]:
            observed = {address: written.get(address) for address in frame["lines"]}
            extra = [address for address in frame["llr_addresses"] if address in written and address not in observed]
            if observed != frame["lines"] or extra:
                break
            whole += 1
        minimum = sum(frame["status_address"] in acknowledged for frame in frames)
        assert whole >= minimum, f"job {job_id}: {minimum} groups done before the abort, only {whole} left whole"

        # Groups closed by the abort
        closed_lines = 0
        for position in range(whole, len(frames)):
            frame = frames[position]
            group = frame["group"]
            where = f"job {job_id} group {group.group_index}"
            llr_written = [address for address in frame["llr_addresses"] if address in written]
            if position >= count:
                assert not llr_written, f"{where}: LLR lines written for a group that sent no status"
                self._drop(job, group)
                frame["lines"] = {}
                continue
            status = pk.parse_status(int.from_bytes(written[frame["status_address"]][:8], "little"))
            upper = written[frame["status_address"]][8:]
            fields = (status.code, status.job_id, status.group_index, status.flags, status.exponent)
            assert fields == (pk.GROUP_ABORTED, job_id, group.group_index, 0, 0), f"{where}: status {status}"
            assert (status.input_sat_count, status.llr_sat_count, status.reserved) == (0, 0, 0), (
                f"{where}: status {status}"
            )
            assert upper == bytes(8), f"{where}: status block bytes 8 to 15 not zero"
            if position > whole:
                assert not llr_written, f"{where}: {len(llr_written)} LLR lines after the closed group"
            else:
                assert llr_written == frame["llr_addresses"][: len(llr_written)], f"{where}: LLR lines not a prefix"
                closed_lines = len(llr_written)
                for offset, address in enumerate(llr_written):
                    want = frame["lines"].get(address)
                    seen = written[address]
                    last = offset == len(llr_written) - 1
                    half = last and seen[:8] == want[:8] and seen[8:] == bytes(8)
                    assert seen == want or half, f"{where}: closed group's LLR line {offset} differs"
            self._retire_as(job, group, pk.GROUP_ABORTED)
            group.status = status
            frame["lines"] = {address: written[address] for address in llr_written + [frame["status_address"]]}
        job.record = pk.Completion(1, pk.JOB_ABORTED, job_id, sum(g.code != pk.GROUP_OK for g in job.groups)).word()
        job.unsettled = False
        return whole, count - whole, len(frames) - count, closed_lines

    def _drop(self, job, group):
        """Remove a group that was never read from the statistics and the record."""
        if group.code == pk.GROUP_BUS_ERROR:
            # Its failing read may not have been issued before the abort
            self.counts[pk.FAULT_BUS_ERROR][0] -= 1
        if group.code == pk.GROUP_OK:
            self.stats["kbest" if group.kbest else "lmmse"] -= 1
            self.stats["res_ok"] -= job.descriptor.res
        self.stats["res_all"] -= job.descriptor.res
        job.groups.remove(group)
        for frame in self.frames:
            if frame["group"] is group:
                frame["dropped"] = True

    # Expected memory

    def expected_lines(self):
        unsettled = [job.job_id for job in self.jobs if getattr(job, "unsettled", False)]
        if unsettled:
            raise txn.NotModeled(f"jobs {unsettled} are aborted and not settled")
        lines = {}
        for frame in self.frames:
            for address, data in frame.get("lines", {}).items():
                assert address not in lines, f"two groups write line {address:#x}"
                lines[address] = data
        return lines

    def regions(self):
        """(frame, every line address of the group) of each group that was read."""
        return [
            (frame, frame["llr_addresses"] + [frame["status_address"]])
            for frame in self.frames
            if not frame.get("dropped")
        ]


def input_image(descriptor, groups):
    """(address, bytes) of the channel and RE buffers for groups of (h_re, h_im, y_re, y_im)."""
    channel = b"".join(samples_to_bytes(np.asarray(h_re).T, np.asarray(h_im).T) for h_re, h_im, _, _ in groups)
    received = b"".join(samples_to_bytes(y_re, y_im) for _, _, y_re, y_im in groups)
    return [(descriptor.channel_addr, channel), (descriptor.re_addr, received)]

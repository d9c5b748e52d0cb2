"""Descriptors, packets, LLR beats and registers"""

import dataclasses

import numpy as np

# Handset build
NR = 4
NT_MAX = 4
SLOTS = 4
CONTEXTS = 32
RES_PER_RB = 12
BEAT_W = 64
LLRS_PER_BEAT = 8
BITS = (2, 4, 6)
MASK64 = (1 << 64) - 1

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
RELEASE_MAJOR = 1
RELEASE_MINOR = 0
VERSION_VALUE = RELEASE_MAJOR << 8 | RELEASE_MINOR
DESCRIPTOR_WORDS = 16
FAULT_CODES = 16

# Register bits
CTRL_KBEST_CLK_FORCE = 1 << 0
STATUS_SUBMIT_OVERFLOW = 1 << 0
STATUS_INGEST_BUSY = 1 << 12
COMMAND_GO = 1 << 0
IRQ_COMPLETION = 1 << 0
IRQ_FAULT = 1 << 1
IRQ_RING_HALT = 1 << 2
IRQ_SUBMIT_OVERFLOW = 1 << 3

# Register fields, as (low bit, width)
BUILD_NR = (0, 4)
BUILD_LAYERS = (4, 4)
BUILD_SLOTS = (8, 3)
BUILD_LOG2_CONTEXTS = (12, 4)
BUILD_CPE = (16, 1)
VERSION_MINOR = (0, 8)
VERSION_MAJOR = (8, 8)
STATUS_SLOTS = (4, 3)
ABORT_JOB_ID = (0, 8)
COMPLETION_LEVEL_RECORDS = (0, 3)
FAULT_COUNT_VALUE = (0, 16)

# Packet types
TYPE_CHANNEL = 0
TYPE_RE = 1

# Group status codes
GROUP_OK = 0
GROUP_MALFORMED = 1
GROUP_ABORTED = 2
GROUP_BUS_ERROR = 3

# Completion codes
JOB_OK = 0
JOB_DESC_ERROR = 1
JOB_GROUP_ERROR = 2
JOB_ABORTED = 3
JOB_BUS_ERROR = 4

# Fault codes
FAULT_DESC_FIELD = 1
FAULT_DESC_DUP_ID = 2
FAULT_PKT_HEADER = 3
FAULT_PKT_LENGTH = 4
FAULT_PKT_STRAY = 5
FAULT_SIGMA_ZERO = 6
FAULT_RANK_DEFICIENT = 7
FAULT_ZERO_LAYER = 8
FAULT_INPUT_SAT = 9
FAULT_ABORTED = 10
FAULT_BUS_ERROR = 11
FAULT_RING_FETCH = 12

FAULT_NAMES = {
    FAULT_DESC_FIELD: "DESC_FIELD",
    FAULT_DESC_DUP_ID: "DESC_DUP_ID",
    FAULT_PKT_HEADER: "PKT_HEADER",
    FAULT_PKT_LENGTH: "PKT_LENGTH",
    FAULT_PKT_STRAY: "PKT_STRAY",
    FAULT_SIGMA_ZERO: "SIGMA_ZERO",
    FAULT_RANK_DEFICIENT: "RANK_DEFICIENT",
    FAULT_ZERO_LAYER: "ZERO_LAYER",
    FAULT_INPUT_SAT: "INPUT_SAT",
    FAULT_ABORTED: "ABORTED",
    FAULT_BUS_ERROR: "BUS_ERROR",
    FAULT_RING_FETCH: "RING_FETCH",
}

# Group flag bits
FLAG_NAMES = (
    "SIGMA_ZERO",
    "RANK_DEFICIENT",
    "ZERO_LAYER",
    "INPUT_SAT",
    "Y_OVERFLOW",
    "KBEST",
    "RECIP_SAT",
    "LLR_SAT",
)


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def place(value, low, width):
    return (int(value) & ((1 << width) - 1)) << low


# Descriptor


@dataclasses.dataclass
class Descriptor:
    job_id: int = 0
    layers: int = 4
    modulation: int = 0
    k: int = 8
    det_mode: int = 1
    bank: int = 0
    sigma: int = 0
    gain: int = 256
    clip: int = 127
    group_rbs: int = 1
    group_count: int = 1
    channel_addr: int = 0
    re_addr: int = 0
    llr_addr: int = 0

    @property
    def bits(self):
        return BITS[self.modulation] if self.modulation < 3 else 0

    @property
    def res(self):
        return self.group_rbs * RES_PER_RB

    def words(self):
        """Sixteen-word image, as in the staging registers."""
        image = [0] * DESCRIPTOR_WORDS
        image[0] = (
            place(self.job_id, 0, 8)
            | place(self.layers, 8, 4)
            | place(self.modulation, 12, 2)
            | place(self.k, 16, 5)
            | place(self.det_mode, 24, 2)
            | place(self.bank, 28, 1)
        )
        image[1] = place(self.sigma, 0, 20)
        image[2] = place(self.gain, 0, 12) | place(self.clip, 16, 7)
        image[3] = place(self.group_rbs, 0, 3) | place(self.group_count, 16, 16)
        for index, address in ((4, self.channel_addr), (6, self.re_addr), (8, self.llr_addr)):
            image[index] = address & 0xFFFFFFFF
            image[index + 1] = (address >> 32) & 0xFFFFFFFF
        return image

    @classmethod
    def from_words(cls, image):
        image = list(image) + [0] * (DESCRIPTOR_WORDS - len(image))
        return cls(
            job_id=field(image[0], 0, 8),
            layers=field(image[0], 8, 4),
            modulation=field(image[0], 12, 2),
            k=field(image[0], 16, 5),
            det_mode=field(image[0], 24, 2),
            bank=field(image[0], 28, 1),
            sigma=field(image[1], 0, 20),
            gain=field(image[2], 0, 12),
            clip=field(image[2], 16, 7),
            group_rbs=field(image[3], 0, 3),
            group_count=field(image[3], 16, 16),
            channel_addr=image[4] | image[5] << 32,
            re_addr=image[6] | image[7] << 32,
            llr_addr=image[8] | image[9] << 32,
        )

    def field_fault(self, nr=NR, cpe=False):
        """True when rule 1 (or rule 2 in the CPE) of descriptor validation fails."""
        minimum_rbs = 2 if cpe else 1
        bad = (
            not 1 <= self.layers <= nr
            or self.modulation == 3
            or not 1 <= self.k <= 16
            or self.det_mode == 3
            or self.clip == 0
            or not minimum_rbs <= self.group_rbs <= 4
            or self.group_count == 0
        )
        if cpe:
            bad = bad or any(address % 16 for address in (self.channel_addr, self.re_addr, self.llr_addr))
        return bad


# Stream packets


def header_word(job_id, group_index, kind, beats):
    return place(job_id, 0, 8) | place(group_index, 8, 16) | place(kind, 24, 2) | place(beats, 32, 16)


@dataclasses.dataclass
class Header:
    job_id: int
    group_index: int
    kind: int
    beats: int


def parse_header(word):
    return Header(field(word, 0, 8), field(word, 8, 16), field(word, 24, 2), field(word, 32, 16))


def sample_word(real, imag):
    return place(real, 0, 16) | place(imag, 16, 16)


def samples_to_beats(real, imag):
    """Pack a flat sample sequence into 64-bit beats, the even sample in bits 31:0."""
    real = [int(value) for value in np.ravel(real)]
    imag = [int(value) for value in np.ravel(imag)]
    if len(real) % 2:
        real.append(0)
        imag.append(0)
    return [
        sample_word(real[s], imag[s]) | sample_word(real[s + 1], imag[s + 1]) << 32 for s in range(0, len(real), 2)
    ]


def beats_to_samples(beats):
    """Inverse of samples_to_beats: (real, imag) arrays of signed samples."""
    real, imag = [], []
    for beat in beats:
        for half in (beat & 0xFFFFFFFF, beat >> 32):
            real.append(_signed(half & 0xFFFF, 16))
            imag.append(_signed(half >> 16, 16))
    return np.array(real, dtype=np.int64), np.array(imag, dtype=np.int64)


def channel_payload(h_re, h_im):
    """H of shape (NR, L), column by column: sample l * NR + r holds H[r][l]."""
    return samples_to_beats(np.asarray(h_re).T, np.asarray(h_im).T)


def re_payload(y_re, y_im):
    """y of shape (N, NR), RE by RE: sample n * NR + r holds y_n[r]."""
    return samples_to_beats(np.asarray(y_re), np.asarray(y_im))


def channel_packet(job_id, group_index, h_re, h_im):
    payload = channel_payload(h_re, h_im)
    return [header_word(job_id, group_index, TYPE_CHANNEL, len(payload))] + payload


def re_packet(job_id, group_index, y_re, y_im):
    payload = re_payload(y_re, y_im)
    return [header_word(job_id, group_index, TYPE_RE, len(payload))] + payload


def channel_beats(layers, nr=NR):
    return layers * nr // 2


def re_beats(res, nr=NR):
    return res * nr // 2


# LLR stream


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def llr_data_beats(res, layers, bits):
    count = res * layers * bits
    return -(-count // LLRS_PER_BEAT)


def llrs_to_beats(llr):
    """Flattened LLRs (index (n * L + l) * Q + b) to data beats, the last padded with zeros."""
    values = [int(value) & 0xFF for value in np.ravel(llr)]
    values += [0] * (-len(values) % LLRS_PER_BEAT)
    return [
        sum(values[start + lane] << (8 * lane) for lane in range(LLRS_PER_BEAT))
        for start in range(0, len(values), LLRS_PER_BEAT)
    ]


def beats_to_llrs(beats):
    """Every byte of the data beats as signed LLRs, padding included."""
    return [_signed(beat >> (8 * lane), 8) for beat in beats for lane in range(LLRS_PER_BEAT)]


@dataclasses.dataclass
class Status:
    code: int
    flags: int
    job_id: int
    group_index: int
    exponent: int
    input_sat_count: int
    llr_sat_count: int
    reserved: int = 0

    def word(self):
        return (
            place(self.code, 0, 4)
            | place(self.flags, 8, 8)
            | place(self.job_id, 16, 8)
            | place(self.group_index, 24, 16)
            | place(self.exponent, 40, 4)
            | place(self.input_sat_count, 44, 8)
            | place(self.llr_sat_count, 52, 12)
        )

    def flag_names(self):
        return [name for bit, name in enumerate(FLAG_NAMES) if self.flags >> bit & 1]


def parse_status(word):
    return Status(
        code=field(word, 0, 4),
        reserved=field(word, 4, 4),
        flags=field(word, 8, 8),
        job_id=field(word, 16, 8),
        group_index=field(word, 24, 16),
        exponent=field(word, 40, 4),
        input_sat_count=field(word, 44, 8),
        llr_sat_count=field(word, 52, 12),
    )


# Registers


def build_word(nr, layers, cpe):
    fields = place(nr, *BUILD_NR) | place(layers, *BUILD_LAYERS) | place(SLOTS, *BUILD_SLOTS)
    return fields | place(CONTEXTS.bit_length() - 1, *BUILD_LOG2_CONTEXTS) | place(cpe, *BUILD_CPE)


@dataclasses.dataclass
class Completion:
    valid: int
    code: int
    job_id: int
    bad_groups: int

    def word(self):
        fields = place(self.valid, 0, 1) | place(self.code, 4, 4)
        return fields | place(self.job_id, 8, 8) | place(self.bad_groups, 16, 16)


def parse_completion(word):
    return Completion(field(word, 0, 1), field(word, 4, 4), field(word, 8, 8), field(word, 16, 16))


@dataclasses.dataclass
class FaultCapture:
    valid: int
    code: int
    job_id: int
    group_index: int

    def key(self):
        return (self.code, self.job_id, self.group_index)


def parse_fault_capture(word):
    return FaultCapture(field(word, 0, 1), field(word, 4, 4), field(word, 8, 8), field(word, 16, 16))


def parse_abort_status(word):
    return {"done": field(word, 0, 1), "found": field(word, 1, 1), "job_id": field(word, 8, 8)}


def threshold_address(bank, modulation, bucket=0):
    return THRESHOLD + 0x20 * bank + 8 * modulation + bucket


def threshold_words(thresholds):
    """Two little-endian words holding the eight bucket bytes of one modulation."""
    values = [int(value) & 0xFF for value in thresholds]
    return [sum(values[4 * word + lane] << (8 * lane) for lane in range(4)) for word in range(2)]


def label_address(bank, modulation):
    return LABEL + 0x20 * bank + 8 * modulation


def label_words(axis_label, bit_map):
    """Axis-label and bit-map words, one nibble per PAM level or symbol bit."""
    axis = sum((int(value) & 15) << (4 * level) for level, value in enumerate(axis_label))
    mapping = sum((int(value) & 15) << (4 * bit) for bit, value in enumerate(bit_map))
    return axis, mapping


def fault_count_address(code):
    return FAULT_COUNT + 4 * code

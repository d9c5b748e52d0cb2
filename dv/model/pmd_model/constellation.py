"""Constellations and bit labels"""

import numpy as np

# Bits per symbol by name
MODULATIONS = {"qpsk": 2, "16qam": 4, "64qam": 6}

# Default labels of 3GPP TS 38.211 section 5.1, per axis. Bit i of axis_label[m]
# is axis bit i of PAM level m, where level 0 is the most negative level.
# Symbol bit b sits on axis bit_map[b] // 4 (0 = I, 1 = Q), axis bit bit_map[b] % 4.
AXIS_LABEL = {
    2: np.array([1, 0]),
    4: np.array([3, 1, 0, 2]),
    6: np.array([7, 3, 1, 5, 4, 0, 2, 6]),
}
BIT_MAP = {
    2: np.array([0, 4]),
    4: np.array([0, 4, 1, 5]),
    6: np.array([0, 4, 1, 5, 2, 6]),
}


def axis_bits(bits):
    return bits // 2


def axis_levels(bits):
    """Odd PAM levels of one axis, most negative first."""
    size = 1 << axis_bits(bits)
    return 2 * np.arange(size) - (size - 1)


def symbol_energy(bits):
    """Mean energy of the integer-lattice constellation (2, 10, 42)."""
    return 2.0 * ((1 << bits) - 1) / 3.0


def unit_scale(bits):
    return 1.0 / np.sqrt(symbol_energy(bits))


def default_tables(bits):
    return AXIS_LABEL[bits].copy(), BIT_MAP[bits].copy()


def table_words(bits, axis_label=None, bit_map=None):
    """Register words (axis labels, bit map), one nibble per level or symbol bit."""
    axis_label, bit_map = resolve_tables(bits, axis_label, bit_map)
    labels = sum(int(label) << (4 * level) for level, label in enumerate(axis_label))
    positions = sum(int(entry) << (4 * bit) for bit, entry in enumerate(bit_map))
    return labels, positions


def resolve_tables(bits, axis_label, bit_map):
    if axis_label is None:
        axis_label = AXIS_LABEL[bits]
    if bit_map is None:
        bit_map = BIT_MAP[bits]
    return np.asarray(axis_label), np.asarray(bit_map)


def level_bits(bits, axis_label=None):
    """Axis bits of every level as an array (levels, axis bits)."""
    axis_label, _ = resolve_tables(bits, axis_label, None)
    return (axis_label[:, None] >> np.arange(axis_bits(bits))) & 1


def symbol_bit_table(bits, axis_label=None, bit_map=None):
    """Symbol bits of every (I level, Q level) pair, shape (Mr, Mr, bits)."""
    axis_label, bit_map = resolve_tables(bits, axis_label, bit_map)
    per_bit = level_bits(bits, axis_label)[:, bit_map % 4]
    return np.where(
        (bit_map // 4 == 0)[None, None, :],
        per_bit[:, None, :],
        per_bit[None, :, :],
    )


def bits_to_symbols(bit_array, bits, axis_label=None, bit_map=None, unit=False):
    """Map (..., bits) 0/1 arrays to complex symbols on the lattice or at unit energy."""
    axis_label, bit_map = resolve_tables(bits, axis_label, bit_map)
    bit_array = np.asarray(bit_array, dtype=np.int64)
    size = 1 << axis_bits(bits)

    # Gather axis labels from symbol bits
    labels = np.zeros(bit_array.shape[:-1] + (2,), dtype=np.int64)
    for bit in range(bits):
        labels[..., bit_map[bit] // 4] |= bit_array[..., bit] << (bit_map[bit] % 4)

    # Invert the per-axis label table
    inverse = np.full(size, -1, dtype=np.int64)
    inverse[axis_label] = np.arange(size)
    if np.any(inverse < 0):
        raise ValueError("axis label table is not a permutation")
    levels = axis_levels(bits)
    symbols = levels[inverse[labels[..., 0]]] + 1j * levels[inverse[labels[..., 1]]]
    if unit:
        symbols = symbols * unit_scale(bits)
    return symbols


def nearest_level(values, bits):
    """Index of the nearest PAM level for lattice-scaled axis values."""
    size = 1 << axis_bits(bits)
    index = np.floor((np.asarray(values, dtype=float) + size) / 2.0).astype(np.int64)
    return np.clip(index, 0, size - 1)


def symbols_to_bits(symbols, bits, axis_label=None, bit_map=None, unit=False):
    """Slice complex symbols to the nearest point and return (..., bits) labels."""
    axis_label, bit_map = resolve_tables(bits, axis_label, bit_map)
    symbols = np.asarray(symbols)
    if unit:
        symbols = symbols / unit_scale(bits)
    per_level = level_bits(bits, axis_label)
    levels = (nearest_level(symbols.real, bits), nearest_level(symbols.imag, bits))
    out = np.empty(symbols.shape + (bits,), dtype=np.int64)
    for bit in range(bits):
        axis = bit_map[bit] // 4
        out[..., bit] = per_level[levels[axis], bit_map[bit] % 4]
    return out


def standard_symbols(bit_array, bits):
    """Unit-energy symbols by the formulas of 3GPP TS 38.211 section 5.1."""
    b = 1 - 2 * np.asarray(bit_array, dtype=float)
    if bits == 2:
        return (b[..., 0] + 1j * b[..., 1]) / np.sqrt(2.0)
    if bits == 4:
        real = b[..., 0] * (2 - b[..., 2])
        imag = b[..., 1] * (2 - b[..., 3])
        return (real + 1j * imag) / np.sqrt(10.0)
    if bits == 6:
        real = b[..., 0] * (4 - b[..., 2] * (2 - b[..., 4]))
        imag = b[..., 1] * (4 - b[..., 3] * (2 - b[..., 5]))
        return (real + 1j * imag) / np.sqrt(42.0)
    raise ValueError(f"unsupported bits per symbol {bits}")


def all_bit_patterns(bits):
    """Every label, shape (2**bits, bits), symbol bit b at position b."""
    return (np.arange(1 << bits)[:, None] >> np.arange(bits)) & 1


def check_tables(bits, axis_label=None, bit_map=None):
    """True when the per-axis tables reproduce 38.211 for every label exactly."""
    patterns = all_bit_patterns(bits)
    try:
        table = bits_to_symbols(patterns, bits, axis_label, bit_map)
    except (ValueError, IndexError):
        return False
    reference = standard_symbols(patterns, bits) / unit_scale(bits)
    return bool(np.allclose(table, reference, rtol=0.0, atol=1e-9))

"""Bus word and label table packing"""

import numpy as np

from pmd_model import fixed

# Entries of the axis-label and bit-map table words
Q_MAX = 6
PAM_MAX = 8


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def field(word, index, width, signed=False):
    value = (word >> (index * width)) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


def random_labels(rng, modulation, gray):
    """The default axis labels and bit map, or a random non-Gray pair."""
    axis_label, bit_map = fixed.default_labels(modulation)
    axis_bits = fixed.BITS[modulation] // 2
    if not gray:
        axis_label = np.array(rng.sample(range(1 << axis_bits), 1 << axis_bits))
        pairs = [axis * 4 + bit for axis in (0, 1) for bit in range(axis_bits)]
        bit_map = np.array(rng.sample(pairs, len(pairs)))
    return axis_label, bit_map


def label_words(rng, axis_label, bit_map):
    """Table words with the unused nibbles and bit 3 of the map nibbles randomized."""
    axis_word = rng.getrandbits(4 * PAM_MAX)
    for level, label in enumerate(axis_label):
        axis_word = (axis_word & ~(15 << (4 * level))) | (int(label) << (4 * level))
    map_word = rng.getrandbits(4 * Q_MAX)
    for bit, entry in enumerate(bit_map):
        map_word = (map_word & ~(7 << (4 * bit))) | (int(entry) << (4 * bit))
    return axis_word, map_word

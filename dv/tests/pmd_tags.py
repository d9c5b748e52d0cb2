"""RE tag packing"""

# Context count and reorder-buffer depth of the package
CTX = 32
ROB_DEPTH = 64

# Fields of re_tag_t, least significant first
TAG_FIELDS = (
    ("y_overflow", 5),
    ("kbest", 1),
    ("last", 1),
    ("first", 1),
    ("re_index", 6),
    ("seq", 6),
    ("ctx", 5),
    ("modulation", 2),
    ("layers", 4),
)


def pack_tag(**fields):
    word, position = 0, 0
    for name, width in TAG_FIELDS:
        word |= (fields.get(name, 0) & ((1 << width) - 1)) << position
        position += width
    return word


def unpack_tag(word):
    fields, position = {}, 0
    for name, width in TAG_FIELDS:
        fields[name] = (word >> position) & ((1 << width) - 1)
        position += width
    return fields

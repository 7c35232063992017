"""Bit fields of the output beat and of the harness's beats.bin records."""

import numpy as np

# msh_axis_data_t and msh_axis_user_t as doc/interface.rst lays them out: name, low bit, width
DATA_FIELDS = (("re", 0, 16), ("im", 16, 16), ("csi", 32, 8), ("index", 40, 13),
               ("scattered", 53, 1), ("continual", 54, 1), ("tps", 55, 1), ("truncated", 56, 1),
               ("tag_valid", 57, 1), ("reserved", 58, 6))
USER_FIELDS = (("sym_in_frame", 0, 7), ("frame", 7, 2), ("count", 9, 9), ("reserved", 18, 6))

DATA = {name: (low, width) for name, low, width in DATA_FIELDS}
USER = {name: (low, width) for name, low, width in USER_FIELDS}

# Record of beats.bin: clock, tdata, and a word with tuser below these flags
RECORD_FLAGS_LOW = 32
RECORD_USER_MASK = (1 << RECORD_FLAGS_LOW) - 1
LAST_FLAG = 0x1
SEGMENT_FLAG = 0x100


def extract(word, low, width, signed=False):
    """A field of an integer, or of every element of a uint64 array (as int64)."""
    if isinstance(word, np.ndarray):
        value = ((word >> np.uint64(low)) & np.uint64((1 << width) - 1)).astype(np.int64)
        return np.where(value >= 1 << (width - 1), value - (1 << width), value) if signed else value
    value = (int(word) >> low) & ((1 << width) - 1)
    return value - (1 << width) if signed and value >> (width - 1) else value


def data_field(data, name, signed=False):
    return extract(data, *DATA[name], signed=signed)


def user_field(user, name):
    return extract(user, *USER[name])


def data_mask(*names):
    """The tdata bits of the named fields."""
    return sum(((1 << width) - 1) << low for low, width in (DATA[name] for name in names))

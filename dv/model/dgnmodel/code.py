from functools import lru_cache

import numpy as np

LFSR_MASK = 0x1FFF

L5_FIRST_TAPS = 0x1B00
L5_SECOND_TAPS = 0x18ED
L5_LENGTH = 10230
L5_SHORT_CYCLE = 8190
NH10 = (0x2B0, 10)
NH20 = (0x72B20, 20)


def lfsr_step(state, taps):
    feedback = bin(state & taps).count("1") & 1
    return ((state << 1) | feedback) & LFSR_MASK


def lfsr_out(state):
    return (state >> 12) & 1


@lru_cache(maxsize=256)
def _chip_bits(taps_a, taps_b, init_a, init_b, length, short_cycle):
    bits = np.zeros(length, dtype=np.int8)
    state_a = init_a
    state_b = init_b
    for chip in range(length):
        if chip > 0:
            state_a = init_a if chip == short_cycle else lfsr_step(state_a, taps_a)
            state_b = lfsr_step(state_b, taps_b)
        bits[chip] = lfsr_out(state_a) ^ lfsr_out(state_b)
    bits.setflags(write=False)
    return bits


def chip_bits(taps_a, taps_b, init_a, init_b, length, short_cycle):
    """Chip bits 0 to length-1 of one component."""
    return _chip_bits(taps_a & LFSR_MASK, taps_b & LFSR_MASK, init_a & LFSR_MASK,
                      init_b & LFSR_MASK, int(length), int(short_cycle))


def chip_values(taps_a, taps_b, init_a, init_b, length, short_cycle):
    """Chip values (+1 for bit 0, -1 for bit 1) as int64."""
    bits = chip_bits(taps_a, taps_b, init_a, init_b, length, short_cycle)
    return 1 - 2 * bits.astype(np.int64)


def split_pair(value):
    """Low and high 13-bit fields of a taps or states register."""
    return value & LFSR_MASK, (value >> 16) & LFSR_MASK


def secondary_chip(code, index):
    """Secondary chip value at an index: +1 for bit 0, -1 for bit 1."""
    return -1 if (code >> index) & 1 else 1


def secondary_values(code, length):
    return np.array([secondary_chip(code, k) for k in range(length)], dtype=np.int64)

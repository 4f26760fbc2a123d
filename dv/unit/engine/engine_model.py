"""Acquisition engine reference, written from the specification.

Capture, replay correlation, cell energy and accumulation, as the engine
document defines them, computed directly with NumPy.
"""

import numpy as np

LFSR_BITS = 13
LFSR_MASK = (1 << LFSR_BITS) - 1
TAPS = 64
SCALED_MAX = 32767
ENERGY_MAX = (1 << 32) - 1

# carrier states 0 to 7 as (cos, sin), odd multiples of 22.5 degrees
CARRIER = [(2, 1), (1, 2), (-1, 2), (-2, 1), (-2, -1), (-1, -2), (1, -2), (2, -1)]


def lfsr_step(state, taps):
    feedback = bin(state & taps).count("1") & 1
    return ((state << 1) | feedback) & LFSR_MASK


def chip_bits(length, short_cycle, taps_a, taps_b, init_a, init_b):
    """Chip bits 0..L-1 of one component (1 stands for -1)."""
    bits = np.zeros(length, dtype=np.int64)
    state_a, state_b = init_a, init_b
    for chip in range(length):
        if chip > 0:
            state_a = init_a if chip == short_cycle else lfsr_step(state_a, taps_a)
            state_b = lfsr_step(state_b, taps_b)
        bits[chip] = ((state_a >> (LFSR_BITS - 1)) ^ (state_b >> (LFSR_BITS - 1))) & 1
    return bits


def requantize(value, threshold):
    negative = 1 if value < 0 else 0
    large = 1 if abs(value) >= threshold else 0
    return large | (negative << 1)


def capture(samples_i, samples_q, length, threshold):
    """One period of samples (4L) to 2L nibbles and the bank words."""
    half = 2 * length
    nibbles = np.zeros(half, dtype=np.int64)
    for pair in range(half):
        sum_i = int(samples_i[2 * pair]) + int(samples_i[2 * pair + 1])
        sum_q = int(samples_q[2 * pair]) + int(samples_q[2 * pair + 1])
        nibbles[pair] = requantize(sum_i, threshold) | (requantize(sum_q, threshold) << 2)
    words = [0] * ((half + 7) // 8)
    for pair in range(half):
        words[pair >> 3] |= int(nibbles[pair]) << (4 * (pair & 7))
    return nibbles, words


def nibble_values(nibbles):
    def value(sign, large):
        return (1 - 2 * sign) * (1 + 2 * large)
    sample_i = value((nibbles >> 1) & 1, nibbles & 1)
    sample_q = value((nibbles >> 3) & 1, (nibbles >> 2) & 1)
    return sample_i, sample_q


def replay(nibbles, length, request, codes):
    """The 64 taps' data and pilot I and Q sums of one replay."""
    half = 2 * length
    steps = half + TAPS - 1
    sample_i, sample_q = nibble_values(nibbles)
    unwrapped = request["address"] + np.arange(steps)
    address = unwrapped % half
    wrapped = unwrapped >= half
    phase = (request["phase"] + address.astype(np.uint64) * np.uint64(request["rate"])) % (1 << 32)
    state = (phase >> 29).astype(np.int64)
    cosine = np.array([CARRIER[k][0] for k in range(8)])[state]
    sine = np.array([CARRIER[k][1] for k in range(8)])[state]
    value_i = sample_i[address]
    value_q = sample_q[address]
    wiped_i = value_i * cosine + value_q * sine
    wiped_q = value_q * cosine - value_i * sine
    if request["pilot_only"]:
        secondary = np.where(wrapped, request["sec_second"], request["sec_first"])
        sign = 1 - 2 * secondary
        wiped_i = wiped_i * sign
        wiped_q = wiped_q * sign

    data_chips, pilot_chips = codes
    code_sample = np.arange(half) >> 1
    data = 1 - 2 * data_chips[code_sample]
    pilot = 1 - 2 * pilot_chips[code_sample]
    sums = np.zeros((TAPS, 4), dtype=np.int64)
    for tap in range(TAPS):
        window = slice(TAPS - 1 - tap, TAPS - 1 - tap + half)
        sums[tap, 0] = np.sum(data * wiped_i[window])
        sums[tap, 1] = np.sum(data * wiped_q[window])
        sums[tap, 2] = np.sum(pilot * wiped_q[window])
        sums[tap, 3] = -np.sum(pilot * wiped_i[window])
    return sums


def scale_clamp(value, shift):
    shifted = int(value) >> shift
    return max(-SCALED_MAX, min(SCALED_MAX, shifted))


def energies(sums, scale, pilot_only):
    """Term energy of each tap's cell."""
    result = []
    for tap in range(TAPS):
        scaled = [scale_clamp(value, scale) for value in sums[tap]]
        energy = scaled[2] ** 2 + scaled[3] ** 2
        if not pilot_only:
            energy += scaled[0] ** 2 + scaled[1] ** 2
        result.append(energy)
    return result


def accumulate(old, term, first):
    if first:
        return term
    return min(ENERGY_MAX, old + term)

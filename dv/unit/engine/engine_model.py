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
    wraps = unwrapped // half
    phase = (request["phase"] + address.astype(np.uint64) * np.uint64(request["rate"])) % (1 << 32)
    state = (phase >> 29).astype(np.int64)
    cosine = np.array([CARRIER[k][0] for k in range(8)])[state]
    sine = np.array([CARRIER[k][1] for k in range(8)])[state]
    value_i = sample_i[address]
    value_q = sample_q[address]
    wiped_i = value_i * cosine + value_q * sine
    wiped_q = value_q * cosine - value_i * sine
    if request["pilot_only"]:
        chips = request["sec"] if "sec" in request else \
            [request["sec_first"], request["sec_second"], request["sec_second"]]
        secondary = np.array(chips)[wraps]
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


def pilot_scaled(sums, scale):
    """Scaled pilot I and Q of each tap, for the coherent sums over K captures."""
    return [(scale_clamp(sums[tap][2], scale), scale_clamp(sums[tap][3], scale))
            for tap in range(TAPS)]


def coherent_add(old, value, first):
    if first:
        return value
    return max(-SCALED_MAX, min(SCALED_MAX, old + value))


def accumulate(old, term, first):
    if first:
        return term
    return min(ENERGY_MAX, old + term)


# scheduler arithmetic

MASK32 = (1 << 32) - 1
CARRIER_PER_HERTZ = 53740
CODE_PER_CARRIER = 37347542
PAIRS_MAX = 19


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


# clocks to drain one replay's 64 cells, and the replay set-up
DRAIN_CLOCKS_DUAL = 264
DRAIN_CLOCKS_PILOT = 264
REPLAY_SETUP = 64


def budget_fits(length, pairs, pilot_only=False):
    """R (max(2L, D) + 63 + set-up) <= 40 L, D the drain of the job's mode."""
    drain = DRAIN_CLOCKS_PILOT if pilot_only else DRAIN_CLOCKS_DUAL
    return pairs * (max(2 * length, drain) + 63 + REPLAY_SETUP) <= 40 * length


COHERENT_MAX = 100
COHERENT_PAIRS_MAX = 9


def refusal_reasons(job, length):
    """Every refusal rule that the job breaks, checked at its push."""
    pairs, coherent = job["pairs"], job["coherent"]
    rules = {
        "pairs": pairs == 0 or pairs > PAIRS_MAX,
        "budget": not budget_fits(length, pairs, job["mode"] == 1),
        "terms": job["terms"] == 0,
        "bins": job["bin_count"] == 0,
        "blocks": job["block_count"] == 0,
        "mode": job["mode"] >= 2,
        "coherent": coherent == 0,
        "coherent-dual": coherent > 1 and job["mode"] == 0,
        "coherent-max": coherent > COHERENT_MAX,
        "coherent-pairs": coherent > 1 and pairs > COHERENT_PAIRS_MAX,
    }
    return sorted(name for name, broken in rules.items() if broken)


def job_refused(job, length):
    return bool(refusal_reasons(job, length))


def bin_values(job, length, bin_number):
    """Carrier rate, cycles per period (low 32 bits) and code Doppler of a bin.

    A channel's reacquisition job has one bin at twice the channel's rate.
    """
    if "rate" in job:
        rate = signed32(job["rate"])
    else:
        first = job["first_bin"] - (1 << 16) if job["first_bin"] >> 15 else job["first_bin"]
        frequency = first + bin_number * job["bin_step"]
        rate = signed32((frequency * CARRIER_PER_HERTZ) >> 8)
    cycles = (rate * 2 * length) & MASK32
    doppler = signed32((rate * 2 * length * CODE_PER_CARRIER) >> 31)
    return rate, cycles, doppler


def block_count_of(length):
    """B = ceil(2L / 64), the blocks of a code period."""
    return (2 * length + 63) // 64


def replay_start(job, length, pilot_length, sec_pilot, period, bin_number, block):
    """Start address, phase and secondary chips of one replay."""
    rate, cycles, doppler = bin_values(job, length, bin_number)
    pilot_length = max(pilot_length, 1)
    elapsed = (period - job["reference"]) & MASK32
    half = 2 * length
    # the unwrapped, signed start 64 k + 1/2 - t D / 2^32, rounded down
    start = ((64 * block << 32) + (1 << 31) - elapsed * doppler) >> 32
    address = start % half
    wraps = start // half
    index = (job["nh_phase"] + elapsed - wraps) % pilot_length
    return {
        "rate": rate & MASK32,
        "phase": (elapsed * cycles) & MASK32,
        "address": address,
        "start": start,
        "sec": [(sec_pilot >> ((index - step) % pilot_length)) & 1 for step in range(3)],
    }


def schedule(job, length, pilot_length, sec_pilot, first_period, skip_at=()):
    """Replay requests of a job in the order they are offered.

    Each term takes K captures. skip_at holds the offer numbers that the core
    skips. A skip restarts the group from its first capture in the next
    period, and cells of the restarted group's last capture whose slot
    already finished are marked ignored.
    """
    pairs = [(b, job["first_block"] + j)
             for b in range(job["bin_count"]) for j in range(job["block_count"])]
    groups = [pairs[index:index + job["pairs"]] for index in range(0, len(pairs), job["pairs"])]
    requests = []
    group_info = []
    offers = 0
    period = first_period
    coherent = job["coherent"]
    for group_number, group in enumerate(groups):
        committed = 0
        step = 0
        start = period
        while step < job["terms"] * coherent:
            term, capture = divmod(step, coherent)
            restarted = False
            for slot, (bin_number, block) in enumerate(group):
                last = term == job["terms"] - 1
                block_last = capture == coherent - 1
                final = last and block_last
                request = {
                    "period": period, "slot": slot, "first": term == 0, "last": last,
                    "block_first": capture == 0, "block_last": block_last,
                    "bin": bin_number, "block": block,
                    "ignore": final and slot < committed,
                    "group_end": final and slot == len(group) - 1,
                    "group": group_number,
                    "skipped": offers in skip_at,
                }
                request.update(replay_start(job, length, pilot_length, sec_pilot, period,
                                            bin_number, block))
                requests.append(request)
                offers += 1
                if request["skipped"]:
                    if final and slot > committed:
                        committed = slot
                    period += 1
                    step = 0
                    start = period
                    restarted = True
                    break
            if restarted:
                continue
            if step == job["terms"] * coherent - 1:
                group_info.append({"period": start, "captures": period - first_period + 1})
            step += 1
            period += 1
    return requests, group_info


def job_cells(job, length, short_cycle, taps, captures, requests):
    """Cells in the order the core presents them after each last term."""
    codes = (chip_bits(length, short_cycle, taps[0], taps[1],
                       job["data_states"] & 0x1FFF, job["data_states"] >> 13),
             chip_bits(length, short_cycle, taps[2], taps[3],
                       job["pilot_states"] & 0x1FFF, job["pilot_states"] >> 13))
    pilot_only = job["mode"] == 1
    coherent = job["coherent"] > 1
    accumulators = {}
    coherent_sums = {}
    cells = []
    for request in requests:
        if request["skipped"]:
            continue
        replay_request = dict(request, pilot_only=pilot_only)
        sums = replay(captures[request["period"]], length, replay_request, codes)
        slot = request["slot"]
        if coherent:
            scaled = pilot_scaled(sums, job["scale"])
            for tap in range(TAPS):
                old_i, old_q = coherent_sums.get((slot, tap), (0, 0))
                coherent_sums[(slot, tap)] = (
                    coherent_add(old_i, scaled[tap][0], request["block_first"]),
                    coherent_add(old_q, scaled[tap][1], request["block_first"]))
            if not request["block_last"]:
                continue
            terms = [coherent_sums[(slot, tap)][0] ** 2 + coherent_sums[(slot, tap)][1] ** 2
                     for tap in range(TAPS)]
        else:
            terms = energies(sums, job["scale"], pilot_only)
        for tap in range(TAPS):
            key = (slot, tap)
            accumulators[key] = accumulate(accumulators.get(key, 0), terms[tap], request["first"])
        if request["last"] and request["block_last"]:
            for tap in range(TAPS):
                cells.append({
                    "bin": request["bin"], "block": request["block"], "offset": TAPS - 1 - tap,
                    "energy": accumulators[(slot, tap)], "ignore": request["ignore"],
                    "group_end": request["group_end"] and tap == TAPS - 1,
                    "group": request["group"],
                })
    return cells


def peak_record(job, length, cells, group_info, number, source=31):
    """The peak list record, header first, sequence field zero.

    number is the host job number, or the generation for a channel's job,
    whose source is the channel. Cells are counted from the job's first cell,
    a cell 2L or more above it is a duplicate, and offsets are reported
    modulo 2L.
    """
    peaks = []
    total = 0
    count = 0
    stopped_group = None
    for cell in cells:
        offset = 64 * cell["block"] + cell["offset"]
        if not cell["ignore"] and offset - 64 * job["first_block"] < 2 * length:
            total += cell["energy"]
            count += 1
            if cell["energy"] > job["threshold"]:
                place = sum(1 for peak in peaks if peak[0] >= cell["energy"])
                peaks.insert(place, (cell["energy"], cell["bin"], offset % (2 * length)))
                peaks = peaks[:4]
        if cell["group_end"] and job["stop"] and peaks:
            stopped_group = cell["group"]
            break
    info = group_info[stopped_group] if stopped_group is not None else group_info[-1]
    floor = total // count if count else 0
    words = [(5 << 28) | (source << 23) | (12 << 16),
             (int(bool(peaks)) << 4) | (number & 15), info["period"] & MASK32, floor,
             info["captures"]]
    for index in range(4):
        if index < len(peaks):
            energy, bin_number, offset = peaks[index]
            words.extend([(bin_number << 16) | offset, energy])
        else:
            words.extend([0, 0])
    return words, stopped_group


# aided reacquisition and automatic handoff

REACQ_CONFIG_RESET = 0x000A0102
REACQ_BLOCKS_MAX = 9
ARM_LEAD = 8


def reacq_config_legal(value):
    blocks, terms, coherent = value & 15, (value >> 8) & 0xFF, (value >> 16) & 0x7F
    return 1 <= blocks <= REACQ_BLOCKS_MAX and terms >= 1 and 1 <= coherent <= COHERENT_MAX


def rebuild_period(low, latest):
    """The latest period not after latest whose low 16 bits are low."""
    return (latest - ((latest - low) & 0xFFFF)) & MASK32


def reacq_job(request, config, threshold, length, pilot_length, latest):
    """The pilot reacquisition job that a channel's request forms when it is taken.

    request holds the channel's rate r, the dump's epoch position p, the low
    bits of its period P, its pilot index n and the LFSR states; config is
    REACQ_CONFIG and latest the frame period seen when the job sets up.
    """
    samples = 4 * length
    period = rebuild_period(request["period"], latest)
    if request["position"] + 1 == samples:
        first, reference = 0, (period + 1) & MASK32
    else:
        first, reference = request["position"] + 1, period
    offset = first // 2
    # R = min(c, B) signed blocks centred on the replica
    blocks = min(config & 15, block_count_of(length))
    return {
        "rate": (2 * request["rate"]) & MASK32, "first_bin": 0, "bin_count": 1, "bin_step": 0,
        "first_block": (offset + 32 - 32 * blocks) // 64,
        "block_count": blocks, "pairs": blocks, "terms": (config >> 8) & 0xFF,
        "coherent": (config >> 16) & 0x7F, "threshold": threshold, "mode": 1, "stop": 1,
        "nh_phase": (request["pilot_index"] + 1) % max(pilot_length, 1),
        "scale": (config >> 24) & 15, "data_states": request["data_states"],
        "pilot_states": request["pilot_states"], "reference": reference,
    }


def handoff_kept(channel, advanced_channels):
    """A host job hands off only if its channel's generation never advanced after the push."""
    return channel not in advanced_channels


def handoff_words(job, length, record, code_nominal):
    """Channel, generation, detected, then the values written at a detected handoff."""
    place = record[5]
    bin_number, offset = place >> 16, place & 0xFFFF
    rate, _, doppler = bin_values(job, length, bin_number)
    carrier = rate >> 1
    code = code_nominal + ((carrier * CODE_PER_CARRIER) >> 32)
    code = max(0, min(MASK32, code))
    arm_period = (record[2] + job["terms"] * job["coherent"] - 1 + ARM_LEAD) & MASK32
    elapsed = (arm_period - job["reference"]) & MASK32
    arm = (((offset << 32) + (1 << 31) - elapsed * doppler) >> 32) % (2 * length)
    return [carrier & MASK32, code, ((arm_period & 0xFFFF) << 16) | (2 * arm),
            job["data_states"], job["pilot_states"]]

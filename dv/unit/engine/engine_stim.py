#!/usr/bin/env python3
"""Builds one engine case: frames, replay requests and the expected results."""

import argparse
import random
from pathlib import Path

import numpy as np

import engine_model as model

# case name: code length, short cycle, pairs per group (R), terms (M),
# pilot alone, scale shift, skips expected, captures per term (K), start
# addresses within 62 of the end of the capture
CASES = {
    "dual": (64, 40, 3, 2, False, 0, False, 1, False),
    "extreme": (100, 100, 2, 2, True, 0, False, 1, False),
    "pilot": (100, 7, 2, 3, True, 2, False, 1, False),
    "budget": (64, 40, 6, 2, False, 1, False, 1, False),
    "overrun": (16, 9, 5, 2, False, 1, True, 1, False),
    "wrap": (100, 70, 2, 3, True, 0, False, 1, True),
    "coherent": (1100, 1023, 2, 3, True, 0, False, 3, False),
    # as dual, with every register of the core unknown at the start
    "unknown": (64, 40, 3, 2, False, 0, False, 1, False),
}

REQUEST_WORDS = 14
SCALED_MAX = 32767
SECONDARY_CHIPS = 3


def pack_states(first, second):
    return first | (second << 13)


def write_hex(path, values, width=8):
    with open(path, "w") as handle:
        for value in values:
            handle.write("%0*x\n" % (width, value & ((1 << (4 * width)) - 1)))


# clocks of one drain of 64 cells, four sums a cell in either mode
DRAIN_CLOCKS = 264


def budget_fits(length, pairs):
    return pairs * (max(2 * length, DRAIN_CLOCKS) + 63 + 64) <= 40 * length


def replay(nibbles, length, request, codes):
    """Tap sums of one replay, the secondary chip stepping at every wrap of the address."""
    half = 2 * length
    steps = half + model.TAPS - 1
    sample_i, sample_q = model.nibble_values(nibbles)
    unwrapped = request["address"] + np.arange(steps)
    address = unwrapped % half
    wraps = np.minimum(unwrapped // half, SECONDARY_CHIPS - 1)
    phase = (request["phase"] + address.astype(np.uint64) * np.uint64(request["rate"])) % (1 << 32)
    state = (phase >> 29).astype(np.int64)
    cosine = np.array([model.CARRIER[k][0] for k in range(8)])[state]
    sine = np.array([model.CARRIER[k][1] for k in range(8)])[state]
    value_i = sample_i[address]
    value_q = sample_q[address]
    wiped_i = value_i * cosine + value_q * sine
    wiped_q = value_q * cosine - value_i * sine
    if request["pilot_only"]:
        sign = 1 - 2 * ((request["sec"] >> wraps) & 1)
        wiped_i = wiped_i * sign
        wiped_q = wiped_q * sign

    data_chips, pilot_chips = codes
    code_sample = np.arange(half) >> 1
    data = 1 - 2 * data_chips[code_sample]
    pilot = 1 - 2 * pilot_chips[code_sample]
    sums = np.zeros((model.TAPS, 4), dtype=np.int64)
    for tap in range(model.TAPS):
        window = slice(model.TAPS - 1 - tap, model.TAPS - 1 - tap + half)
        sums[tap, 0] = np.sum(data * wiped_i[window])
        sums[tap, 1] = np.sum(data * wiped_q[window])
        sums[tap, 2] = np.sum(pilot * wiped_q[window])
        sums[tap, 3] = -np.sum(pilot * wiped_i[window])
    return sums


def coherent_add(old, value, first):
    if first:
        return value
    return max(-SCALED_MAX, min(SCALED_MAX, old + value))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--case", choices=sorted(CASES), default="dual")
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()

    (length, short_cycle, pairs, terms, pilot_only, scale, skips, block,
     near_end) = CASES[arguments.case]
    if budget_fits(length, pairs) == skips:
        raise SystemExit("case %s contradicts the period budget" % arguments.case)
    rng = random.Random(arguments.seed)
    generator = np.random.default_rng(arguments.seed)
    samples = 4 * length
    half = 2 * length
    threshold = rng.randint(2, 6)
    taps = [rng.randrange(1, 1 << 13) | 1 for _ in range(4)]
    data_states = [pack_states(rng.randrange(1, 1 << 13), rng.randrange(1, 1 << 13))
                   for _ in range(pairs)]
    pilot_states = [pack_states(rng.randrange(1, 1 << 13), rng.randrange(1, 1 << 13))
                    for _ in range(pairs)]
    captures_used = terms * block
    periods = captures_used + 3

    # samples: a pilot replica of the first pair's code at a chosen offset, plus noise
    pilot_bits = model.chip_bits(length, short_cycle, taps[2], taps[3],
                                 pilot_states[0] & 0x1FFF, pilot_states[0] >> 13)
    offset = rng.randrange(samples)
    if block > 1:
        offset &= ~3
    replica = np.roll(np.repeat(1 - 2 * pilot_bits, 4), offset)
    total = periods * samples
    signal = np.tile(replica, periods) * 2
    noise_i = generator.integers(-5, 6, total)
    noise_q = generator.integers(-5, 6, total)
    if block > 1:
        # a strong pilot, so that the coherent sums of the aligned taps saturate
        signal = signal * 3
        noise_i = generator.integers(-1, 2, total)
        noise_q = generator.integers(-1, 2, total)
    frames_i = np.clip(noise_i + signal, -8, 7)
    frames_q = np.clip(noise_q - signal, -8, 7)
    if arguments.case == "extreme":
        # full-scale samples on a fixed carrier state, so that every product
        # is 9 in even periods and -9 in odd ones, and the data partials of
        # the pilot-alone mode change by the most either way between spills
        sign = np.repeat(np.array([1, -1] * periods)[:periods], samples)
        frames_i = np.where(sign > 0, 7, -8)
        frames_q = np.where(sign > 0, 7, -8)
    write_hex(arguments.folder / "samples.hex",
              [((int(i) & 15) << 4) | (int(q) & 15) for i, q in zip(frames_i, frames_q)], 2)

    captures = []
    words = []
    for period in range(periods):
        window = slice(period * samples, (period + 1) * samples)
        nibbles, bank = model.capture(frames_i[window], frames_q[window], length, threshold)
        captures.append(nibbles)
        words.extend(bank)
    words_per_period = (half + 7) // 8

    # one group: R pairs replayed on K M consecutive captures from period 0
    requests = []
    expected_sums = []
    cells = {}
    cell_order = []
    coherent = {}
    coherent_words = []
    for capture in range(captures_used):
        term, step = divmod(capture, block)
        for pair in range(pairs):
            request = {
                "period": capture,
                "pair": pair,
                "first": term == 0,
                "last": term == terms - 1,
                "block_first": step == 0,
                "block_last": step == block - 1,
                "coherent": block > 1,
                "pilot_only": pilot_only,
                "scale": scale,
                "tag": rng.randrange(1 << 18),
                "address": rng.choice([0, half - 1, half - 20, rng.randrange(half)]),
                "rate": rng.randrange(1 << 32),
                "phase": rng.randrange(1 << 32),
                "sec": rng.randrange(1 << SECONDARY_CHIPS),
                "data_states": data_states[pair],
                "pilot_states": pilot_states[pair],
            }
            if pair == 0:
                request["rate"] = rng.randrange(1 << 20)
            if near_end:
                request["address"] = rng.choice([half - 62, half - 1, rng.randrange(half - 62, half)])
            if block > 1 and pair == 0:
                # tap 31 on the replica with no secondary sign, the carrier
                # turned by half a cycle every term so that the sums
                # saturate both ways
                request["address"] = (offset // 2 - 32) % half
                request["rate"] = 0
                request["phase"] = (term & 1) << 31
                request["sec"] = 0
            if arguments.case == "extreme":
                request["rate"] = 0
                request["phase"] = rng.randrange(1 << 29)
                request["sec"] = 0
            requests.append(request)
            codes = (model.chip_bits(length, short_cycle, taps[0], taps[1],
                                     data_states[pair] & 0x1FFF, data_states[pair] >> 13),
                     model.chip_bits(length, short_cycle, taps[2], taps[3],
                                     pilot_states[pair] & 0x1FFF, pilot_states[pair] >> 13))
            sums = replay(captures[capture], length, request, codes)
            if not expected_sums:
                expected_sums = [int(value) for value in sums.flatten()]
            if block > 1:
                energies = []
                for tap in range(model.TAPS):
                    key = (pair, tap)
                    scaled_i = model.scale_clamp(sums[tap, 2], scale)
                    scaled_q = model.scale_clamp(sums[tap, 3], scale)
                    old_i, old_q = coherent.get(key, (0, 0))
                    sum_i = coherent_add(old_i, scaled_i, step == 0)
                    sum_q = coherent_add(old_q, scaled_q, step == 0)
                    coherent[key] = (sum_i, sum_q)
                    coherent_words.append(((sum_q & 0xFFFF) << 16) | (sum_i & 0xFFFF))
                    energies.append(sum_i ** 2 + sum_q ** 2)
                if step != block - 1:
                    continue
            else:
                energies = model.energies(sums, scale, pilot_only)
            for tap, energy in enumerate(energies):
                key = (pair, tap)
                cells[key] = model.accumulate(cells.get(key, 0), energy, term == 0)
                if term == terms - 1:
                    cell_order.append(key)

    request_words = []
    for request in requests:
        flags = (int(request["block_first"]) | (int(request["block_last"]) << 1) |
                 (int(request["coherent"]) << 2))
        request_words.extend([
            request["period"], request["pair"], int(request["first"]), int(request["last"]),
            int(request["pilot_only"]), request["scale"], request["tag"], request["address"],
            request["rate"], request["phase"], request["sec"], flags,
            request["data_states"], request["pilot_states"]])
    write_hex(arguments.folder / "requests.hex", request_words)
    write_hex(arguments.folder / "words.hex", words)
    write_hex(arguments.folder / "sums.hex", expected_sums)
    write_hex(arguments.folder / "cells.hex", [cells[key] for key in cell_order])
    write_hex(arguments.folder / "coherent.hex", coherent_words or [0])
    write_hex(arguments.folder / "config.hex", [
        length, short_cycle, taps[0], taps[1], taps[2], taps[3], threshold, periods,
        len(requests), len(cell_order), int(skips), words_per_period, terms, int(pilot_only),
        block, len(coherent_words)])


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Builds one engine case: frames, replay requests and the expected results."""

import argparse
import random
from pathlib import Path

import numpy as np

import engine_model as model

# case name: code length, short cycle, pairs per group (R), terms (M),
# pilot alone, scale shift, skips expected
CASES = {
    "dual": (64, 40, 3, 2, False, 0, False),
    "extreme": (100, 100, 2, 2, True, 0, False),
    "pilot": (100, 7, 2, 3, True, 2, False),
    "budget": (16, 9, 4, 2, False, 1, False),
    "overrun": (16, 9, 5, 2, False, 1, True),
}

REQUEST_WORDS = 14


def pack_states(first, second):
    return first | (second << 13)


def write_hex(path, values, width=8):
    with open(path, "w") as handle:
        for value in values:
            handle.write("%0*x\n" % (width, value & ((1 << (4 * width)) - 1)))


def budget_fits(length, pairs):
    return pairs * (2 * length + 63 + 64) <= 40 * length


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--case", choices=sorted(CASES), default="dual")
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()

    length, short_cycle, pairs, terms, pilot_only, scale, skips = CASES[arguments.case]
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
    periods = terms + 3

    # samples: a pilot replica of the first pair's code at a chosen offset, plus noise
    pilot_bits = model.chip_bits(length, short_cycle, taps[2], taps[3],
                                 pilot_states[0] & 0x1FFF, pilot_states[0] >> 13)
    offset = rng.randrange(samples)
    replica = np.roll(np.repeat(1 - 2 * pilot_bits, 4), offset)
    total = periods * samples
    signal = np.tile(replica, periods) * 2
    noise_i = generator.integers(-5, 6, total)
    noise_q = generator.integers(-5, 6, total)
    frames_i = np.clip(noise_i + signal, -8, 7)
    frames_q = np.clip(noise_q - signal, -8, 7)
    if arguments.case == "extreme":
        # full-scale samples on a fixed carrier state, so that every product
        # is 9 and the data partials of the pilot-alone mode reach 13 x 9
        frames_i = np.full(total, 7)
        frames_q = np.full(total, 7)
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

    # one group: R pairs replayed on M consecutive captures from period 0
    requests = []
    expected_sums = []
    cells = {}
    cell_order = []
    for term in range(terms):
        for pair in range(pairs):
            request = {
                "period": term,
                "pair": pair,
                "first": term == 0,
                "last": term == terms - 1,
                "pilot_only": pilot_only,
                "scale": scale,
                "tag": rng.randrange(1 << 18),
                "address": rng.choice([0, half - 1, half - 20, rng.randrange(half)]),
                "rate": rng.randrange(1 << 32),
                "phase": rng.randrange(1 << 32),
                "sec_first": rng.randrange(2),
                "sec_second": rng.randrange(2),
                "data_states": data_states[pair],
                "pilot_states": pilot_states[pair],
            }
            if pair == 0:
                request["rate"] = rng.randrange(1 << 20)
            if arguments.case == "extreme":
                request["rate"] = 0
                request["phase"] = rng.randrange(1 << 29)
                request["sec_first"] = 0
                request["sec_second"] = 0
            requests.append(request)
            codes = (model.chip_bits(length, short_cycle, taps[0], taps[1],
                                     data_states[pair] & 0x1FFF, data_states[pair] >> 13),
                     model.chip_bits(length, short_cycle, taps[2], taps[3],
                                     pilot_states[pair] & 0x1FFF, pilot_states[pair] >> 13))
            sums = model.replay(captures[term], length, request, codes)
            if not expected_sums:
                expected_sums = [int(value) for value in sums.flatten()]
            for tap, energy in enumerate(model.energies(sums, scale, pilot_only)):
                key = (pair, tap)
                cells[key] = model.accumulate(cells.get(key, 0), energy, term == 0)
                if term == terms - 1:
                    cell_order.append(key)

    request_words = []
    for request in requests:
        request_words.extend([
            request["period"], request["pair"], int(request["first"]), int(request["last"]),
            int(request["pilot_only"]), request["scale"], request["tag"], request["address"],
            request["rate"], request["phase"], request["sec_first"], request["sec_second"],
            request["data_states"], request["pilot_states"]])
    write_hex(arguments.folder / "requests.hex", request_words)
    write_hex(arguments.folder / "words.hex", words)
    write_hex(arguments.folder / "sums.hex", expected_sums)
    write_hex(arguments.folder / "cells.hex", [cells[key] for key in cell_order])
    write_hex(arguments.folder / "config.hex", [
        length, short_cycle, taps[0], taps[1], taps[2], taps[3], threshold, periods,
        len(requests), len(cell_order), int(skips), words_per_period, terms, int(pilot_only)])


if __name__ == "__main__":
    main()

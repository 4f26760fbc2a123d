#!/usr/bin/env python3
"""Builds one engine job case: frames, register accesses and the expected record."""

import argparse
import random
from pathlib import Path

import numpy as np

import engine_model as model

BASE = 0x200
JOB_BINS, JOB_BIN_STEP, JOB_BLOCKS, JOB_COUNTS = 0x200, 0x204, 0x208, 0x20C
JOB_THRESHOLD, JOB_CONTROL, JOB_DATA_STATES, JOB_PILOT_STATES = 0x210, 0x214, 0x218, 0x21C
JOB_REFERENCE, CAPTURE_THRESHOLD = 0x220, 0x224
JOB_PUSH, JOB_CANCEL, JOB_STATUS = 0x230, 0x234, 0x238

# case: code length, short cycle, job settings, offers to skip, refused job first
CASES = {
    "window": dict(length=1207, short=1100, pairs=19, terms=10, bins=19, blocks=3,
                   first_block=36, mode=0, scale=4, stop=0, skips=(), refused_first=False,
                   signal=False, elapsed=0),
    "pilot": dict(length=64, short=40, pairs=3, terms=2, bins=3, blocks=2, first_block=1,
                  mode=1, scale=1, stop=0, skips=(), refused_first=True, signal=True,
                  elapsed=37),
    "restart": dict(length=64, short=64, pairs=3, terms=3, bins=2, blocks=3, first_block=0,
                    mode=0, scale=2, stop=0, skips=(7,), refused_first=False, signal=True,
                    elapsed=5),
    "stop": dict(length=64, short=50, pairs=2, terms=2, bins=3, blocks=2, first_block=0,
                 mode=0, scale=2, stop=1, skips=(), refused_first=False, signal=True,
                 elapsed=100000),
    "short": dict(length=16, short=9, pairs=4, terms=2, bins=8, blocks=1, first_block=0,
                  mode=0, scale=1, stop=0, skips=(), refused_first=False, signal=True,
                  elapsed=3),
}


def write_hex(path, values, width=8):
    with open(path, "w") as handle:
        for value in values:
            handle.write("%0*x\n" % (width, value & ((1 << (4 * width)) - 1)))


def job_registers(job):
    return [
        (JOB_BINS, (job["first_bin"] & 0xFFFF) | (job["bin_count"] << 16)),
        (JOB_BIN_STEP, job["bin_step"]),
        (JOB_BLOCKS, job["first_block"] | (job["block_count"] << 16)),
        (JOB_COUNTS, job["pairs"] | (job["terms"] << 8) | (job["coherent"] << 16)),
        (JOB_THRESHOLD, job["threshold"]),
        (JOB_CONTROL, job["mode"] | (job["stop"] << 4) | (job["nh_phase"] << 16)
         | (job["scale"] << 24)),
        (JOB_DATA_STATES, (job["data_states"] & 0x1FFF) | ((job["data_states"] >> 13) << 16)),
        (JOB_PILOT_STATES, (job["pilot_states"] & 0x1FFF) | ((job["pilot_states"] >> 13) << 16)),
        (JOB_REFERENCE, job["reference"]),
    ]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--case", choices=sorted(CASES), default="pilot")
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    case = CASES[arguments.case]

    rng = random.Random(arguments.seed)
    generator = np.random.default_rng(arguments.seed)
    length = case["length"]
    samples = 4 * length
    taps = [rng.randrange(1, 1 << 13) | 1 for _ in range(4)]
    pilot_length = rng.choice([10, 20, 7])
    sec_pilot = rng.randrange(1 << pilot_length)
    capture_threshold = rng.randint(2, 6)
    first_period = 1

    job = {
        "first_bin": rng.randrange(-2000, 2000) & 0xFFFF, "bin_count": case["bins"],
        "bin_step": rng.choice([250, 500, 333]), "first_block": case["first_block"],
        "block_count": case["blocks"], "pairs": case["pairs"], "terms": case["terms"],
        "coherent": 1, "threshold": 0, "mode": case["mode"], "stop": case["stop"],
        "nh_phase": rng.randrange(32), "scale": case["scale"],
        "data_states": rng.randrange(1, 1 << 13) | (rng.randrange(1, 1 << 13) << 13),
        "pilot_states": rng.randrange(1, 1 << 13) | (rng.randrange(1, 1 << 13) << 13),
        "reference": (first_period - case["elapsed"]) & model.MASK32,
    }
    if model.job_refused(job, length):
        raise SystemExit("case %s is refused by its own settings" % arguments.case)

    requests, groups = model.schedule(job, length, pilot_length, sec_pilot, first_period,
                                      case["skips"])
    periods = requests[-1]["period"] + 3

    # samples: the job's pilot code at an offset, plus noise
    pilot_bits = model.chip_bits(length, case["short"], taps[2], taps[3],
                                 job["pilot_states"] & 0x1FFF, job["pilot_states"] >> 13)
    offset = rng.randrange(samples)
    replica = np.roll(np.repeat(1 - 2 * pilot_bits, 4), offset)
    total = periods * samples
    amplitude = 2 if case["signal"] else 0
    signal = np.tile(replica, periods) * amplitude
    frames_i = np.clip(generator.integers(-5, 6, total) + signal, -8, 7)
    frames_q = np.clip(generator.integers(-5, 6, total) - signal, -8, 7)
    write_hex(arguments.folder / "samples.hex",
              [((int(i) & 15) << 4) | (int(q) & 15) for i, q in zip(frames_i, frames_q)], 2)
    captures = [model.capture(frames_i[p * samples:(p + 1) * samples],
                              frames_q[p * samples:(p + 1) * samples], length,
                              capture_threshold)[0] for p in range(periods)]

    cells = model.job_cells(job, length, case["short"], taps, captures, requests)
    # a threshold between the median cell and the strongest, so that some cells qualify
    energies = sorted(cell["energy"] for cell in cells)
    job["threshold"] = energies[len(energies) // 2] if not case["stop"] else \
        (energies[len(energies) // 2] + energies[-1]) // 2
    number = 1 if case["refused_first"] else 0
    record, stopped = model.peak_record(job, length, cells, groups, number)
    if case["stop"] and stopped is None:
        raise SystemExit("stop case found nothing to detect")

    # register accesses: write, address, data, expected error, expected read, read mask
    operations = [(1, CAPTURE_THRESHOLD, capture_threshold, 0, 0, 0),
                  (0, CAPTURE_THRESHOLD, 0, 0, capture_threshold, 0xFFFFFFFF),
                  (0, JOB_PUSH, 0, 1, 0, 0), (1, JOB_STATUS, 0, 1, 0, 0),
                  (1, BASE + 0x28, 0, 1, 0, 0)]
    if case["refused_first"]:
        refused = dict(job, pairs=19)
        assert model.job_refused(refused, length)
        for address, value in job_registers(refused):
            operations.append((1, address, value, 0, 0, 0))
        operations.append((1, JOB_PUSH, 0, 0, 0, 0))
    for address, value in job_registers(job):
        operations.append((1, address, value | 0xC0000000 if address == JOB_BLOCKS else value,
                           0, 0, 0))
        expected = value
        operations.append((0, address, 0, 0, expected, 0xFFFFFFFF))
    operations.append((1, JOB_PUSH, 0, 0, 0, 0))
    flat = []
    for operation in operations:
        flat.extend(operation)
    write_hex(arguments.folder / "operations.hex", flat)
    write_hex(arguments.folder / "record.hex", record)
    write_hex(arguments.folder / "skips.hex", list(case["skips"]) + [0xFFFFFFFF])
    window_periods = len(groups) * job["terms"] if arguments.case == "window" else 0
    write_hex(arguments.folder / "config.hex", [
        length, case["short"], taps[0], taps[1], taps[2], taps[3], sec_pilot, pilot_length,
        periods, len(operations), len(case["skips"]), int(case["refused_first"]),
        window_periods, job["pairs"], first_period])


if __name__ == "__main__":
    main()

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
REACQ_CONFIG, REACQ_THRESHOLD = 0x240, 0x244
CODE_NOMINAL = 0x40000000

# case: code length, short cycle, job settings, offers to skip, and the pushes that come
# before the job whose record is checked (extra), or the cancel in mid-run (cancel_at)
BASE_CASE = dict(first_block=0, coherent=1, stop=0, skips=(), extra=None, signal=True,
                 elapsed=0, cancel_at=None, first_bin=None, threshold="median", handoff=None,
                 advance=None)
CASES = {
    "window": dict(length=1207, short=1100, pairs=19, terms=10, bins=19, blocks=3,
                   first_block=36, mode=0, scale=4, signal=False),
    "pilot": dict(length=64, short=40, pairs=3, terms=2, bins=3, blocks=2, first_block=1,
                  mode=1, scale=1, extra="budget", elapsed=37),
    "restart": dict(length=64, short=64, pairs=3, terms=3, bins=2, blocks=3, mode=0, scale=2,
                    skips=(7,), elapsed=5),
    "stop": dict(length=64, short=50, pairs=2, terms=2, bins=3, blocks=2, mode=0, scale=2,
                 stop=1, elapsed=100000),
    "short": dict(length=20, short=9, pairs=2, terms=2, bins=8, blocks=1, mode=0, scale=1,
                  elapsed=3),
    # the largest R that the drain admits at L = 64, one more refused first,
    # and R replays in every period of the job
    "drain": dict(length=64, short=50, pairs=6, terms=3, bins=2, blocks=6, mode=0, scale=2,
                  extra="budget-next", elapsed=5),
    "drain-pilot": dict(length=64, short=47, pairs=6, terms=2, bins=2, blocks=6,
                        first_block=1, mode=1, scale=1, extra="budget-next", elapsed=9),
    "refused": dict(length=98, short=60, pairs=2, terms=2, bins=2, blocks=2, mode=0, scale=2,
                    extra="rules", elapsed=11),
    "full": dict(length=64, short=33, pairs=3, terms=2, bins=2, blocks=1, mode=0, scale=2,
                 extra="full", elapsed=2),
    "cancel": dict(length=64, short=64, pairs=2, terms=2, bins=2, blocks=2, mode=0, scale=2,
                   extra="running", cancel_at=4, elapsed=9),
    "wrap": dict(length=100, short=90, pairs=2, terms=2, bins=2, blocks=2, first_block=2,
                 mode=1, scale=1, elapsed=6),
    "drift": dict(length=64, short=64, pairs=1, terms=3, bins=1, blocks=1, mode=1, scale=1,
                  first_bin=8000, elapsed="crossing"),
    "few": dict(length=64, short=50, pairs=3, terms=2, bins=2, blocks=2, mode=0, scale=2,
                threshold="third", elapsed=4),
    "ties": dict(length=64, short=61, pairs=3, terms=2, bins=2, blocks=2, mode=0, scale=7,
                 threshold="zero", signal=False, elapsed=8),
    "coherent": dict(length=64, short=45, pairs=3, terms=2, bins=2, blocks=2, mode=1,
                     scale=2, coherent=3, skips=(4, 21), elapsed=21),
    # the blocks run from 6, past B = 4, so offsets are reported modulo 2L, and
    # the detected job hands channel 9 off with the generation of its push
    "handoff": dict(length=100, short=77, pairs=3, terms=2, bins=2, blocks=3, first_block=6,
                    mode=0, scale=2, stop=1, handoff=9, elapsed=7),
    # the channel's generation advances while the job runs, so no handoff
    # follows the record
    "advance": dict(length=64, short=50, pairs=2, terms=2, bins=2, blocks=2, first_block=1,
                    mode=0, scale=2, stop=1, handoff=4, advance=[(2, "own", 1)], elapsed=3),
    # sixteen advances bring the 4-bit generation back to the push's value,
    # while the job waits in the queue or while it runs
    "advance-wait": dict(length=64, short=50, pairs=2, terms=2, bins=2, blocks=2, first_block=1,
                         mode=0, scale=2, stop=1, handoff=4, advance=[("wait", "own", 16)],
                         elapsed=3),
    "advance-run": dict(length=64, short=50, pairs=2, terms=2, bins=2, blocks=2, first_block=1,
                        mode=0, scale=2, stop=1, handoff=4, advance=[(2, "own", 16)], elapsed=3),
    # another channel advances while the job waits and while it runs
    "advance-other": dict(length=64, short=50, pairs=2, terms=2, bins=2, blocks=2,
                          first_block=1, mode=0, scale=2, stop=1, handoff=4,
                          advance=[("wait", "other", 16), (2, "other", 1)], elapsed=3),
}

# channel request cases: code length, REACQ settings, the host job running
# ahead (busy), and the frame period at the start (base)
REACQ_CASES = {
    # the dump ends period 0xFFFF at its last sample, so the job's reference
    # is 0x10000 and the low period bits wrap before the take; R = min(3, 2)
    # blocks from block -1
    "reacq": dict(length=64, short=50, config=0x01020203, base=0xFFFE),
    # R = min(9, 1), and two jobs end undetected
    "reacq-short": dict(length=32, short=20, config=0x00010109, base=0),
    "reacq-drop": dict(length=64, short=60, config=0x00010302, base=6),
    # the request's period 0xFFFF is rebuilt from frames of period 0x10005
    "reacq-busy": dict(length=64, short=41, config=0x00010202, base=0xFFFE),
}
ACTION_WORDS = 12
BEFORE_FRAMES = 0xFFFFFFFF
# actions taken after the pushes, while the queue is held, and the actions
# that hold and release it
WHILE_QUEUED = 0xFFFFFFFE
ACTION_GENERATION, ACTION_HOLD, ACTION_RELEASE = 2, 3, 4


# one job breaking each refusal rule in turn, checked against the model's own rules
RULE_BREAKS = [
    ("pairs", dict(pairs=0)), ("pairs", dict(pairs=20)), ("pairs", dict(pairs=31)),
    ("budget", dict(pairs=11)),
    ("terms", dict(terms=0)), ("bins", dict(bin_count=0)), ("blocks", dict(block_count=0)),
    ("mode", dict(mode=2)), ("mode", dict(mode=3)), ("coherent", dict(coherent=0)),
    ("coherent-dual", dict(coherent=2, mode=0)), ("coherent-max", dict(coherent=101, mode=1)),
    ("coherent-pairs", dict(coherent=2, pairs=10, mode=1)),
]
QUEUE_DEPTH = 15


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
        (JOB_CONTROL, job["mode"] | (job["stop"] << 4) | (job.get("handoff", 0) << 5)
         | (job.get("channel", 0) << 8) | (job["nh_phase"] << 16) | (job["scale"] << 24)),
        (JOB_DATA_STATES, (job["data_states"] & 0x1FFF) | ((job["data_states"] >> 13) << 16)),
        (JOB_PILOT_STATES, (job["pilot_states"] & 0x1FFF) | ((job["pilot_states"] >> 13) << 16)),
        (JOB_REFERENCE, job["reference"]),
    ]


def push_operations(job, expected_error=0):
    return [(1, address, value, 0, 0, 0) for address, value in job_registers(job)] + \
        [(1, JOB_PUSH, 0, expected_error, 0, 0)]


def refusal_bit(expected):
    return (0, JOB_STATUS, 0, 0, expected << 10, 1 << 10)


def extra_pushes(kind, job, length):
    """Pushes ahead of the checked job: operations, refusals and the numbers they take."""
    operations, refusals, numbers = [], 0, 0
    if kind == "budget":
        refused = dict(job, pairs=19)
        assert model.refusal_reasons(refused, length) == ["budget"]
        operations += push_operations(refused) + [refusal_bit(1)]
        refusals, numbers = 1, 1
    elif kind == "budget-next":
        refused = dict(job, pairs=job["pairs"] + 1)
        assert model.refusal_reasons(refused, length) == ["budget"]
        assert model.budget_fits(length, job["pairs"], job["mode"] == 1)
        operations += push_operations(refused) + [refusal_bit(1)]
        refusals, numbers = 1, 1
    elif kind == "rules":
        operations.append(refusal_bit(0))
        for rule, change in RULE_BREAKS:
            refused = dict(job, **change)
            # R above 19 always breaks the budget as well
            reasons = model.refusal_reasons(refused, length)
            assert rule in reasons and (len(reasons) == 1 or rule == "pairs"), (rule, reasons)
            operations += push_operations(refused) + [refusal_bit(1)]
            refusals += 1
            numbers += 1
    elif kind == "full":
        # one job runs, fifteen wait, and the next push finds the queue full
        operations += push_operations(job)
        operations += [(1, JOB_PUSH, 0, 0, 0, 0)] * QUEUE_DEPTH
        operations.append((0, JOB_STATUS, 0, 0, 0x100 | QUEUE_DEPTH, 0x10F))
        operations.append((1, JOB_PUSH, 0, 1, 0, 0))
        operations.append((0, JOB_STATUS, 0, 0, 0x100 | QUEUE_DEPTH, 0x70F))
        operations.append((1, JOB_CANCEL, 0, 0, 0, 0))
        operations.append((0, JOB_STATUS, 0, 0, 0, 0x60F))
        refused = dict(job, terms=0)
        operations += push_operations(refused) + [refusal_bit(1)]
        refusals, numbers = 1, QUEUE_DEPTH + 2
    elif kind == "running":
        # a long job that the cancel stops in mid-run
        operations += push_operations(dict(job, bin_count=6, terms=4))
        numbers = 1
    return operations, refusals, numbers


def crossing_elapsed(job, length):
    """Periods since the reference at which the start of block 0 first drops below zero."""
    doppler = model.bin_values(job, length, 0)[2]
    assert doppler > 0
    return ((1 << 31) + doppler) // doppler


def flat(entries):
    return [field for entry in entries for field in entry]


def write_files(folder, config, operations, late, records, skips, actions, handoffs):
    write_hex(folder / "operations.hex", flat(operations))
    write_hex(folder / "late.hex", flat(late) + [0] * 6)
    write_hex(folder / "record.hex", flat(records) + [0])
    write_hex(folder / "skips.hex", list(skips) + [0xFFFFFFFF])
    write_hex(folder / "actions.hex", flat(actions) + [0] * ACTION_WORDS)
    write_hex(folder / "handoffs.hex", flat(handoffs) + [0])
    write_hex(folder / "config.hex", config + [len(records), len(handoffs), len(actions),
                                               CODE_NOMINAL, 0])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--case", choices=sorted(CASES) + sorted(REACQ_CASES), default="pilot")
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    if arguments.case in REACQ_CASES:
        return reacq_main(arguments)
    case = dict(BASE_CASE, **CASES[arguments.case])

    rng = random.Random(arguments.seed)
    generator = np.random.default_rng(arguments.seed)
    length = case["length"]
    samples = 4 * length
    taps = [rng.randrange(1, 1 << 13) | 1 for _ in range(4)]
    pilot_length = rng.choice([10, 20, 7])
    sec_pilot = rng.randrange(1 << pilot_length)
    capture_threshold = rng.randint(2, 6)
    first_period = 1 if case["cancel_at"] is None else case["cancel_at"] + 1

    first_bin = rng.randrange(-2000, 2000) if case["first_bin"] is None else case["first_bin"]
    job = {
        "first_bin": first_bin & 0xFFFF, "bin_count": case["bins"],
        "bin_step": rng.choice([250, 500, 333]), "first_block": case["first_block"],
        "block_count": case["blocks"], "pairs": case["pairs"], "terms": case["terms"],
        "coherent": case["coherent"], "threshold": 0, "mode": case["mode"], "stop": case["stop"],
        "nh_phase": rng.randrange(32), "scale": case["scale"],
        "data_states": rng.randrange(1, 1 << 13) | (rng.randrange(1, 1 << 13) << 13),
        "pilot_states": rng.randrange(1, 1 << 13) | (rng.randrange(1, 1 << 13) << 13),
        "reference": 0,
    }
    actions, advanced_channels = [], []
    if case["handoff"] is not None:
        job.update(handoff=1, channel=case["handoff"])
        other = (case["handoff"] + 1) % 16
        generations = {case["handoff"]: 5, other: 9}
        actions = [[BEFORE_FRAMES, 0, ACTION_GENERATION, channel, generation] + [0] * 7
                   for channel, generation in sorted(generations.items())]
        held = any(at == "wait" for at, _, _ in case["advance"] or ())
        if held:
            actions.append([BEFORE_FRAMES, 0, ACTION_HOLD] + [0] * 9)
        for at, which, count in case["advance"] or ():
            channel = case["handoff"] if which == "own" else other
            for step in range(count):
                generations[channel] = (generations[channel] + 1) % 16
                actions.append([WHILE_QUEUED if at == "wait" else at, 3 + 2 * step,
                                ACTION_GENERATION, channel, generations[channel]] + [0] * 7)
                advanced_channels.append(channel)
        if held:
            actions.append([WHILE_QUEUED, 0, ACTION_RELEASE] + [0] * 9)
    elapsed = case["elapsed"]
    if elapsed == "crossing":
        # the first term starts at zero, the second at -1
        elapsed = crossing_elapsed(job, length) - 1
    job["reference"] = (first_period - elapsed) & model.MASK32
    if model.job_refused(job, length):
        raise SystemExit("case %s is refused by its own settings" % arguments.case)

    requests, groups = model.schedule(job, length, pilot_length, sec_pilot, first_period,
                                      case["skips"])
    periods = requests[-1]["period"] + 3

    # the cases for the wrap and the drift must reach what they are named after
    if arguments.case == "wrap":
        assert any(request["address"] >= 2 * length - 62 for request in requests)
    if arguments.case == "drift":
        starts = [request["start"] for request in requests]
        assert starts[0] == 0 and min(starts) < 0, starts
    if arguments.case in ("wrap", "drift"):
        # a secondary code whose chip after the second wrap differs from the one before it
        while not any(request["sec"][2] != request["sec"][1] for request in requests
                      if request["address"] >= 2 * length - 62):
            sec_pilot = rng.randrange(1 << pilot_length)
            requests, groups = model.schedule(job, length, pilot_length, sec_pilot,
                                              first_period, case["skips"])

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
    # a threshold between the median cell and the strongest, so that some cells qualify,
    # or one that lets at most two cells in, or every cell above zero
    energies = sorted(cell["energy"] for cell in cells)
    job["threshold"] = {
        "median": energies[len(energies) // 2],
        "third": energies[-3],
        "zero": 0,
    }[case["threshold"]]
    if case["stop"]:
        job["threshold"] = (energies[len(energies) // 2] + energies[-1]) // 2

    # register accesses: write, address, data, expected error, expected read, read mask
    operations = [(1, CAPTURE_THRESHOLD, capture_threshold, 0, 0, 0),
                  (0, CAPTURE_THRESHOLD, 0, 0, capture_threshold, 0xFFFFFFFF),
                  (0, JOB_PUSH, 0, 1, 0, 0), (1, JOB_STATUS, 0, 1, 0, 0),
                  (1, BASE + 0x28, 0, 1, 0, 0)]
    extra, refusals, number = extra_pushes(case["extra"], job, length)
    operations += extra
    checked = []
    for address, value in job_registers(job):
        checked.append((1, address, value | 0xC0000000 if address == JOB_BLOCKS else value,
                        0, 0, 0))
        checked.append((0, address, 0, 0, value, 0xFFFFFFFF))
    checked.append((1, JOB_PUSH, 0, 0, 0, 0))
    late = []
    if case["cancel_at"] is None:
        operations += checked
    else:
        late = [(1, JOB_CANCEL, 0, 0, 0, 0), (0, JOB_STATUS, 0, 0, 0, 0x60F)] + checked

    record, stopped = model.peak_record(job, length, cells, groups, number)
    if case["stop"] and stopped is None:
        raise SystemExit("stop case found nothing to detect")
    # the peaks of these cases must show what they are named after
    peak_energies = record[6::2]
    if arguments.case == "few":
        assert 0 in peak_energies, peak_energies
    if arguments.case == "ties":
        tied = [energy for energy in set(peak_energies) if peak_energies.count(energy) > 1]
        ranked = sorted(energies, reverse=True)
        assert tied or ranked[3] == ranked[4], (peak_energies, ranked[:6])

    handoffs = []
    if case["handoff"] is not None:
        assert record[1] >> 4, "handoff case found nothing to detect"
    if case["handoff"] is not None and model.handoff_kept(case["handoff"], advanced_channels):
        handoffs = [[case["handoff"], 5, 1] + model.handoff_words(job, length, record,
                                                                  CODE_NOMINAL)]
    window_periods = len(groups) * job["terms"] * job["coherent"] \
        if arguments.case in ("window", "drain", "drain-pilot") else 0
    refused_bit = int(refusals > 0)
    write_files(arguments.folder, [
        length, case["short"], taps[0], taps[1], taps[2], taps[3], sec_pilot, pilot_length,
        periods, len(operations), len(case["skips"]), refusals, window_periods, job["pairs"],
        first_period, len(late), case["cancel_at"] or 0, refused_bit, 0],
        operations, late, [record], case["skips"], actions, handoffs)


def reacq_registers(config):
    """Reset values, refused settings, then the case's own with reserved bits set."""
    readback = config & 0x0F7FFF0F
    operations = [(0, REACQ_CONFIG, 0, 0, model.REACQ_CONFIG_RESET, MASK_ALL),
                  (0, REACQ_THRESHOLD, 0, 0, 0, MASK_ALL)]
    for illegal in (0x000A0100, 0x000A010A, 0x000A0002, 0x00000102, 0x00650102):
        assert not model.reacq_config_legal(illegal)
        operations.append((1, REACQ_CONFIG, illegal, 1, 0, 0))
    operations += [(0, REACQ_CONFIG, 0, 0, model.REACQ_CONFIG_RESET, MASK_ALL),
                   (1, REACQ_CONFIG, config | 0xF00000F0, 0, 0, 0),
                   (0, REACQ_CONFIG, 0, 0, readback, MASK_ALL)]
    return operations


MASK_ALL = 0xFFFFFFFF


def request_action(period, position, channel, generation, fields):
    return [period, position, 1, channel, generation, fields["rate"], fields["position"],
            fields["period"] & 0xFFFF, fields["pilot_index"], fields["data_states"],
            fields["pilot_states"], 0]


def reacq_main(arguments):
    """A channel's request case: register accesses, requests, records and handoffs."""
    kind = arguments.case
    case = REACQ_CASES[kind]
    rng = random.Random(arguments.seed)
    generator = np.random.default_rng(arguments.seed)
    length, base = case["length"], case["base"]
    samples = 4 * length
    taps = [rng.randrange(1, 1 << 13) | 1 for _ in range(4)]
    pilot_length = rng.choice([10, 20, 7])
    sec_pilot = rng.randrange(1 << pilot_length)
    capture_threshold = rng.randint(2, 6)
    states = rng.randrange(1, 1 << 13) | (rng.randrange(1, 1 << 13) << 13)
    pilot_states = rng.randrange(1, 1 << 13) | (rng.randrange(1, 1 << 13) << 13)
    offset = 0 if kind == "reacq" else rng.randrange(1, samples)
    channel = rng.randrange(16)

    def fields(dump_period):
        return {"rate": rng.randrange(-30000, 30000) & model.MASK32,
                "position": (offset - 1) % samples, "period": (base + dump_period) & model.MASK32,
                "pilot_index": rng.randrange(pilot_length), "data_states": states,
                "pilot_states": pilot_states}

    # register accesses, timed actions, and the channel jobs that run to their end
    # as (request fields, generation, REACQ_CONFIG, frame period at the set-up)
    operations = [(1, CAPTURE_THRESHOLD, capture_threshold, 0, 0, 0)]
    operations += reacq_registers(case["config"])
    late, late_period, actions, runs, host = [], 0, [], [], None
    refusals, handoffs = 0, []
    if kind == "reacq":
        request = fields(1)
        actions.append(request_action(2, 0, channel, 0, request))
        runs.append((request, 0, case["config"], 2))
    elif kind == "reacq-short":
        operations += [(1, REACQ_THRESHOLD, MASK_ALL, 0, 0, 0),
                       (0, REACQ_THRESHOLD, 0, 0, MASK_ALL, MASK_ALL)]
        first = fields(0)
        actions.append(request_action(1, 0, channel, 0, first))
        runs.append((first, 0, case["config"], 1))
        config = 0x00020102
        late = [(1, REACQ_CONFIG, config, 0, 0, 0),
                (0, REACQ_CONFIG, 0, 0, config, MASK_ALL)]
        late_period = 3
        request = fields(3)
        actions.append(request_action(4, 0, channel, 0, request))
        runs.append((request, 0, config, 4))
    elif kind == "reacq-drop":
        # dropped at the take, stopped while it runs, then one that ends
        actions.append([BEFORE_FRAMES, 0, 2, channel, 2] + [0] * 7)
        actions.append(request_action(1, 0, channel, 1, fields(0)))
        actions.append(request_action(2, 0, channel, 2, fields(1)))
        actions.append([4, 10, 2, channel, 3] + [0] * 7)
        request = fields(6)
        actions.append(request_action(7, 0, channel, 3, request))
        runs.append((request, 3, case["config"], 7))
    else:
        # a host job runs with fifteen waiting when the request comes; the
        # request goes first, and JOB_CANCEL empties the queue but leaves it
        host = {"first_bin": rng.randrange(-2000, 2000) & 0xFFFF, "bin_count": 3,
                "bin_step": 500, "first_block": 0, "block_count": 2, "pairs": 2, "terms": 2,
                "coherent": 1, "threshold": 0, "mode": 0, "stop": 0,
                "nh_phase": rng.randrange(32), "scale": 2, "data_states": states,
                "pilot_states": pilot_states, "reference": (base + 1 - 4) & model.MASK32}
        request = fields(1)
        actions.append(request_action(2, 100, channel, 0, request))
        late = [(1, JOB_CANCEL, 0, 0, 0, 0), (0, JOB_STATUS, 0, 0, 0x100, 0x10F)]
        late_period = 9

    # the host job, its end fixing when the channel's job sets up
    host_requests = []
    if host is not None:
        host_requests, host_groups = model.schedule(host, length, pilot_length, sec_pilot,
                                                    base + 1)
        host_last = host_requests[-1]["period"] - base
        runs.append((request, 0, case["config"], host_last + 1))

    jobs = []
    for fields_, generation, config, latest in runs:
        job = model.reacq_job(fields_, config, 0, length, pilot_length, base + latest)
        requests, groups = model.schedule(job, length, pilot_length, sec_pilot,
                                          base + latest + 1)
        jobs.append((fields_, generation, job, requests, groups))
    last = max([request_["period"] - base for job_ in jobs for request_ in job_[3]] +
               [request_["period"] - base for request_ in host_requests])
    periods = last + 3

    # samples: the channel's pilot code starting at the offset, plus noise
    pilot_bits = model.chip_bits(length, case["short"], taps[2], taps[3], pilot_states & 0x1FFF,
                                 pilot_states >> 13)
    replica = np.roll(np.repeat(1 - 2 * pilot_bits, 4), offset)
    total = periods * samples
    signal = np.tile(replica, periods) * 2
    frames_i = np.clip(generator.integers(-5, 6, total) + signal, -8, 7)
    frames_q = np.clip(generator.integers(-5, 6, total) - signal, -8, 7)
    write_hex(arguments.folder / "samples.hex",
              [((int(i) & 15) << 4) | (int(q) & 15) for i, q in zip(frames_i, frames_q)], 2)
    captures = {base + p: model.capture(frames_i[p * samples:(p + 1) * samples],
                                        frames_q[p * samples:(p + 1) * samples], length,
                                        capture_threshold)[0] for p in range(periods)}

    records = []
    if host is not None:
        cells = model.job_cells(host, length, case["short"], taps, captures, host_requests)
        energies = sorted(cell["energy"] for cell in cells)
        host["threshold"] = energies[len(energies) // 2]
        operations += push_operations(host)
        operations += [(1, JOB_PUSH, 0, 0, 0, 0)] * QUEUE_DEPTH
        operations += [(1, JOB_PUSH, 0, 1, 0, 0), (0, JOB_STATUS, 0, 0, 0x100 | QUEUE_DEPTH, 0x10F)]
        records.append(model.peak_record(host, length, cells, host_groups, 0)[0])

    # the detection threshold sits between the median cell and the strongest,
    # except where the case wants no detection
    for fields_, generation, job, requests, groups in jobs:
        cells = model.job_cells(job, length, case["short"], taps, captures, requests)
        energies = sorted(cell["energy"] for cell in cells)
        if kind == "reacq-short":
            job["threshold"] = MASK_ALL
        else:
            job["threshold"] = (energies[len(energies) // 2] + energies[-1]) // 2
            operations += [(1, REACQ_THRESHOLD, job["threshold"], 0, 0, 0),
                           (0, REACQ_THRESHOLD, 0, 0, job["threshold"], MASK_ALL)]
        record, _ = model.peak_record(job, length, cells, groups, generation, source=channel)
        records.append(record)
        detected = record[1] >> 4
        assert detected == (kind != "reacq-short"), kind
        handoffs.append([channel, generation, detected] +
                        (model.handoff_words(job, length, record, CODE_NOMINAL) if detected
                         else [0] * 5))

    write_files(arguments.folder, [
        length, case["short"], taps[0], taps[1], taps[2], taps[3], sec_pilot, pilot_length,
        periods, len(operations), 0, refusals, 0, 0, 1, len(late), late_period,
        int(refusals > 0), base], operations, late, records, (), actions, handoffs)


if __name__ == "__main__":
    main()

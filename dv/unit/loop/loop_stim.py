#!/usr/bin/env python3
"""Builds the loop processor scenario for a seed and writes its case folder."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gains  # noqa: E402
import loopref  # noqa: E402
from dumps import CorrelatorSource, SampleSource, s32  # noqa: E402
from loopref import COAST, COSTAS, FLL, INIT, RESUME, STOP, TRACK  # noqa: E402

from dgnmodel.signal import CHIP_RATE, SAMPLE_RATE, Signal, handoff  # noqa: E402

CHANNEL_BASE = 0x800
CHANNEL_STRIDE = 0x80
NOMINAL = 0x4000_0000
ALL_CHECKS = 7

# op kinds of ops.txt
WRITE, READ, NOMINAL_OP, JOB, IDLE, MOVE = range(6)

LOOP_JOBS = (TRACK, FLL, COSTAS, COAST)

# clocks into a job at which a move may land, all before the job's commit step
MOVE_CLOCKS = 140
TRACK_MOVE_CLOCKS = 180


def require(condition, message):
    if not condition:
        raise RuntimeError("loop_stim: " + message)


def address(channel, offset):
    return CHANNEL_BASE + CHANNEL_STRIDE * channel + offset


def flags(mode=0, aided=True, order3=False, order2=False):
    return (int(aided) | int(order3) << 1 | int(order2) << 2 | mode << 3)


def rate_words(doppler):
    carrier = int(round(doppler / SAMPLE_RATE * (1 << 32)))
    code = int(round((CHIP_RATE + doppler / 115) / SAMPLE_RATE * (1 << 32)))
    return carrier, code


class Job:
    def __init__(self, kind, channel, generation, job_flags, period, sums=None,
                 half_sums=(0, 0, 0, 0), init_carrier=0, init_code=0):
        self.kind = kind
        self.channel = channel
        self.generation = generation
        self.flags = job_flags
        self.period = period & 0xFFFF
        self.sums = list(sums) if sums else [0] * 12
        self.half_sums = list(half_sums)
        self.init_carrier = init_carrier
        self.init_code = init_code
        self.outcome = None
        self.move = None


class Stream:
    """One channel's operations in order, run against its own reference."""

    def __init__(self, channel):
        self.channel = channel
        self.ops = []
        self.reference = loopref.LoopProcessor()

    def write(self, offset, data):
        addr = address(self.channel, offset)
        error = self.reference.write(addr, data & 0xFFFF_FFFF)
        self.ops.append((WRITE, addr, data & 0xFFFF_FFFF, int(error)))

    def read(self, offset):
        addr = address(self.channel, offset)
        data, error = self.reference.read(addr)
        self.ops.append((READ, addr, data, int(error)))

    def job(self, job):
        job.outcome = run_reference(self.reference, job)
        self.ops.append((JOB, job))
        return job.outcome

    def moved_job(self, job, generation, clocks):
        """A loop job whose channel moves to a newer generation as it waits or starts.

        The job is discarded and the RESUME that the sequencer sends for the move follows it.
        """
        job.move = (generation, clocks)
        outcome = self.job(job)
        self.job(Job(RESUME, job.channel, generation, job.flags, job.period))
        return outcome

    def coefficients(self, c0=0, c1=0, c2=0, k0=0, k1=0, k2=0):
        for index, value in enumerate((c0, c1, c2, k0, k1, k2)):
            self.write(loopref.CARRIER_COEF0 + 4 * index, value)


def run_reference(reference, job):
    if job.move is not None:
        return loopref.Outcome()
    return reference.job(job.kind, job.channel, job.generation, job.flags, job.sums,
                         job.half_sums, job.init_carrier, job.init_code)


def lock_word(threshold, hits, misses, cn0_minimum):
    return threshold | hits << 12 | misses << 18 | cn0_minimum << 24


def cn0_word(intervals, shift, interval_seconds):
    offset = int(round(-10 * math.log10(interval_seconds) * 16)) & 0xFFFF
    return intervals | shift << 8 | offset << 16


def sample_channel(channel, seed, rng):
    """Pull-in, then track in each mode, on the model's lane with a short code."""
    stream = Stream(channel)
    length = 1023
    period_seconds = length * 4 / SAMPLE_RATE
    doppler = rng.uniform(-3000, 3000)
    signal = Signal((0x0A5B, 0x1C3D), (0x0F0F, 0x1234), length=length, short_cycle=8190,
                    data_index=3, pilot_index=7, code_phase=rng.uniform(0, length),
                    doppler=doppler, doppler_rate=rng.uniform(-30, 30),
                    symbols=[rng.choice((1, -1)) for _ in range(64)])
    start = handoff(signal, 20000, code_error=rng.uniform(-0.2, 0.2),
                    doppler_error=rng.uniform(-15, 15))
    source = SampleSource(signal, start, cn0=54.0, seed=seed)

    # coefficients: 25 Hz carrier and 2 Hz code loops on 1 ms intervals
    interval = 10 * period_seconds
    kp, ki = gains.carrier_gains(25, 10, period_seconds)
    c0, c1 = gains.carrier_coefficients(kp, ki, interval)
    k0 = gains.code_coefficient(gains.code_gain(2, 10, period_seconds))
    pp, pi = gains.carrier_gains(20, 1, period_seconds)
    p0, p1 = gains.carrier_coefficients(pp, pi, period_seconds)
    stream.coefficients(c0, c1, 0, k0, 0, 0)
    stream.write(loopref.FLL_COEF, gains.fll_coefficient(0.03, period_seconds / 2))
    stream.write(loopref.PULLIN_COEF0, p0)
    stream.write(loopref.PULLIN_COEF1, p1)
    stream.write(loopref.LOCK_CONFIG, lock_word(2867, 4, 3, 30))
    stream.write(loopref.CN0_CONFIG, cn0_word(20, 4, interval))
    stream.write(loopref.CUSUM_DRIFT, 1 << 17)
    stream.write(loopref.CUSUM_THRESHOLD, 1 << 21)

    generation = rng.randrange(16)
    period = rng.randrange(1 << 16)
    stream.job(Job(INIT, channel, generation, flags(), period,
                   init_carrier=start.carrier_rate, init_code=start.code_rate))

    def apply(outcome):
        if outcome.outputs:
            source.set_pending(outcome.carrier, outcome.code)

    # the sign of the pilot over the last Costas periods stands in for NH sync
    pilot = 0
    for kind, count in ((FLL, 40), (COSTAS, 30)):
        for _ in range(count):
            period += 1
            sums = source.pullin()
            pilot += sums.sums[2] * sums.pilot_chip if kind == COSTAS else 0
            apply(stream.job(Job(kind, channel, generation, flags(), period, sums.sums,
                                 sums.half_sums)))
    sign = 1 if pilot >= 0 else -1

    track_flags = (flags(0), flags(1, order3=True), flags(2, order2=True))
    for mode, count in ((0, 150), (1, 50), (2, 40)):
        if mode == 2:
            stream.write(loopref.CODE_COEF0 + 4, k0 // 40)
            carrier, _ = rate_words(signal.doppler_at(source.sample))
            stream.write(loopref.CARRIER_AIDING, carrier)
            stream.write(loopref.CODE_AIDING, rng.randrange(-2000, 2000))
            stream.write(loopref.AIDING_COMMIT, 0)
        if mode:
            # the last interval of the old mode is still queued when the mode changes
            sums = source.track(10, sign)
            period += 10
            generation = (generation + 1) % 16
            outcome = stream.moved_job(Job(TRACK, channel, (generation + 15) % 16,
                                           track_flags[mode - 1], period, sums.sums),
                                       generation, rng.randrange(TRACK_MOVE_CLOCKS))
            require(not outcome.outputs, "a moved job gave outputs")
        for _ in range(count):
            sums = source.track(10, sign)
            period += 10
            apply(stream.job(Job(TRACK, channel, generation, track_flags[mode], period,
                                 sums.sums)))
    generation = (generation + 1) % 16
    stream.job(Job(STOP, channel, generation, 0, period))
    stream.job(Job(TRACK, channel, (generation + 15) % 16, flags(), period + 10, sums.sums))
    return stream


def correlator_channel(channel, seed, rng, cn0=30.0, jobs=150):
    """Track at 20 ms with 10 Hz and 1 Hz loops on ideal correlator sums."""
    stream = Stream(channel)
    period_seconds = 1e-3
    kp, ki = gains.carrier_gains(10, 20, period_seconds)
    c0, c1 = gains.carrier_coefficients(kp, ki, 0.02)
    k0 = gains.code_coefficient(gains.code_gain(1, 20, period_seconds))
    stream.coefficients(c0, c1, 0, k0, 0, 0)
    stream.write(loopref.LOCK_CONFIG, lock_word(2048, 3, 2, 20))
    stream.write(loopref.CN0_CONFIG, cn0_word(25, 4, 0.02))

    doppler = rng.uniform(-4000, 4000)
    carrier, code = rate_words(doppler + rng.uniform(-3, 3))
    source = CorrelatorSource(cn0, doppler, carrier, code, code_error=rng.uniform(-0.1, 0.1),
                              phase_error=rng.uniform(-0.1, 0.1), seed=seed)
    generation = rng.randrange(16)
    period = rng.randrange(1 << 16)
    stream.job(Job(INIT, channel, generation, flags(), period, init_carrier=carrier,
                   init_code=code))
    for _ in range(jobs):
        sums = source.track(20)
        period += 20
        outcome = stream.job(Job(TRACK, channel, generation, flags(), period, sums.sums))
        source.set_pending(s32(outcome.carrier), outcome.code)
    return stream


def random_value(rng, limit_bits=32):
    choice = rng.random()
    if choice < 0.1:
        return 0
    if choice < 0.2:
        return rng.choice((-(1 << (limit_bits - 1)), (1 << (limit_bits - 1)) - 1, -1, 1))
    bits = rng.choice((4, 12, 16, 17, 22, 28, limit_bits - 1))
    return rng.randrange(-(1 << bits), 1 << bits)


def random_sums(rng, limit_bits=32):
    pattern = rng.random()
    if pattern < 0.1:
        return [0] * 12
    if pattern < 0.2:
        value = rng.choice((-(1 << (limit_bits - 1)), (1 << (limit_bits - 1)) - 1))
        return [value if rng.random() < 0.5 else -value - 1 for _ in range(12)]
    return [random_value(rng, limit_bits) for _ in range(12)]


def random_flags(rng):
    """Any filter flags with a legal TRACK_MODE; mode 3 is refused in CONFIG."""
    return rng.randrange(8) | rng.randrange(3) << 3


def random_channel(channel, rng, jobs):
    """Random registers and jobs, stale generations and saturating filters."""
    stream = Stream(channel)
    generation = rng.randrange(16)
    period = rng.randrange(1 << 16)

    def random_registers():
        for offset in sorted(loopref.REGISTER_MASKS):
            if rng.random() < 0.7:
                if offset in (loopref.CUSUM_DRIFT, loopref.CUSUM_THRESHOLD):
                    value = rng.randrange(1 << rng.choice((8, 16, 22, 24, 31)))
                elif offset == loopref.LOCK_CONFIG:
                    # a count of 0 turns its change off
                    value = lock_word(rng.randrange(4096), rng.randrange(8),
                                      rng.randrange(8), rng.randrange(0, 40))
                elif offset == loopref.CN0_CONFIG:
                    value = (rng.randrange(0, 9) | rng.randrange(16) << 8
                             | rng.randrange(1 << 16) << 16 | rng.randrange(16) << 12)
                else:
                    value = random_value(rng)
                stream.write(offset, value)
        if rng.random() < 0.5:
            stream.write(loopref.AIDING_COMMIT, rng.randrange(1 << 32))

    random_registers()
    stream.job(Job(INIT, channel, generation, random_flags(rng), period,
                   init_carrier=rng.randrange(1 << 32), init_code=rng.randrange(1 << 32)))
    for _ in range(jobs):
        period += rng.randrange(1, 30)
        roll = rng.random()
        if roll < 0.05:
            random_registers()
            continue
        if roll < 0.08:
            generation = (generation + 1) % 16
            kind = rng.choice((INIT, STOP, RESUME))
        elif roll < 0.22:
            kind = FLL
        elif roll < 0.32:
            kind = COSTAS
        elif roll < 0.38:
            kind = COAST
        else:
            kind = TRACK
        job_generation = generation
        if kind in LOOP_JOBS and rng.random() < 0.08:
            job_generation = (generation + rng.randrange(1, 16)) % 16
        sums = random_sums(rng, 31 if kind == FLL else 32)
        half = [random_value(rng, 31) for _ in range(4)]
        job = Job(kind, channel, job_generation, random_flags(rng), period, sums, half,
                  rng.randrange(1 << 32), rng.randrange(1 << 32))
        if kind in LOOP_JOBS and rng.random() < 0.05:
            generation = (generation + 1) % 16
            stream.moved_job(job, generation, rng.randrange(MOVE_CLOCKS))
        else:
            stream.job(job)
    return stream


def rules_channel(channel, rng):
    """Lock counts of 0, C/N0 before the lock test, and what RESUME and INIT keep."""
    stream = Stream(channel)
    stream.coefficients(*(rng.randrange(-(1 << 20), 1 << 20) for _ in range(6)))
    generation = rng.randrange(16)
    period = rng.randrange(1 << 16)

    def track(i, q, spread, mode=0):
        nonlocal period
        period += 10
        sums = [rng.randrange(-(1 << 12), 1 << 12) for _ in range(12)]
        sums[2] = i + rng.randrange(-spread, spread + 1)
        sums[3] = q + rng.randrange(-spread, spread + 1)
        return stream.job(Job(TRACK, channel, generation, flags(mode), period, sums))

    def hit(spread=64):
        return track(1 << 20, 1 << 14, spread)

    def miss(spread=64):
        return track(1 << 14, 1 << 20, spread)

    stream.write(loopref.CN0_CONFIG, cn0_word(4, 10, 0.01))
    stream.write(loopref.LOCK_CONFIG, lock_word(2048, 2, 2, 0))
    stream.job(Job(INIT, channel, generation, flags(), period,
                   init_carrier=rng.randrange(1 << 20), init_code=NOMINAL))
    outcomes = [hit() for _ in range(4)]
    require([o.lock_change for o in outcomes] == [0, 1, 0, 0] and outcomes[3].cn0 > 0,
            "no lock after two hits")

    # misses 0: a locked channel stays locked
    stream.write(loopref.LOCK_CONFIG, lock_word(2048, 2, 0, 0))
    outcomes = [miss() for _ in range(6)]
    require(all(o.lock == 1 for o in outcomes), "a count of 0 unlocked")
    # the misses in a row went on counting, so the first one after the count is set unlocks
    stream.write(loopref.LOCK_CONFIG, lock_word(2048, 2, 5, 0))
    outcomes = [miss() for _ in range(2)]
    require([o.lock_change for o in outcomes] == [1, 0],
            "misses went uncounted while the count was 0")

    # hits 0: an unlocked channel never locks
    stream.write(loopref.LOCK_CONFIG, lock_word(2048, 0, 2, 0))
    outcomes = [hit() for _ in range(70)]
    require(not any(o.lock for o in outcomes), "a count of 0 locked")

    # resume keeps the estimate and clears the lock and the moments
    stream.write(loopref.LOCK_CONFIG, lock_word(2048, 1, 1, 0))
    stream.write(loopref.CN0_CONFIG, cn0_word(3, 10, 0.01))
    outcome = hit()
    require(outcome.lock == 1 and outcome.cn0 > 0, "no lock before RESUME")
    estimate = outcome.cn0
    generation = (generation + 1) % 16
    stream.job(Job(RESUME, channel, generation, flags(), period))
    outcomes = [miss(1 << 18) for _ in range(3)]
    require(all(o.lock == 0 and o.lock_change == 0 for o in outcomes), "RESUME kept the lock")
    require(outcomes[0].cn0 == outcomes[1].cn0 == estimate != outcomes[2].cn0,
            "RESUME did not keep the estimate")
    estimate = outcomes[2].cn0
    require(estimate >> 4 < 255, "estimate too high for the C/N0 minimum")

    # the estimate made by a job is the one its lock test sees
    stream.write(loopref.LOCK_CONFIG, lock_word(2048, 1, 1, (estimate >> 4) + 1))
    stream.write(loopref.CN0_CONFIG, cn0_word(2, 10, 0.01))
    outcomes = [hit(0) for _ in range(2)]
    require(outcomes[0].lock == 0 and outcomes[1].lock_change == 1,
            "lock did not see its own job's estimate")

    # a handoff sets the estimate to 0
    generation = (generation + 1) % 16
    stream.job(Job(INIT, channel, generation, flags(), period, init_code=NOMINAL))
    outcomes = [track(1 << 20, rng.randrange(-(1 << 20), 1 << 20), 1 << 16, mode=1)
                for _ in range(3)]
    require(outcomes[0].cn0 == 0 and outcomes[0].lock == 0, "INIT kept the estimate")
    return stream


def coast_channel(channel, rng):
    """Coast jobs between a closed estimate and the TRACK jobs of the next run."""
    stream = Stream(channel)
    stream.coefficients(*(rng.randrange(-(1 << 20), 1 << 20) for _ in range(6)))
    stream.write(loopref.CARRIER_AIDING, rng.randrange(-(1 << 24), 1 << 24))
    stream.write(loopref.CODE_AIDING, rng.randrange(-2000, 2000))
    stream.write(loopref.AIDING_COMMIT, 0)
    generation = rng.randrange(16)
    period = rng.randrange(1 << 16)

    def track(spread, mode=0, i=1 << 20, q=1 << 14):
        nonlocal period
        period += 10
        sums = [rng.randrange(-(1 << 12), 1 << 12) for _ in range(12)]
        sums[2] = i + rng.randrange(-spread, spread + 1)
        sums[3] = q + rng.randrange(-spread, spread + 1)
        return stream.job(Job(TRACK, channel, generation, flags(mode, order2=True), period,
                              sums))

    def coast():
        nonlocal period
        period += 1
        return stream.job(Job(COAST, channel, generation, flags(2, order2=True), period))

    # a Track run that locks and closes its estimate twice
    stream.write(loopref.CN0_CONFIG, cn0_word(4, 10, 0.01))
    stream.write(loopref.LOCK_CONFIG, lock_word(2048, 2, 2, 0))
    stream.job(Job(INIT, channel, generation, flags(), period,
                   init_carrier=rng.randrange(1 << 20), init_code=NOMINAL))
    outcomes = [track(1 << 16) for _ in range(8)]
    require(outcomes[1].lock_change == 1 and outcomes[7].cn0 >> 4 > 0,
            "no lock or estimate before the coast jobs")

    # loss of lock, then the fallback to Reacquire and its coast jobs
    stream.write(loopref.LOCK_CONFIG, lock_word(0xFFF, 2, 2, 0))
    outcomes = [track(1 << 12, i=1 << 14, q=1 << 20) for _ in range(2)]
    require(outcomes[1].lock_change == 1 and outcomes[1].lock == 0, "lock not lost")
    estimate = outcomes[1].cn0
    generation = (generation + 1) % 16
    stream.job(Job(RESUME, channel, generation, flags(), period))
    stream.write(loopref.LOCK_CONFIG, lock_word(0x100, 2, 2, estimate >> 4))
    outcomes = [coast() for _ in range(12)]
    require(all(o.outputs and o.cn0 == estimate and o.lock == 0 and o.lock_change == 0
                for o in outcomes), "a coast job changed the estimate or the lock")

    # a mode change to TRACK_MODE 2, whose lock test sees the kept estimate
    generation = (generation + 1) % 16
    stream.job(Job(RESUME, channel, generation, flags(), period))
    outcomes = [track(1 << 18, mode=2) for _ in range(6)]
    require(all(o.cn0 == estimate for o in outcomes[:3]) and outcomes[3].cn0 != estimate,
            "the new run did not keep the estimate until its own closed")
    require([o.lock_change for o in outcomes[:2]] == [0, 1], "lock did not see the estimate")
    return stream


def register_stream(rng, channels):
    """Reads and writes of every loop register, with unaligned addresses."""
    stream = Stream(channels[0])
    ops = []
    reference = stream.reference
    for channel in channels:
        for offset in list(loopref.REGISTER_MASKS) + [loopref.AIDING_COMMIT]:
            addr = address(channel, offset) | rng.randrange(4)
            data = rng.randrange(1 << 32)
            ops.append((WRITE, addr, data, int(reference.write(addr, data))))
            value, error = reference.read(addr)
            ops.append((READ, addr, value, int(error)))

    # leave the channels as after a reset, aiding included
    for channel in channels:
        for offset in loopref.REGISTER_MASKS:
            addr = address(channel, offset)
            ops.append((WRITE, addr, 0, int(reference.write(addr, 0))))
        addr = address(channel, loopref.AIDING_COMMIT)
        ops.append((WRITE, addr, 0, int(reference.write(addr, 0))))
    stream.ops = ops
    return stream


def merge(streams, rng):
    """Interleaves the streams, keeping each one's order."""
    queues = [list(s.ops) for s in streams if s.ops]
    merged = []
    while queues:
        queue = rng.choice(queues)
        merged.append(queue.pop(0))
        if rng.random() < 0.1:
            merged.append((IDLE, rng.randrange(1, 40)))
        if not queue:
            queues.remove(queue)
    return merged


def check_and_write(ops, folder):
    """Runs every op on one reference and writes ops.txt."""
    reference = loopref.LoopProcessor()
    lines = []
    jobs = 0
    for op in ops:
        kind = op[0]
        if kind == WRITE:
            _, addr, data, error = op
            require(int(reference.write(addr, data)) == error, "write error differs")
            lines.append("0 %03x %08x %x" % (addr, data, error))
        elif kind == READ:
            _, addr, data, error = op
            require(reference.read(addr) == (data, bool(error)), "read differs")
            lines.append("1 %03x %08x %x" % (addr, data, error))
        elif kind == NOMINAL_OP:
            reference.code_nominal = op[1]
            lines.append("2 %08x" % op[1])
        elif kind == IDLE:
            lines.append("4 %x" % op[1])
        else:
            job = op[1]
            if job.move is not None:
                lines.append("5 %x %x %x" % (job.channel, *job.move))
            outcome = run_reference(reference, job)
            if job.outcome is not None:
                require(vars(outcome) == vars(job.outcome), "channels are not independent")
            jobs += 1
            fields = [job.kind, job.channel, job.generation, job.flags, job.period]
            fields += [v & 0xFFFF_FFFF for v in job.sums + job.half_sums]
            fields += [job.init_carrier & 0xFFFF_FFFF, job.init_code & 0xFFFF_FFFF]
            fields += [int(outcome.outputs), outcome.carrier, outcome.code, outcome.lock,
                       outcome.lock_change, outcome.cn0, ALL_CHECKS]
            lines.append("3 " + " ".join("%x" % f for f in fields))
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "ops.txt").write_text("\n".join(lines) + "\n")
    return jobs


def nominal_phase(rng, channels, jobs):
    """Random jobs with CODE_NOMINAL changes between them."""
    streams = [random_channel(c, rng, 0) for c in channels]
    ops = merge(streams, rng)
    for _ in range(jobs):
        if rng.random() < 0.1:
            ops.append((NOMINAL_OP, rng.choice((NOMINAL, rng.randrange(1 << 32)))))
        stream = rng.choice(streams)
        stream.ops = []
        kind = rng.choice((TRACK, TRACK, FLL, COSTAS, COAST))
        sums = random_sums(rng, 31 if kind == FLL else 32)
        half = [random_value(rng, 31) for _ in range(4)]
        generation = stream.reference.channels[stream.channel].generation
        ops.append((JOB, Job(kind, stream.channel, generation, random_flags(rng),
                             rng.randrange(1 << 16), sums, half)))
    ops.append((NOMINAL_OP, NOMINAL))
    return ops


def build(folder, seed, quick=False):
    rng = random.Random(seed)
    channels = list(range(16))
    rng.shuffle(channels)
    ops = register_stream(rng, channels[:4]).ops
    streams = [sample_channel(channels[0], seed, rng),
               correlator_channel(channels[1], seed, rng, jobs=60 if quick else 150)]
    streams += [random_channel(c, rng, 40 if quick else 120) for c in channels[2:8]]
    streams.append(rules_channel(channels[12], rng))
    streams.append(coast_channel(channels[13], rng))
    ops += merge(streams, rng)
    ops += nominal_phase(rng, channels[8:12], 60 if quick else 200)
    return check_and_write(ops, folder)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--quick", action="store_true")
    arguments = parser.parse_args()
    jobs = build(arguments.folder, arguments.seed, arguments.quick)
    print("loop_stim: %d jobs in %s" % (jobs, arguments.folder))


if __name__ == "__main__":
    main()

from common import (CORRELATION, IRQ_STATUS, IRQ_TIC_LATCHED, IRQ_TIC_OVERRUN, OBSERVABLES,
                    PERIOD_COUNT, RECORD_DROPS, Case, config_value, hand_off, random_signal)
from dgnmodel import engine

LENGTH = 32
SAMPLES = 4 * LENGTH
SIZES = 5
GROUP = 8
PERIODS = 128
TIC_STEP = 37
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=LENGTH)

# two groups of eight channels with epochs one sample apart, half a period between the
# groups, so the sequencer sends bursts of records at two points of every period
satellites = []
for channel in range(16):
    group, member = divmod(channel, GROUP)
    satellite = random_signal(rng, LENGTH, short_cycle=LENGTH)
    satellite.code_phase0 = (0.5 + 0.25 * member + group * LENGTH / 2) % LENGTH
    satellite.doppler = 0.0
    satellites.append(satellite)

for channel, satellite in enumerate(satellites):
    config = config_value(spacing=rng.randint(4, 16), tp=1, records=1)
    hand_off(case, channel, satellite, 3 * SAMPLES, config)
    case.idle(20)
while case.signal_time < 3 * SAMPLES + 40:
    case.signal(min(SAMPLES // 2, 3 * SAMPLES + 40 - case.signal_time), satellites, 45.0)
    case.sync()

# The tic steps through every sample of the period while search jobs of many sizes end,
# so that observables records meet sequencer bursts and peak lists at every offset. The
# grant order itself is checked by the host port checker.
jobs = 0
for period in range(PERIODS):
    target = case.next_epoch(0) + (period * TIC_STEP) % SAMPLES
    while case.line_of(target) - 3 < case.line:
        target += SAMPLES
    case.tic_on(target, satellites, 45.0)
    case.signal(SAMPLES // 4, satellites, 45.0)

    # the queue is kept short of full
    if case.model.read(engine.JOB_STATUS)[0] & 0xF < 8:
        count = case.model.read(PERIOD_COUNT)[0]
        for address, data in engine.job_writes(first_bin=-1000 * (period % SIZES),
                                               bin_count=1 + period % SIZES, bin_step=1000,
                                               first_block=period % 2,
                                               block_count=1 + (period // SIZES) % 2,
                                               replays=3 - (period // 10) % 2,
                                               mode=engine.MODE_PILOT, reference=count):
            case.write(address, data, expect_error=False)
        case.write(engine.JOB_PUSH, 0, expect_error=False)
        jobs += 1

    case.signal(SAMPLES // 4, satellites, 45.0)
    case.read(IRQ_STATUS, mask=IRQ_TIC_OVERRUN | IRQ_TIC_LATCHED)
    case.write(IRQ_STATUS, IRQ_TIC_LATCHED, expect_error=False)

for _ in range(80):
    case.signal(SAMPLES // 2, satellites, 45.0)
    case.sync()
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)
case.read(RECORD_DROPS, expect_error=False)

assert case.expected_count(OBSERVABLES) == 16 * PERIODS
assert case.expected_count(CORRELATION) >= 16 * PERIODS
assert case.expected_count(5, 31) == jobs
case.finish()

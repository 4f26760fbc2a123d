from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, CODE_AIDING, IRQ_STATUS,
                    OBSERVABLES, RATE_CARRIER, RATE_CODE, REACQ_CONFIG, REACQ_THRESHOLD,
                    REACQUIRE, TRACK, Case, epoch_signal, reacq_value, reacquiring_channel,
                    settle)
from dgnmodel import engine
from dgnmodel.signal import carrier_rate_word

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 68.0
CHANNEL = 6
STATUS_MASK = 0x3FF7

case = Case(seed=45)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellite = epoch_signal(rng, LENGTH, -2100.0, SAMPLES // 2)
model = case.model.channels[CHANNEL]

case.write(REACQ_CONFIG, reacq_value(2, 1, 2), expect_error=False)
case.write(REACQ_THRESHOLD, 10_000_000, expect_error=False)
start = reacquiring_channel(case, CHANNEL, satellite, SAMPLES + 500)
settle(case, CHANNEL, start, [satellite], CN0)
assert case.state(CHANNEL) == TRACK and model.lock.locked

# a long host job keeps the channel in Reacquire with its request waiting
case.quiet_point(CHANNEL, [satellite], CN0)
for address, data in engine.job_writes(first_bin=0, bin_count=1, block_count=16, replays=4,
                                       terms=60, threshold=0xFFFF_FFFF,
                                       reference=case.model.last_period):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
for _ in range(10):
    case.quiet_point(CHANNEL, [], CN0)
    if case.state(CHANNEL) == REACQUIRE:
        break
assert case.state(CHANNEL) == REACQUIRE


def tic():
    """A TIC a quarter period after the channel's next epoch; its observables show the
    rates the lane has run at."""
    case.tic_on(case.next_epoch(CHANNEL) + SAMPLES // 4, [], CN0)
    case.run_periods(1, [], CN0)


# coasting on the aiding committed before the loss
case.run_periods(2, [], CN0)
tic()
tic()

# a commit in Reacquire takes effect from the next coast job
case.quiet_point(CHANNEL, [], CN0)
case.write_channel(CHANNEL, CARRIER_AIDING, carrier_rate_word(-2100.0 + 35.0),
                   expect_error=False)
case.write_channel(CHANNEL, CODE_AIDING, -12000, expect_error=False)
case.write_channel(CHANNEL, AIDING_COMMIT, 0, expect_error=False)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
tic()
tic()

# a rate write runs the lane for one period, until the next coast job
case.quiet_point(CHANNEL, [], CN0)
case.write_channel(CHANNEL, RATE_CARRIER, carrier_rate_word(-1900.0), expect_error=False)
case.write_channel(CHANNEL, RATE_CODE, (1 << 30) + 7000, expect_error=False)
tic()
tic()
tic()

case.quiet_point(CHANNEL, [], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=1 << 2 | 1 << 8 | 1 << 9)
assert case.state(CHANNEL) == REACQUIRE and model.requested
observables = case.expected_records(OBSERVABLES, CHANNEL)
assert len(observables) == 7
# every TIC sees the phase move, so the rates behind it differ
assert len({record[2][3] for record in observables}) == 7
case.finish()

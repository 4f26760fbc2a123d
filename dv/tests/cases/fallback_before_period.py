from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, CORRELATION,
                    FALLBACK_CODE_ONLY, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE, IRQ_STATUS,
                    LOCK_CONFIG, PULLIN_CONFIG, STATUS, TRACK, Case, config_value, hand_off,
                    lock_value, loop_gains, pullin_value)
from dgnmodel.signal import Signal, carrier_rate_word

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 58.0
CHANNEL = 3
STATUS_MASK = 0x3FF7
# the four samples after an epoch stay in the blanker's look-ahead, so the epoch sample
# is processed and the next period has not begun
LOOK_AHEAD = 4
# a quarter period for the epoch's dump and the loop job that decides the fallback
JOB_LINES = SAMPLES // 4

case = Case(seed=41)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=290)
satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                   length=LENGTH, short_cycle=290, code_phase=rng.uniform(0, LENGTH),
                   doppler=rng.uniform(-300, 300), carrier_phase=rng.random(),
                   data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                   symbols=[rng.choice((-1, 1)) for _ in range(80)])
model = case.model.channels[CHANNEL]

# records of every period, lock after two hits and loss after two misses
case.write_channel(CHANNEL, CARRIER_AIDING, carrier_rate_word(satellite.doppler),
                   expect_error=False)
case.write_channel(CHANNEL, AIDING_COMMIT, 0, expect_error=False)
setup = loop_gains(SAMPLES, tp=1, pll_hz=50.0) + (
    (PULLIN_CONFIG, pullin_value(0, 0, fallback=FALLBACK_CODE_ONLY)),
    (LOCK_CONFIG, lock_value(2048, 2, 2)),
)
config = config_value(spacing=8, tp=1, records=1, loop=1, carrier_aided=1)
hand_off(case, CHANNEL, satellite, SAMPLES + 500, config, status_interval=1,
         coefficients=setup)

for _ in range(40):
    case.run_periods(1, [satellite], CN0)
    if case.state(CHANNEL) == TRACK and model.lock.locked:
        break
assert model.lock.locked, "the channel never locks"
case.quiet_point(CHANNEL, [satellite], CN0)
case.write(IRQ_STATUS, IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE, expect_error=False)
generation = model.generation

# the signal goes, and the samples are held behind the epoch whose job takes the fallback
for _ in range(40):
    epoch = case.next_epoch(CHANNEL)
    case.run_to(case.line_of(epoch) + 1 + LOOK_AHEAD, [], CN0)
    case.sync()
    if model.generation != generation:
        break
assert model.generation == generation + 1 and model.mode == 2
assert model.lane.since_epoch == 0
epoch_period = epoch // SAMPLES
case.idle(JOB_LINES)
case.model.jobs_ended()

# the signal comes back for the first periods of code only
case.run_periods(3, [satellite], CN0)
case.quiet_point(CHANNEL, [satellite], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)
case.sync()

# the period after the deciding epoch began after the fallback and gives the first records
status = [record[2] for record in case.expected_records(STATUS, CHANNEL)]
new = [words[0] for words in status if words[0] >> 4 & 0xF == generation + 1]
assert new[0] & 0xFF == TRACK | (generation + 1) << 4
assert [word >> 16 for word in new[:3]] == [epoch_period, epoch_period + 1, epoch_period + 2]
periods = {}
for record in case.expected_records(CORRELATION, CHANNEL):
    periods.setdefault(record[2][1] >> 8 & 0xF, []).append(record[2][0] >> 16)
assert periods[generation][-1] == epoch_period
assert periods[generation + 1][:2] == [epoch_period + 1, epoch_period + 2]
case.finish()

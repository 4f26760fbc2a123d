from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, CORRELATION,
                    FALLBACK_CODE_ONLY, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE, IRQ_STATUS,
                    LOCK_CONFIG, PULLIN_CONFIG, STATUS, TRACK, Case, config_value, hand_off,
                    lock_value, loop_gains, pullin_value)
from dgnmodel.signal import Signal, carrier_rate_word

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 58.0
CHANNEL = 9
STATUS_MASK = 0x3FF7

case = Case(seed=23)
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

# the signal goes until the fallback, then comes back for the first periods of code only
for _ in range(40):
    case.run_periods(1, [], CN0)
    if model.generation != generation:
        break
assert model.generation == generation + 1 and model.mode == 2
case.run_periods(3, [satellite], CN0)
case.quiet_point(CHANNEL, [satellite], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)
case.sync()

# the period under way when the fallback is decided gives no record and no loop job
status = [record[2] for record in case.expected_records(STATUS, CHANNEL)]
new = [words for words in status if words[0] >> 4 & 0xF == generation + 1]
decided = new[0][0] >> 16
assert [words[0] >> 16 for words in new[1:3]] == [decided + 2, decided + 3]
periods = {}
for record in case.expected_records(CORRELATION, CHANNEL):
    periods.setdefault(record[2][1] >> 8 & 0xF, []).append(record[2][0] >> 16)
assert periods[generation][-1] == decided
assert periods[generation + 1][:2] == [decided + 2, decided + 3]
case.finish()

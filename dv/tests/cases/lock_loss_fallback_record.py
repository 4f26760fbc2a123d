from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, FALLBACK_CODE_ONLY,
                    IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE, IRQ_STATUS, LOCK_CONFIG, PULLIN_CONFIG,
                    STATUS, TRACK, Case, config_value, hand_off, lock_value, loop_gains,
                    pullin_value)
from dgnmodel.signal import Signal, carrier_rate_word

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 58.0
CHANNEL = 5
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

# track with closed loops, lock after two hits and lose it after two misses
case.write_channel(CHANNEL, CARRIER_AIDING, carrier_rate_word(satellite.doppler),
                   expect_error=False)
case.write_channel(CHANNEL, AIDING_COMMIT, 0, expect_error=False)
setup = loop_gains(SAMPLES, tp=1, pll_hz=50.0) + (
    (PULLIN_CONFIG, pullin_value(0, 0, fallback=FALLBACK_CODE_ONLY)),
    (LOCK_CONFIG, lock_value(2048, 2, 2)),
)
config = config_value(spacing=8, tp=1, records=0, loop=1, carrier_aided=1)
hand_off(case, CHANNEL, satellite, SAMPLES + 500, config, coefficients=setup)

for _ in range(40):
    case.run_periods(1, [satellite], CN0)
    if case.state(CHANNEL) == TRACK and model.lock.locked:
        break
assert model.lock.locked, "the channel never locks"
case.quiet_point(CHANNEL, [satellite], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.write(IRQ_STATUS, IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE, expect_error=False)
generation = model.generation

# the signal goes, and the second miss in a row takes the fallback
for _ in range(40):
    case.run_periods(1, [], CN0)
    if model.generation != generation:
        break
assert model.generation == generation + 1 and model.mode == 2
case.quiet_point(CHANNEL, [], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)
case.sync()

# after the lock record only the fallback's record follows
words = [record[2][0] for record in case.expected_records(STATUS, CHANNEL)]
locked = [k for k, word in enumerate(words) if word >> 8 & 1]
assert len(locked) == 1
after = words[locked[0]:]
assert [word & 0x1FF for word in after] == [TRACK | generation << 4 | 1 << 8,
                                            TRACK | (generation + 1) << 4]
case.finish()

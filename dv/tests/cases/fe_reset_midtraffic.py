from common import (CHANNEL_STATUS, CORRELATION, IRQ_SAMPLE_GAP, IRQ_STATUS, Case,
                    config_value, hand_off, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = [random_signal(rng, LENGTH) for _ in range(2)]
for channel, satellite in zip((2, 12), satellites):
    hand_off(case, channel, satellite, SAMPLES + 500 * channel, config_value(tp=1, records=1),
             status_interval=2)
case.idle(300)
case.signal(3 * SAMPLES + 1800, satellites, 45.0)

# no sample is in the crossing when the reset starts, and the first access follows its end
case.fe_reset(12, quiet_before=20, quiet_after=1)
case.read(IRQ_STATUS, mask=IRQ_SAMPLE_GAP, expect_error=False)
case.idle(20)
case.write(IRQ_STATUS, IRQ_SAMPLE_GAP)
case.read(IRQ_STATUS, mask=IRQ_SAMPLE_GAP)
case.read_channel(2, CHANNEL_STATUS)

# the channels continue where they stopped, and the signal continues too
case.signal(5 * SAMPLES, satellites, 45.0)

assert case.expected_count(CORRELATION) >= 8, case.expected_count(CORRELATION)
case.finish()

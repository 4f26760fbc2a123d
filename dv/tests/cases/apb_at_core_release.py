from common import (CHANNEL_STATUS, CODE_LENGTH, CODE_NOMINAL, CONFIG, CORRELATION, ID,
                    PERIOD_COUNT, SAMPLE_POS, Case, config_value, hand_off, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH

case = Case()
rng = case.rng
case.idle(30)
satellite = random_signal(rng, LENGTH)

# a value other than the reset one, so that the read shows the reset took effect
case.setup_codes(length=LENGTH, short_cycle=1000)
case.write(CODE_NOMINAL, 0x4000_1234, expect_error=False)
case.read(CODE_NOMINAL)
case.noise(2 * SAMPLES)
case.idle(100)

# The read starts on the first core clock after the pin rises, while the synchronizer
# still holds the core in reset, and must complete once the core is out of it.
case.core_reset_read(6, CODE_NOMINAL)
case.read(ID, expect_error=False)
for address in (CODE_LENGTH, SAMPLE_POS, PERIOD_COUNT):
    case.read(address)
case.read_channel(3, CONFIG)
case.read_channel(3, CHANNEL_STATUS)

# the block runs normally afterwards
case.idle(100)
case.setup_codes(length=LENGTH, short_cycle=1000)
hand_off(case, 3, satellite, SAMPLES, config_value(tp=1, records=1), status_interval=0)
case.idle(300)
case.signal(4 * SAMPLES, [satellite], 45.0)
case.read(PERIOD_COUNT, mask=0xFFFFFFF0)

assert case.expected_count(CORRELATION) >= 2, case.expected_count(CORRELATION)
case.finish()

from common import (CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CODE_COEF0, CORRELATION,
                    RATE_CARRIER, RATE_CODE, Case, config_value, hand_off, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH
PERIODS = 12
COEFFICIENTS = ((CARRIER_COEF0, 3_200_000), (CARRIER_COEF1, 36_000), (CODE_COEF0, 100_000_000))

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# open loop on channels 0-3 and 8-11, closed loop on the others
satellites = [random_signal(rng, LENGTH) for _ in range(16)]
starts = []
for channel, satellite in enumerate(satellites):
    closed = (channel // 4) % 2
    config = config_value(spacing=rng.randint(4, 16), tp=1, records=1, loop=closed,
                          carrier_aided=closed)
    starts.append(hand_off(case, channel, satellite, SAMPLES + 200 * channel, config,
                           coefficients=COEFFICIENTS if closed else ()))
    case.idle(20)
case.idle(600)

# open-loop rate changes half a period away from each channel's epoch
writes = sorted((starts[channel].arm_sample + period * SAMPLES + SAMPLES // 2, channel)
                for period in (4, 7) for channel in (0, 1, 2, 3, 8, 9, 10, 11))
for target, channel in writes:
    if target - case.signal_time > 0:
        case.signal(target - case.signal_time, satellites, 45.0)
    case.write_channel(channel, RATE_CARRIER, rng.randint(-400_000, 400_000))
    case.write_channel(channel, RATE_CODE, (1 << 30) + rng.randint(-3000, 3000))

end = max(start.arm_sample for start in starts) + PERIODS * SAMPLES + 1000
case.signal(end - case.signal_time, satellites, 45.0)
for channel in range(16):
    case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)

assert case.expected_count(CORRELATION) >= 16 * (PERIODS - 2)
case.finish()

from common import (CHANNEL_STATUS, CODE_LENGTH, CONFIG, CORRELATION, ID, IRQ_STATUS,
                    PERIOD_COUNT, SAMPLE_POS, Case, config_value, hand_off, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH


def start(case, satellites, offset):
    case.setup_codes(length=LENGTH, short_cycle=1000)
    return [hand_off(case, channel, satellite, offset + SAMPLES + 300 * channel,
                     config_value(tp=1, records=1), status_interval=0, block_offset=-offset)
            for channel, satellite in zip((0, 9), satellites)]


case = Case()
rng = case.rng
case.idle(30)
satellites = [random_signal(rng, LENGTH) for _ in range(2)]
start(case, satellites, 0)
case.idle(300)
case.signal(4 * SAMPLES + 1500, satellites, 45.0)

# the port is quiet long enough for every record to be read before the reset
case.idle(400)
case.wait(2000)
case.core_reset(40)
case.read(ID, expect_error=False)
for address in (CODE_LENGTH, SAMPLE_POS, PERIOD_COUNT, IRQ_STATUS):
    case.read(address)
for channel in (0, 9):
    case.read_channel(channel, CONFIG)
    case.read_channel(channel, CHANNEL_STATUS)

# everything restarts: counters from zero and the channels from a new handoff
restart = case.signal_time
case.idle(100)
start(case, satellites, restart)
case.idle(300)
case.signal(5 * SAMPLES, satellites, 45.0)
case.read(PERIOD_COUNT, mask=0xFFFFFFF0)

assert case.expected_count(CORRELATION) >= 8, case.expected_count(CORRELATION)
case.finish()

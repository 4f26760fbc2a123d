from common import (CHANNEL_STATUS, CONFIG, HANDOFF, IDLE, MODE_CHANGE, RATE_CARRIER, RATE_CODE,
                    STATUS, STOP, TRACK, Case, command, config_value, hand_off, signed32)
from dgnmodel.signal import Signal

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 55.0
STATUS_MASK = 0x3FF7

case = Case(seed=53)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=290)
satellites = {channel: Signal((0x1FFF, rng.randrange(1, 0x2000)),
                              (0x1FFF, rng.randrange(1, 0x2000)), length=LENGTH,
                              short_cycle=290, code_phase=rng.uniform(0, LENGTH),
                              doppler=rng.uniform(-300, 300), carrier_phase=rng.random(),
                              data_index=rng.randrange(10), pilot_index=rng.randrange(20))
              for channel in (0, 9)}
signals = list(satellites.values())
CONFIG_VALUE = config_value(spacing=8, tp=1, records=1, loop=0)


def start(channel):
    hand_off(case, channel, satellites[channel], case.signal_time + SAMPLES, CONFIG_VALUE)


def rate_write(channel):
    carrier = rng.randint(-200_000, 200_000) & 0xFFFF_FFFF
    code = (1 << 30) + rng.randint(-3000, 3000)
    case.write_channel(channel, RATE_CARRIER, carrier, expect_error=False)
    case.write_channel(channel, RATE_CODE, code, expect_error=False)
    return carrier, code


for channel in satellites:
    start(channel)
case.run_periods(3, signals, CN0)

# a rate write and then a stop: the Idle record shows the written rates
for channel in satellites:
    case.quiet_point(channel, signals, CN0)
    written = rate_write(channel)
    case.run_periods(1, signals, CN0)
    case.quiet_point(channel, signals, CN0)
    command(case, channel, STOP, outcome=True)
    idle = case.expected_records(STATUS, channel)[-1]
    assert idle[2][0] & 7 == IDLE and tuple(idle[2][1:3]) == written
    start(channel)
case.run_periods(3, signals, CN0)

# two writes within one period, then a mode change: its record shows the later ones
for channel in satellites:
    case.quiet_point(channel, signals, CN0)
    rate_write(channel)
    written = rate_write(channel)
    case.write_channel(channel, CONFIG, CONFIG_VALUE | 1 << 16, expect_error=False)
    command(case, channel, MODE_CHANGE, outcome=True)
    track = case.expected_records(STATUS, channel)[-1]
    assert track[2][0] & 7 == TRACK and tuple(track[2][1:3]) == written
case.run_periods(2, signals, CN0)

# a write, a period, another write, and a stop straight after it
for channel in satellites:
    case.quiet_point(channel, signals, CN0)
    rate_write(channel)
    case.run_periods(1, signals, CN0)
    case.quiet_point(channel, signals, CN0)
    written = rate_write(channel)
    command(case, channel, STOP, outcome=True)
    assert tuple(case.expected_records(STATUS, channel)[-1][2][1:3]) == written
case.run_periods(1, signals, CN0)
for channel in satellites:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.finish()

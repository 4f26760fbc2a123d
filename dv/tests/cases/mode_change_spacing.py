from common import (CHANNEL_STATUS, CONFIG, CORRELATION, MODE_CHANGE, Case, command,
                    config_value, hand_off)
from dgnmodel.signal import Signal

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 55.0
STATUS_MASK = 0x3FF7
# each mode change moves to the next spacing, in 1/16 chip
SPACINGS = (16, 4, 11, 7, 16)

case = Case(seed=51)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=290)
satellites = [Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                     length=LENGTH, short_cycle=290, code_phase=rng.uniform(0, LENGTH),
                     doppler=rng.uniform(-300, 300), carrier_phase=rng.random(),
                     data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                     symbols=[rng.choice((-1, 1)) for _ in range(80)])
              for _ in range(2)]

# open loop, so the early and late sums alone show the spacing the lane correlates at
for channel, satellite in ((3, satellites[0]), (11, satellites[1])):
    hand_off(case, channel, satellite, SAMPLES + 400 * channel,
             config_value(spacing=SPACINGS[0], tp=1, records=1, loop=0))
case.run_periods(3, satellites, CN0)

for spacing in SPACINGS[1:]:
    for channel in (3, 11):
        case.quiet_point(channel, satellites, CN0)
        case.write_channel(channel, CONFIG, config_value(spacing=spacing, tp=1, records=1,
                                                         loop=0), expect_error=False)
        command(case, channel, MODE_CHANGE, outcome=True)
    case.run_periods(3, satellites, CN0)

for channel in (3, 11):
    case.quiet_point(channel, satellites, CN0)
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.expected_count(CORRELATION) >= 2 * 3 * len(SPACINGS)
case.finish()

from common import (CHANNEL_STATUS, NH_SYNC, PULLIN, PULLIN_CONFIG, STATUS, SYNC_CONFIG,
                    SYNC_THRESHOLD, TRACK, Case, config_value, hand_off, loop_gains,
                    pullin_value, sync_value)
from dgnmodel.signal import Signal

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 60.0
STATUS_MASK = 0x3FF7

case = Case(seed=49)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=290)
satellites = [Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                     length=LENGTH, short_cycle=290, code_phase=rng.uniform(0, LENGTH),
                     doppler=rng.uniform(-300, 300), carrier_phase=rng.random(),
                     data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                     symbols=[rng.choice((-1, 1)) for _ in range(80)])
              for _ in range(2)]

# channel 1 has no pull-in periods, so it goes from Armed through Pull-in to NH sync on
# its first sample and makes no half dump; channel 14 has one Costas period for contrast
config = config_value(spacing=8, tp=1, pullin=1, records=1, loop=1, carrier_aided=1)
for channel, satellite, costas in ((1, satellites[0], 0), (14, satellites[1], 1)):
    setup = loop_gains(SAMPLES, tp=1, costas_hz=50.0) + (
        (PULLIN_CONFIG, pullin_value(0, costas)),
        (SYNC_CONFIG, sync_value(2, margin=24, shift=4)),
        (SYNC_THRESHOLD, 1 << 12))
    hand_off(case, channel, satellite, SAMPLES + 300 * channel, config, status_interval=1,
             coefficients=setup)
case.run_periods(2, satellites, CN0)
for channel in (1, 14):
    case.quiet_point(channel, satellites, CN0)
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
for _ in range(120):
    if all(case.state(channel) == TRACK for channel in (1, 14)):
        break
    case.run_periods(1, satellites, CN0)
case.run_periods(4, satellites, CN0)
for channel in (1, 14):
    case.quiet_point(channel, satellites, CN0)
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)

statuses = case.expected_records(STATUS, 1)
assert [record[2][0] & 7 for record in statuses[:3]] == [1, PULLIN, NH_SYNC]
assert statuses[1][2][0] >> 16 == statuses[2][2][0] >> 16
assert all(case.state(channel) == TRACK for channel in (1, 14))
case.finish()

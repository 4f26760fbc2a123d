from common import (CHANNEL_STATUS, MODE_CHANGE, NH_SYNC, PULLIN, PULLIN_CONFIG, STATUS,
                    STATUS_INTERVAL, SYNC_CONFIG, SYNC_THRESHOLD, TRACK, Case, command,
                    config_value, hand_off, loop_gains, pullin_value, sync_value)
from dgnmodel.signal import Signal

LENGTH = 500
SHORT_CYCLE = 490
SAMPLES = 4 * LENGTH
CN0 = 55.0
STATUS_MASK = 0x3FF7

case = Case(seed=31)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)

# one code phase, so every channel dumps on the same sample and one quiet point serves all
phase = rng.uniform(0, LENGTH)
satellites = {channel: Signal((0x1FFF, rng.randrange(1, 0x2000)),
                              (0x1FFF, rng.randrange(1, 0x2000)), length=LENGTH,
                              short_cycle=SHORT_CYCLE, code_phase=phase,
                              doppler=rng.uniform(-300, 300), carrier_phase=rng.random(),
                              data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                              symbols=[rng.choice((-1, 1)) for _ in range(40)])
              for channel in (0, 8, 15)}
signals = list(satellites.values())
gains = loop_gains(SAMPLES, tp=1, pll_hz=30.0, costas_hz=40.0) + (
    (PULLIN_CONFIG, pullin_value(6, 10)),
    (SYNC_CONFIG, sync_value(2, margin=16, shift=4)),
    (SYNC_THRESHOLD, 1 << 14),
)
configs = {0: config_value(tp=1, records=0, loop=1, carrier_aided=1),
           8: config_value(tp=2, records=0, loop=1, carrier_aided=1),
           15: config_value(tp=1, pullin=1, records=0, loop=1, carrier_aided=1)}
starts = [hand_off(case, channel, satellites[channel], SAMPLES + 300, configs[channel],
                   status_interval=5, coefficients=gains) for channel in satellites]
assert len({start.arm_sample for start in starts}) == 1
case.run_periods(3, signals, CN0)


def periodic(channel, first):
    """Periods of the periodic records of a channel since expected record `first`."""
    case.sync()
    return [record[2][0] >> 16 for record in case.expected[first:]
            if record[0] == STATUS and record[1] == channel]


def change(values, periods):
    """New intervals written at one quiet point, then `periods` periods."""
    case.quiet_point(0, signals, CN0)
    for channel, value in values.items():
        case.write_channel(channel, STATUS_INTERVAL, value, expect_error=False)
        case.read_channel(channel, STATUS_INTERVAL)
    first = len(case.expected)
    case.run_periods(periods, signals, CN0)
    return first


# intervals cut below and above the count under way, turned off and on, and set high
for values, periods in (({0: 3, 8: 2, 15: 4}, 9), ({0: 0, 8: 0, 15: 0}, 7),
                        ({0: 1, 8: 1, 15: 1}, 6), ({0: 7, 8: 3, 15: 2}, 12),
                        ({0: 0xFFFF, 8: 0xFFFF, 15: 0xFFFF}, 6), ({0: 2, 8: 4, 15: 3}, 13)):
    first = change(values, periods)
    for channel, value in values.items():
        seen = periodic(channel, first)
        if value in (0, 0xFFFF):
            assert seen == [] or channel == 15, (channel, value, seen)
        else:
            assert seen, (channel, value)
    case.sync()

# a mode change in the middle of a count, then the count runs on
change({0: 4, 8: 4}, 2)
case.quiet_point(0, signals, CN0)
command(case, 0, MODE_CHANGE, outcome=True)
case.run_periods(10, signals, CN0)
for channel in satellites:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.state(15) in (PULLIN, NH_SYNC, TRACK)
assert case.state(0) == TRACK and case.state(8) == TRACK
case.finish()

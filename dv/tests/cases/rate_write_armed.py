from common import (ARMED, CHANNEL_STATUS, HANDOFF, IDLE, OBSERVABLES, PULLIN, PULLIN_CONFIG,
                    RATE_CARRIER, RATE_CODE, STATUS, STOP, SYNC_CONFIG, TRACK, Case, command,
                    config_value, hand_off, pullin_value, sync_value)
from dgnmodel.signal import Signal

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 55.0
STATUS_MASK = 0x3FF7

case = Case(seed=29)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=290)
satellites = {channel: Signal((0x1FFF, rng.randrange(1, 0x2000)),
                              (0x1FFF, rng.randrange(1, 0x2000)), length=LENGTH,
                              short_cycle=290, code_phase=rng.uniform(0, LENGTH),
                              doppler=rng.uniform(-300, 300), carrier_phase=rng.random(),
                              data_index=rng.randrange(10), pilot_index=rng.randrange(20))
              for channel in (0, 9, 15)}
signals = list(satellites.values())
TRACK_CONFIG = config_value(spacing=8, tp=1, records=1, loop=0)
PULLIN_SETUP = ((PULLIN_CONFIG, pullin_value(2, 3)), (SYNC_CONFIG, sync_value(1)))


def start(channel, config=TRACK_CONFIG, periods=3):
    """A handoff, clear of the epochs of a channel that runs."""
    if case.state(channel) not in (IDLE, ARMED):
        case.quiet_point(channel, signals, CN0)
    return hand_off(case, channel, satellites[channel], case.signal_time + periods * SAMPLES,
                    config, coefficients=PULLIN_SETUP)


def rate_write(channel):
    carrier = rng.randint(-200_000, 200_000) & 0xFFFF_FFFF
    code = (1 << 30) + rng.randint(-3000, 3000)
    case.write_channel(channel, RATE_CARRIER, carrier, expect_error=False)
    case.write_channel(channel, RATE_CODE, code, expect_error=False)
    return carrier, code


def last_status(channel):
    case.sync()
    return case.expected_records(STATUS, channel)[-1][2]


def run_through_arm(start_values, tics=2):
    """Runs past the arm sample with a TIC in each of the first periods."""
    for period in range(tics):
        case.tic_on(start_values.arm_sample + period * SAMPLES + SAMPLES // 3, signals, CN0)
    case.run_to(case.line_of(start_values.arm_sample + 3 * SAMPLES), signals, CN0)


case.signal(SAMPLES, signals, CN0)

# Track and Pull-in records at the arm sample carry the rates written while Armed
for channel, config in ((0, TRACK_CONFIG), (9, TRACK_CONFIG | 1 << 19)):
    handoff = start(channel, config)
    case.signal(SAMPLES // 2, signals, CN0)
    assert case.state(channel) == ARMED
    written = rate_write(channel)
    first = len(case.expected)
    run_through_arm(handoff)
    records = [record for record in case.expected[first:]
               if record[0] == STATUS and record[1] == channel]
    assert records[0][2][0] & 7 == (PULLIN if config >> 19 & 1 else TRACK)
    assert tuple(records[0][2][1:3]) == written
    assert len([record for record in case.expected[first:]
                if record[0] == OBSERVABLES and record[1] == channel]) == 2
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)

# two writes while Armed, the later one wins
handoff = start(15)
case.signal(SAMPLES // 2, signals, CN0)
rate_write(15)
written = rate_write(15)
first = len(case.expected)
run_through_arm(handoff)
assert tuple(last_status(15)[1:3]) == written

# a write while Armed and a stop: the Idle record carries the written rates
handoff = start(15)
case.signal(SAMPLES // 2, signals, CN0)
written = rate_write(15)
case.signal(SAMPLES // 2, signals, CN0)
command(case, 15, STOP, outcome=True)
idle = last_status(15)
assert idle[0] & 7 == IDLE and tuple(idle[1:3]) == written

# a write while Armed, then a new handoff, which starts from its own initial rates
handoff = start(0)
case.signal(SAMPLES // 2, signals, CN0)
rate_write(0)
case.signal(SAMPLES // 2, signals, CN0)
handoff = start(0)
assert case.state(0) == ARMED
first = len(case.expected)
run_through_arm(handoff)
track = [record for record in case.expected[first:] if record[0] == STATUS and record[1] == 0]
assert track[0][2][0] & 7 == TRACK
assert tuple(track[0][2][1:3]) == (handoff.carrier_rate & 0xFFFF_FFFF, handoff.code_rate)

for channel in satellites:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.finish()

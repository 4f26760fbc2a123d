from common import (CHANNEL_STATUS, HANDOFF, IRQ_STATUS, IRQ_TIC_LATCHED, IRQ_TIC_OVERRUN,
                    LOOK_AHEAD, OBSERVABLES, STOP, Case, command, config_value, hand_off,
                    random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
WATCHED = IRQ_TIC_LATCHED | IRQ_TIC_OVERRUN
# lines after a pause before a command, past the samples still on their way to the lanes
SETTLE_LINES = 20
COMMAND_LINES = 120

case = Case()
rng = case.rng
model = case.model
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = [random_signal(rng, LENGTH) for _ in range(16)]
config = config_value(spacing=rng.randint(4, 16), records=0)
for channel, satellite in enumerate(satellites):
    hand_off(case, channel, satellite, SAMPLES + 150 * channel, config)
case.idle(400)
case.signal(3 * SAMPLES + 700 - case.signal_time, satellites, CN0)


def sources_since(first):
    case.sync()
    return [record[1] for record in case.expected[first:] if record[0] == OBSERVABLES]


def active():
    case.sync()
    return [channel.index for channel in model.channels if channel.state == 4]


def tic_mid(expected):
    """A TIC well inside the period, checked against the channels expected active."""
    first = len(case.expected)
    case.write(IRQ_STATUS, WATCHED, expect_error=False)
    case.tic()
    case.signal(1500, satellites, CN0)
    case.read(IRQ_STATUS, mask=WATCHED)
    assert sources_since(first) == expected, sources_since(first)


def pause_and_command(code, channels, starts=None):
    """Holds the samples, writes the commands and waits for every one to be carried out."""
    case.idle(SETTLE_LINES)
    case.sync()
    assert len(model.front.held_i) == LOOK_AHEAD
    handoffs = {}
    for channel in channels:
        if code == HANDOFF:
            handoffs[channel] = hand_off(case, channel, satellites[channel], starts[channel],
                                         config)
        else:
            command(case, channel, code, outcome=True)
    case.idle(COMMAND_LINES * len(channels))
    return handoffs


# every channel of both lanes
tic_mid(list(range(16)))

# the TIC sample is the last one processed before the samples stop, so lane 0 still shows
first = len(case.expected)
last = case.signal_time + 900
case.tic_on(last - LOOK_AHEAD, satellites, CN0)
case.run_to(case.line_of(last) + 1, satellites, CN0)
pause_and_command(STOP, range(8))
case.signal(1200, satellites, CN0)
assert sources_since(first) == list(range(16))

# lane 1 alone
tic_mid(list(range(8, 16)))

# the TIC sample waits in the look-ahead while channels 8 to 14 stop, so only 15 shows
first = len(case.expected)
last = case.signal_time + 900
case.tic_on(last - LOOK_AHEAD + 1, satellites, CN0)
case.run_to(case.line_of(last) + 1, satellites, CN0)
pause_and_command(STOP, range(8, 15))
case.signal(1200, satellites, CN0)
assert sources_since(first) == [15]

# channel 7 on its first sample, beside channel 15
start = pause_and_command(HANDOFF, [7], {7: case.signal_time + 2000})[7]
first = len(case.expected)
case.tic_on(start.arm_sample, satellites, CN0)
case.signal(1500, satellites, CN0)
case.sync()
observed = [record for record in case.expected[first:] if record[0] == OBSERVABLES]
assert [record[1] for record in observed] == [7, 15]
words = observed[0][2]
assert words[0] == (start.period & 0xFFFF) << 16 | start.position
assert words[1] & 0x3FFF == 0 and words[2] == start.code_phase
assert words[3] == 0 and words[4] == 0 and words[5] & 0xFFFF == 0

# channel 0 armed for the sample after the TIC
start = pause_and_command(HANDOFF, [0], {0: case.signal_time + 2000})[0]
first = len(case.expected)
case.tic_on(start.arm_sample - 1, satellites, CN0)
case.signal(1500, satellites, CN0)
assert sources_since(first) == [7, 15]
tic_mid([0, 7, 15])

# channel 0 alone, then no channel at all
pause_and_command(STOP, [7, 15])
case.signal(800, satellites, CN0)
tic_mid([0])
pause_and_command(STOP, [0])
case.signal(800, satellites, CN0)
tic_mid([])

# odd channels across both lanes, then channel 9 handed off again and armed
odd = list(range(1, 16, 2))
pause_and_command(HANDOFF, odd, {channel: case.signal_time + 500 + 150 * channel
                                 for channel in odd})
case.signal(2 * SAMPLES, satellites, CN0)
assert active() == odd
tic_mid(odd)
pause_and_command(HANDOFF, [9], {9: case.signal_time + 3 * SAMPLES})
case.signal(800, satellites, CN0)
tic_mid([1, 3, 5, 7, 11, 13, 15])
case.signal(3 * SAMPLES, satellites, CN0)
tic_mid(odd)

for channel in (0, 7, 9, 15):
    case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)
assert case.expected_count(OBSERVABLES) == 16 + 16 + 8 + 1 + 2 + 2 + 3 + 1 + 8 + 7 + 8
case.finish()

from common import (CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CODE_COEF0, COMMAND,
                    CORRELATION, IDLE, MASK32, STATUS, STOP, TRACK, Case, config_value,
                    hand_off, loop_gains, random_signal)

LENGTH = 150
SAMPLES = 4 * LENGTH
CN0 = 50.0
CHANNELS = (0, 1, 7, 8)
LEAD_LINES = 20

# the model takes a sample four lines after its stream line and the block two or three lines
# later still, so lines three to eight with every clock of a line cover the epoch sample.
# The later lines reach past the delivery of the dump and its records.
OFFSETS = ([(lines, clocks) for lines in range(3, 9) for clocks in range(10)]
           + [(lines, lines * 7 % 10) for lines in range(9, 33)])

case = Case(seed=3)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=140)
satellites = {channel: random_signal(rng, LENGTH, short_cycle=140) for channel in CHANNELS}
signals = list(satellites.values())
gains = dict(loop_gains(SAMPLES, tp=1))
coefficients = tuple((offset, gains[offset]) for offset in (CARRIER_COEF0, CARRIER_COEF1,
                                                               CODE_COEF0))
configs = {channel: config_value(spacing=rng.randint(4, 12), tp=1, records=1,
                                 loop=channel % 2, carrier_aided=channel % 2)
           for channel in CHANNELS}


def start(channel):
    return hand_off(case, channel, satellites[channel], case.signal_time + 200, configs[channel],
                    status_interval=1, coefficients=coefficients if channel % 2 else ())


def target_epoch(channel, arm_line):
    """An epoch of the channel at least one period after its start, with room for the lead."""
    epoch = case.next_epoch(channel)
    while (case.line_of(epoch) < arm_line + SAMPLES
           or case.line_of(epoch) - LEAD_LINES < case.line):
        case.run_to(max(case.line, case.line_of(epoch) + 40), signals, CN0)
        epoch = case.next_epoch(channel)
    return epoch


def stop(channel, epoch, lines, clocks):
    case.run_to(case.line_of(epoch) - LEAD_LINES, signals, CN0)
    case.sync()
    before = len(case.expected)
    case.run_to(case.line_of(epoch) + lines, signals, CN0)
    case.sync()

    # what the model gives for the epoch may still be in flight when the stop arrives
    old = [record for record in case.expected[before:] if record[1] == channel]
    kinds = [record[0] for record in old]
    assert kinds in ([], [CORRELATION], [CORRELATION, STATUS]), old
    case.optional(old)
    if clocks:
        case.wait(clocks)
    before = len(case.expected)
    case.write_channel(channel, COMMAND, STOP, expect_error=False)
    idle = [record for record in case.expected[before:] if record[1] == channel]
    assert len(idle) == 1 and idle[0][0] == STATUS and idle[0][2][0] & 7 == IDLE, idle

    # the idle record repeats the rates of the latest status record, which is the one in
    # flight if it arrived and the one before it otherwise
    if STATUS in kinds:
        earlier = case.expected_records(STATUS, channel)[-3]
        for word in (1, 2):
            idle[0][3][word] &= ~(idle[0][2][word] ^ earlier[2][word]) & MASK32
    case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)


for index in range(len(OFFSETS)):
    arms = {}
    for channel in CHANNELS:
        arms[channel] = case.line_of(start(channel).arm_sample)
    case.run_to(case.line + 300, signals, CN0)
    for position, channel in enumerate(CHANNELS):
        # each channel takes the sweep from its own point so every round mixes offsets
        lines, clocks = OFFSETS[(index + 10 * position) % len(OFFSETS)]
        epoch = target_epoch(channel, arms[channel])
        assert case.state(channel) == TRACK
        stop(channel, epoch, lines, clocks)
    case.run_to(case.line + 100, signals, CN0)

for channel in CHANNELS:
    idle = [record for record in case.expected_records(STATUS, channel)
            if record[2][0] & 7 == IDLE]
    assert len(idle) == len(OFFSETS), (channel, len(idle))
case.finish()

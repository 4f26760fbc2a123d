from common import (CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CODE_COEF0, COMMAND,
                    CORRELATION, HANDOFF, NH_SYNC, PULLIN, PULLIN_CONFIG, STATUS, SYNC_CONFIG,
                    SYNC_THRESHOLD, TRACK, Case, config_value, loop_gains, prepare_handoff,
                    pullin_value, random_signal, sync_value)

LENGTH = 200
SAMPLES = 4 * LENGTH
CN0 = 50.0
ROUNDS = 24
LEAD_LINES = 20
FLL_PERIODS = 2
COSTAS_PERIODS = 3
STATUS_MASK = 0x3FF7

TRACKING = (2, 13)
PULLING = (6, 9)
TWICE = (4, 11)
CHANNELS = TRACKING + PULLING + TWICE

case = Case(seed=11)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=190)
satellites = {channel: random_signal(rng, LENGTH, short_cycle=190) for channel in CHANNELS}
signals = list(satellites.values())

gains = loop_gains(SAMPLES, tp=1, costas_hz=50.0)
track_setup = tuple((offset, value) for offset, value in gains
                    if offset in (CARRIER_COEF0, CARRIER_COEF1, CODE_COEF0))
pullin_setup = gains + ((PULLIN_CONFIG, pullin_value(FLL_PERIODS, COSTAS_PERIODS)),
                        (SYNC_CONFIG, sync_value(1)), (SYNC_THRESHOLD, 1 << 20))
TRACK_CONFIG = config_value(spacing=6, tp=1, records=1, loop=1, carrier_aided=1)
PULLIN_CONFIG_VALUE = config_value(tp=1, pullin=1, records=1, loop=1, carrier_aided=1)


def prepare(channel, earliest):
    if channel in PULLING:
        return prepare_handoff(case, channel, satellites[channel], earliest,
                               PULLIN_CONFIG_VALUE, status_interval=1, coefficients=pullin_setup)
    return prepare_handoff(case, channel, satellites[channel], earliest, TRACK_CONFIG,
                           status_interval=1, coefficients=track_setup)


def target_epoch(channel, jobs, arm_line):
    """An epoch past the channel's start whose dump carries its loop job, pull-in channels
    after `jobs` pull-in jobs."""
    state = case.model.channels[channel]
    epoch = case.next_epoch(channel)
    while (case.line_of(epoch) < arm_line + SAMPLES
           or case.line_of(epoch) - LEAD_LINES < case.line
           or channel in PULLING and state.pullin_jobs < jobs):
        case.run_to(max(case.line, case.line_of(epoch) + 40), signals, CN0)
        epoch = case.next_epoch(channel)
    if channel in PULLING:
        # a channel served late in its round may have gone on to NH sync
        assert state.state in (PULLIN, NH_SYNC), (channel, state.state)
        phases.append(state.state if state.state == NH_SYNC
                      else "fll" if state.pullin_jobs < FLL_PERIODS else "costas")
    else:
        assert state.state == TRACK, (channel, state.state)
    return epoch


def arm(channel, epoch, lines, clocks, second=None):
    """A handoff the given lines and clocks after the epoch line, and for `second` a
    repeat that many clocks later, while the first one's init job is pending."""
    start = prepare(channel, epoch + 300)
    case.run_to(case.line_of(epoch) - LEAD_LINES, signals, CN0)
    case.sync()
    before = len(case.expected)
    case.run_to(case.line_of(epoch) + lines, signals, CN0)
    case.sync()

    # the epoch's dump, loop job and records of the old generation may still be in flight
    case.optional([record for record in case.expected[before:] if record[1] == channel])
    if clocks:
        case.wait(clocks)
    before = len(case.expected)
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
    if second is not None:
        if second:
            case.wait(second)
        case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
    armed = [record for record in case.expected[before:] if record[1] == channel]
    assert [record[0] for record in armed] == [STATUS] * (1 if second is None else 2), armed
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
    return case.line_of(start.arm_sample)


phases = []
arms = {}
for channel in CHANNELS:
    arms[channel] = case.line_of(prepare(channel, SAMPLES + 100).arm_sample)
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
case.idle(300)

for index in range(ROUNDS):
    lines = 3 + 2 * index
    for position, channel in enumerate(CHANNELS):
        clocks = (3 * index + position) % 10
        jobs = 1 + (index + position) % (FLL_PERIODS + COSTAS_PERIODS - 1)
        epoch = target_epoch(channel, jobs, arms[channel])
        second = 4 * index if channel in TWICE else None
        arms[channel] = arm(channel, epoch, lines, clocks, second)

assert phases.count("fll") >= 8 and phases.count("costas") >= 8, phases

# every channel runs on under its newest generation and the block still answers
case.run_to(case.line + 12 * SAMPLES, signals, CN0)
case.quiet_point(CHANNELS[0], signals, CN0)
for channel in range(16):
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.run_to(case.line + 300, signals, CN0)

for channel in CHANNELS:
    state = case.state(channel)
    if channel in PULLING:
        assert state in (PULLIN, NH_SYNC, TRACK), (channel, state)
    else:
        assert state == TRACK, (channel, state)
        last = case.expected_records(CORRELATION, channel)[-1][2][1] >> 8 & 0xF
        assert last == case.model.channels[channel].generation & 0xF, channel
case.finish()

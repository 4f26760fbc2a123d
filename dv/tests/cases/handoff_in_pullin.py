from common import (CHANNEL_STATUS, COMMAND, HANDOFF, MASK32, PULLIN, PULLIN_CONFIG, STATUS,
                    STOP, SYNC_CONFIG, SYNC_THRESHOLD, Case, config_value, loop_gains,
                    prepare_handoff, pullin_value, random_signal, sync_value)

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 50.0
FLL_PERIODS = 20
COSTAS_PERIODS = 40
CONFIG = config_value(tp=1, pullin=1, records=1, loop=1, carrier_aided=1)
STATUS_MASK = 0x3FF7

# (channel, command, lines after the epoch sample's line, pull-in jobs done before it)
ACTIONS = ((3, HANDOFF, 5, 4), (6, STOP, 14, 5), (10, HANDOFF, 14, FLL_PERIODS + 6),
           (13, STOP, 5, FLL_PERIODS + 8))

case = Case(seed=5)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = {channel: random_signal(rng, LENGTH) for channel, _, _, _ in ACTIONS}
signals = list(satellites.values())
setup = loop_gains(SAMPLES, tp=1, costas_hz=50.0) + (
    (PULLIN_CONFIG, pullin_value(FLL_PERIODS, COSTAS_PERIODS)),
    (SYNC_CONFIG, sync_value(1)),
    (SYNC_THRESHOLD, 1 << 20),
)


def start(channel, earliest):
    prepare_handoff(case, channel, satellites[channel], earliest, CONFIG, status_interval=1,
                    coefficients=setup)
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)


for channel, _, _, _ in ACTIONS:
    start(channel, SAMPLES + 100)
case.idle(500)
case.run_to(case.line + 2 * SAMPLES, signals, CN0)


def job_epoch(channel, jobs):
    """The epoch whose dump gets the channel's pull-in job after `jobs` jobs."""
    state = case.model.channels[channel]
    epoch = case.next_epoch(channel)
    while state.pullin_jobs < jobs or case.line_of(epoch) - case.line < 300:
        case.run_to(case.line_of(epoch) + 100, signals, CN0)
        epoch = case.next_epoch(channel)
    assert state.state == PULLIN and state.pullin_jobs == jobs
    return epoch


# the command reaches the block while the epoch's fll or costas job and its status record
# are still in flight, so every record of the old generation from that epoch is optional
for channel, command, after, jobs in ACTIONS:
    epoch = job_epoch(channel, jobs)
    if command == HANDOFF:
        prepare_handoff(case, channel, satellites[channel], epoch + 2 * SAMPLES, CONFIG,
                        status_interval=1, coefficients=setup)
    case.run_to(case.line_of(epoch) - 20, signals, CN0)
    case.sync()
    before = len(case.expected)
    case.run_to(case.line_of(epoch) + after, signals, CN0)
    case.sync()
    old = [record for record in case.expected[before:] if record[1] == channel]
    assert [record[0] for record in old] == [STATUS] and old[0][2][0] & 7 == PULLIN, old
    case.optional(old)
    before = len(case.expected)
    case.write_channel(channel, COMMAND, command, expect_error=False)
    status = [record for record in case.expected[before:] if record[1] == channel]
    assert len(status) == 1 and status[0][0] == STATUS

    # the idle record repeats the rates of the latest status record, the one in flight if it
    # arrived and the one before it otherwise
    if command == STOP:
        earlier = case.expected_records(STATUS, channel)[-3]
        for word in (1, 2):
            status[0][3][word] &= ~(status[0][2][word] ^ earlier[2][word]) & MASK32
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
    case.run_to(case.line + SAMPLES // 3, signals, CN0)

# the stopped channels start again, and every channel pulls in under its new generation
for channel, command, _, _ in ACTIONS:
    if command == STOP:
        start(channel, case.signal_time + SAMPLES + 500)
case.run_to(case.line + 6 * SAMPLES, signals, CN0)
case.quiet_point(ACTIONS[0][0], signals, CN0)
for channel, _, _, _ in ACTIONS:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.run_to(case.line + 300, signals, CN0)

for channel, _, _, _ in ACTIONS:
    words = [record[2][0] for record in case.expected_records(STATUS, channel)]
    generations = {word >> 4 & 0xF for word in words if word & 7 == PULLIN}
    assert len(generations) == 2, (channel, generations)
    assert words[-1] & 7 == PULLIN
case.finish()

from common import (CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CODE_COEF0, COMMAND,
                    CORRELATION, HANDOFF, MASK32, STATUS, STOP, Case,
                    config_value, prepare_handoff, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
COEFFICIENTS = ((CARRIER_COEF0, 3_200_000), (CARRIER_COEF1, 36_000), (CODE_COEF0, 100_000_000))
CONFIG_TP1 = config_value(tp=1, records=1, loop=1, carrier_aided=1)
CONFIG_TP2 = config_value(spacing=6, tp=2, records=1, loop=1, carrier_aided=1)

# (channel, command, lines after the epoch sample's line, config)
ACTIONS = ((3, HANDOFF, 5, CONFIG_TP1), (6, STOP, 5, CONFIG_TP1),
           (10, HANDOFF, 14, CONFIG_TP2), (13, STOP, 14, CONFIG_TP2))

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = {channel: random_signal(rng, LENGTH) for channel, _, _, _ in ACTIONS}
signals = list(satellites.values())
for channel, _, _, config in ACTIONS:
    prepare_handoff(case, channel, satellites[channel], SAMPLES + 100, config,
                    status_interval=1, coefficients=COEFFICIENTS)
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
case.idle(500)
case.run_to(case.line + 4 * SAMPLES, signals, CN0)


def interval_end(channel):
    """The next epoch of the channel that closes an interval, clear of the queued writes."""
    state = case.model.channels[channel]
    epoch = case.next_epoch(channel)
    while (state.interval_count != state.config.tp - 1
           or case.line_of(epoch) - case.line < 300):
        case.run_to(case.line_of(epoch) + 100, signals, CN0)
        epoch = case.next_epoch(channel)
    return epoch


# the command reaches the block while the interval's dump, loop job and records are still
# in flight, so every record of the old generation from that epoch is optional
for channel, command, after, config in ACTIONS:
    if command == HANDOFF:
        prepare_handoff(case, channel, satellites[channel], case.signal_time + 2 * SAMPLES,
                        config, status_interval=1, coefficients=COEFFICIENTS)
    epoch = interval_end(channel)
    case.run_to(case.line_of(epoch) - 20, signals, CN0)
    case.sync()
    before = len(case.expected)
    case.run_to(case.line_of(epoch) + after, signals, CN0)
    case.sync()
    old = [record for record in case.expected[before:] if record[1] == channel]
    assert [record[0] for record in old] == [CORRELATION, STATUS], old
    case.optional(old)
    before = len(case.expected)
    case.write_channel(channel, COMMAND, command, expect_error=False)
    status = [record for record in case.expected[before:] if record[1] == channel]
    assert len(status) == 1 and status[0][0] == STATUS

    # the idle record repeats the rates of the latest status record, which is the one in
    # flight if it arrived and the one before it otherwise
    if command == STOP:
        earlier = case.expected_records(STATUS, channel)[-3]
        for word in (1, 2):
            status[0][3][word] &= ~(status[0][2][word] ^ earlier[2][word]) & MASK32
    case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)
    case.run_to(case.line + SAMPLES // 3, signals, CN0)

# the stopped channels start again from idle
for channel, command, _, config in ACTIONS:
    if command == STOP:
        prepare_handoff(case, channel, satellites[channel], case.signal_time + SAMPLES + 500,
                        config, status_interval=1, coefficients=COEFFICIENTS)
        case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
case.run_to(case.line + 4 * SAMPLES, signals, CN0)
for channel, _, _, _ in ACTIONS:
    case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)
case.run_to(case.line + 300, signals, CN0)

for channel, _, _, _ in ACTIONS:
    generations = [record[2][1] >> 8 & 0xF
                   for record in case.expected_records(CORRELATION, channel)]
    assert len(set(generations)) >= 2, (channel, generations)
case.finish()

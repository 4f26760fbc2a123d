from common import (ARM_TIME, CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CODE_COEF0,
                    COMMAND, COMMAND_OUTCOME, COMMAND_PENDING, CORRELATION, HANDOFF,
                    IRQ_MISSED_ARM, IRQ_STATUS, STATUS, STOP, TRACK, Case, channel_register,
                    config_value, hand_off, loop_gains, random_signal)

LENGTH = 100
SAMPLES = 4 * LENGTH
CN0 = 50.0
CHANNEL = 13
LOOK_AHEAD = 4

# lines from the last sample at the port to the burst, and clocks into the line
OFFSETS = [(lines, lines * 7 % 10) for lines in range(0, 20)]

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=95)
satellite = random_signal(rng, LENGTH, short_cycle=95)
gains = dict(loop_gains(SAMPLES, tp=1))
coefficients = tuple((offset, gains[offset]) for offset in (CARRIER_COEF0, CARRIER_COEF1,
                                                               CODE_COEF0))
config = config_value(tp=1, records=1, loop=1, carrier_aided=1)

for lines, clocks in OFFSETS:
    hand_off(case, CHANNEL, satellite, case.signal_time + 200, config,
             coefficients=coefficients)
    case.run_periods(8, [satellite], CN0)
    assert case.state(CHANNEL) == TRACK

    # an arm time well behind the latest processed sample of the burst below
    case.sync()
    behind = len(case.fed_lines) - LOOK_AHEAD - 10
    case.write_channel(CHANNEL, ARM_TIME, (behind // SAMPLES & 0xFFFF) << 16 | behind % SAMPLES,
                       expect_error=False)

    case.quiet_point(CHANNEL, [satellite], CN0)
    case.idle(lines)
    if clocks:
        case.wait(clocks)
    case.sync()
    before = len(case.expected)
    generation = case.model.channels[CHANNEL].generation
    for code in (STOP, STOP, HANDOFF, STOP):
        case.write_channel(CHANNEL, COMMAND, code, expect_error=False)
    burst = [(record[0], record[2][0] & 0x2F7) for record in case.expected[before:]]
    due = [(STATUS, (generation + 1) % 16 << 4), (STATUS, (generation + 3) % 16 << 4 | 1),
           (STATUS, 1 << 9 | (generation + 3) % 16 << 4)]
    assert burst == due, (burst, due)
    case.poll(channel_register(CHANNEL, CHANNEL_STATUS), COMMAND_PENDING | COMMAND_OUTCOME,
              1000)
    case.read(IRQ_STATUS, mask=IRQ_MISSED_ARM)
    case.write(IRQ_STATUS, IRQ_MISSED_ARM)

    # the missed arm bit stays while samples run, up to the next handoff
    case.run_periods(1, [satellite], CN0)
    case.read_channel(CHANNEL, CHANNEL_STATUS)

assert case.expected_count(CORRELATION, CHANNEL) >= 5 * len(OFFSETS)
case.finish()

from common import (ARM_TIME, CHANNEL_STATUS, CODE_LENGTH, CONFIG, CORRELATION, HANDOFF,
                    INIT_CODE_RATE, PERIOD_COUNT, SAMPLE_POS, STATUS, Case, command,
                    config_value)

OLD_LENGTH = 22
NEW_LENGTH = 17
HELD_POSITION = 77
LOOK_AHEAD = 4
SETTLE_LINES = 40

case = Case()
case.idle(30)
case.setup_codes(length=OLD_LENGTH, short_cycle=OLD_LENGTH)


def settle():
    case.idle(SETTLE_LINES)
    case.read(SAMPLE_POS)
    case.read(PERIOD_COUNT)


# The samples stop with the one at position 77 of period 3 processed and the next
# four in the blanker's look-ahead.
case.noise(3 * 4 * OLD_LENGTH + HELD_POSITION + 1 + LOOK_AHEAD)
settle()
assert case.model.read(SAMPLE_POS)[0] == HELD_POSITION

# position 78 reaches N = 68, so the next sample opens period 4
case.write(CODE_LENGTH, NEW_LENGTH | NEW_LENGTH << 16, expect_error=False)
case.read(CODE_LENGTH)
settle()
case.noise(1)
settle()
assert case.model.read(SAMPLE_POS)[0] == 0 and case.model.read(PERIOD_COUNT)[0] == 4
case.noise(4 * NEW_LENGTH - 2)
settle()
case.noise(3)
settle()

# a channel armed by position and period under the new length
channel = 5
case.write_channel(channel, CONFIG, config_value(tp=1, records=1), expect_error=False)
case.write_channel(channel, INIT_CODE_RATE, 0x4000_0000, expect_error=False)
case.write_channel(channel, ARM_TIME, 8 << 16 | 30, expect_error=False)
command(case, channel, HANDOFF, outcome=True)
case.noise(8 * 4 * NEW_LENGTH)
settle()
case.read_channel(channel, CHANNEL_STATUS)

assert case.expected_count(STATUS) == 2 and case.expected_count(CORRELATION) >= 4
case.finish()

from common import (ARM_TIME, CHANNEL_STATUS, CONFIG, HANDOFF, IRQ_MISSED_ARM, IRQ_STATUS,
                    STATUS, STOP, Case, command, config_value)

LENGTH = 1023
SAMPLES = 4 * LENGTH

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
for channel in range(6):
    case.write_channel(channel, CONFIG, config_value(records=0), expect_error=False)
case.noise(3 * SAMPLES + 2000)

# now in period 3 near position 2000: arm times behind by one period, by 32,767 periods
# and earlier in this period have passed
for channel, period, position in ((0, 2, 3000), (1, (3 - 32767) & 0xFFFF, 0),
                                  (2, 3, 1000)):
    case.write_channel(channel, ARM_TIME, period << 16 | position)
    command(case, channel, HANDOFF, outcome=True)
    case.read_channel(channel, CHANNEL_STATUS)
case.read(IRQ_STATUS, mask=IRQ_MISSED_ARM)
case.write(IRQ_STATUS, IRQ_MISSED_ARM)
case.read(IRQ_STATUS, mask=IRQ_MISSED_ARM)

# 32,768 periods behind is 32,768 ahead, and later in this period is ahead
for channel, period, position in ((3, (3 - 32768) & 0xFFFF, 0), (4, 3, 3500),
                                  (5, 4, 100)):
    case.write_channel(channel, ARM_TIME, period << 16 | position)
    command(case, channel, HANDOFF, outcome=True)
    case.read_channel(channel, CHANNEL_STATUS)
case.read(IRQ_STATUS, mask=IRQ_MISSED_ARM)
case.noise(SAMPLES)
for channel in (3, 4, 5):
    case.read_channel(channel, CHANNEL_STATUS)
command(case, 3, STOP, outcome=True)
case.read_channel(3, CHANNEL_STATUS)
case.noise(2000)

missed = [record for record in case.expected_records(STATUS) if record[2][0] & 1 << 9]
assert len(missed) == 3, "three handoffs miss their arm time"
assert all(record[2][0] & 7 == 0 for record in missed)
case.finish()

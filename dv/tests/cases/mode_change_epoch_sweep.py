from common import (CHANNEL_STATUS, TRACK, Case, config_value, first_period_after,
                    mode_change_behind_epoch, start_in_step, uniform_until)

LENGTH = 104
SAMPLES = 4 * LENGTH
ARM_PERIOD = 1
ARM_POSITION = 100
DELAYS = range(0, 41, 2)
# a stride of five visits all sixteen channels, wherever each one's dump falls in the
# order in which the sequencer takes them
STRIDE = 5
FIRST_CHANNEL = 14
STATUS_MASK = 0x3FF7

case = Case(seed=61)
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=LENGTH - 10)

# sixteen open-loop channels in Track, so all sixteen dump on every epoch
modes = [0] * 16
start_in_step(case, range(16), ARM_PERIOD, ARM_POSITION,
              config_value(spacing=8, tp=1, records=1, loop=0))
case.idle(200)
uniform_until(case, ARM_PERIOD * SAMPLES + ARM_POSITION + SAMPLES // 4)
assert all(case.state(channel) == TRACK for channel in range(16))

# one mode change per epoch, written 0 to 40 clocks after the last look-ahead sample
for index, delay in enumerate(DELAYS):
    channel = (FIRST_CHANNEL + STRIDE * index) % 16
    epoch = case.next_epoch(channel)
    assert all(case.next_epoch(other) == epoch for other in range(16))
    modes[channel] = (modes[channel] + 1) % 3
    changed = config_value(spacing=8, tp=1, track_mode=modes[channel], records=1, loop=0)
    change = mode_change_behind_epoch(case, channel, changed, delay)
    uniform_until(case, epoch + SAMPLES + SAMPLES // 4)
    first_period_after(case, channel, change)

for channel in range(16):
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.finish()

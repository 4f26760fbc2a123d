from common import (CHANNEL_STATUS, TRACK, Case, config_value, first_period_after,
                    mode_change_behind_epoch, start_in_step, uniform_until)

LENGTH = 116
SAMPLES = 4 * LENGTH
CHANNEL = 14
# every channel's first epoch falls on period 2, position 445
ARM_PERIOD = 1
ARM_POSITION = 446
COMMAND_DELAY = 2
STATUS_MASK = 0x3FF7

case = Case(seed=59)
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=LENGTH - 10)

# sixteen open-loop channels in Track, so all sixteen dump on one sample
config = config_value(spacing=8, tp=1, records=1, loop=0)
start_in_step(case, range(16), ARM_PERIOD, ARM_POSITION, config)
case.idle(200)
arm = ARM_PERIOD * SAMPLES + ARM_POSITION
uniform_until(case, arm + SAMPLES // 4)
assert all(case.state(channel) == TRACK for channel in range(16))
epoch = case.next_epoch(CHANNEL)
assert epoch == arm + SAMPLES - 1
assert all(case.next_epoch(channel) == epoch for channel in range(16))

# the mode change meets the sixteen dumps of the first epoch on their way
changed = config_value(spacing=8, tp=1, track_mode=1, records=1, loop=0)
change = mode_change_behind_epoch(case, CHANNEL, changed, COMMAND_DELAY)
_, epoch, _ = change
assert (epoch // SAMPLES, epoch % SAMPLES) == (2, 445)
uniform_until(case, epoch + 3 * SAMPLES + SAMPLES // 4)
first_period_after(case, CHANNEL, change)

for channel in range(16):
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.finish()

from common import (CHANNEL_STATUS, COMMAND, COMMAND_CLOCKS, COMMAND_LINES, COMMAND_OUTCOME,
                    COMMAND_PENDING, IDLE, LINE_CLOCKS, MODE_CHANGE, STOP, Case, CommitSweep,
                    channel_register)

# every third clock across the end of the TRACK job
FIRST_DELAY = 470
LAST_DELAY = 557
DELAY_STEP = 3

case = Case(seed=23)
sweep = CommitSweep(case)
channel = sweep.CHANNEL


# a stop written right behind the mode change, so it can be taken while the job stands at its
# commit step after the mode change has moved its channel
def mode_change_then_stop(case, delay):
    sweep.wait(case, delay)
    case.write_channel(channel, COMMAND, MODE_CHANGE, expect_error=False)
    case.write_channel(channel, COMMAND, STOP, expect_error=False)
    case.poll(channel_register(channel, CHANNEL_STATUS), COMMAND_PENDING | COMMAND_OUTCOME,
              COMMAND_CLOCKS)
    case.idle(delay // LINE_CLOCKS + COMMAND_LINES)
    assert case.state(channel) == IDLE


sweep.run(case, range(FIRST_DELAY, LAST_DELAY + 1, DELAY_STEP), mode_change_then_stop)
case.finish()

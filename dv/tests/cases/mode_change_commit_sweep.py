from common import (COMMAND_LINES, IDLE, LINE_CLOCKS, MODE_CHANGE, STOP, Case, CommitSweep,
                    command)

FIRST_DELAY = 460
LAST_DELAY = 620
PERIODS_AFTER = 3

case = Case(seed=23)
sweep = CommitSweep(case)
channel = sweep.CHANNEL


def mode_change_and_stop(case, delay):
    sweep.wait(case, delay)
    command(case, channel, MODE_CHANGE, outcome=True)
    case.idle(delay // LINE_CLOCKS + COMMAND_LINES)
    sweep.run_to(case, case.line + PERIODS_AFTER * sweep.samples)
    sweep.quiet_point(case)
    command(case, channel, STOP, outcome=True)
    assert case.state(channel) == IDLE


# the outcomes differ in the mode change's record and in the estimate after it
def outcomes_differ(stood, dropped, periodic, generation):
    assert stood[1][0] >> 4 & 0xF == dropped[0][0] >> 4 & 0xF == generation + 1 & 0xF
    assert stood[1][1:] == periodic[2][1:] and dropped[0][1:] != stood[1][1:]
    assert dropped[1][3] == dropped[0][3] != stood[2][3]


sweep.run(case, range(FIRST_DELAY, LAST_DELAY + 1), mode_change_and_stop, outcomes_differ)
case.finish()

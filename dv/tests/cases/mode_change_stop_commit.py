import copy

from common import (CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CN0_CONFIG, CODE_COEF0,
                    CODE_COEF1, COMMAND, COMMAND_CLOCKS, COMMAND_OUTCOME, COMMAND_PENDING, IDLE,
                    MODE_CHANGE, STATUS, STOP, TRACK, Case, channel_register, cn0_value,
                    config_value, hand_off, random_signal)

CHANNEL = 9
# every third clock across the end of the TRACK job
FIRST_DELAY = 470
LAST_DELAY = 557
DELAY_STEP = 3
# the epoch sample is processed once the four samples behind it are in the look-ahead
LOOK_AHEAD = 4
LINE_CLOCKS = 10
# A delay counts from the fe_clk edge that takes the epoch sample, and the wait before
# the command starts as the last look-ahead sample is driven, 35 core clocks later.
WAIT_START = LOOK_AHEAD * LINE_CLOCKS - LINE_CLOCKS // 2
COMMAND_LINES = 120
PERIODS_AFTER = 3
SEARCH_PERIODS = 40

case = Case(seed=23)
length = case.rng.randint(100, 110)
case.idle(30)
case.setup_codes(length=length, short_cycle=length)
samples = 4 * length
nominal = random_signal(case.rng, length, length, doppler_limit=300)

config = config_value(spacing=8, tp=1, records=0, loop=1, code_order2=1)
setup = (
    (CARRIER_COEF0, 1 << 26),
    (CARRIER_COEF1, 1 << 24),
    (CODE_COEF0, 1 << 20),
    (CODE_COEF1, 1 << 18),
    (CN0_CONFIG, cn0_value(2, 4, 0)),
)


def uniform(case, count):
    values = [case.rng.randrange(-8, 8) for _ in range(2 * count)]
    case.samples(values[0::2], values[1::2])
    case.signal_time += count


def run_to(case, line):
    uniform(case, line - case.line)


def quiet_point(case):
    run_to(case, case.line_of(case.next_epoch(CHANNEL)) + samples // 4)


def hold_behind_closing_epoch(case):
    """Runs to a TRACK job that closes a C/N0 estimate into a new value, and holds the
    samples behind its epoch."""
    channel = case.model.channels[CHANNEL]
    for _ in range(SEARCH_PERIODS):
        quiet_point(case)
        case.sync()
        if channel.state != TRACK or channel.cn0.count != 1 or not channel.cn0.estimate:
            continue
        before = channel.cn0.estimate
        epoch = case.next_epoch(CHANNEL)
        run_to(case, case.line_of(epoch) + 1 + LOOK_AHEAD)
        case.sync()
        assert channel.lane.since_epoch == 0 and channel.cn0.count == 0
        if channel.cn0.estimate != before:
            return epoch
    raise AssertionError("no job closed a new estimate in %d periods" % SEARCH_PERIODS)


def withdraw_job(case):
    """The job of the held epoch never reaches the channel, nor does its periodic record."""
    channel = case.model.channels[CHANNEL]

    # The model refuses to withdraw a job that wrote a record, so the record is taken back
    # first. The mode change then finds the job within job_samples and undoes it.
    record = case.expected.pop()
    assert record[0] == STATUS and record[1] == CHANNEL
    channel.in_flight_emitted = False
    channel.job_samples = channel.lane.since_epoch


# a stop written right behind the mode change, so it can be taken while the job stands at its
# commit step after the mode change has moved its channel
def mode_change_and_stop(case, delay):
    case.wait(delay - WAIT_START)
    case.write_channel(CHANNEL, COMMAND, MODE_CHANGE, expect_error=False)
    case.write_channel(CHANNEL, COMMAND, STOP, expect_error=False)
    case.poll(channel_register(CHANNEL, CHANNEL_STATUS), COMMAND_PENDING | COMMAND_OUTCOME,
              COMMAND_CLOCKS)
    case.idle(delay // LINE_CLOCKS + COMMAND_LINES)
    assert case.state(CHANNEL) == IDLE


# one fresh handoff for every delay, so each outcome stays within its own group
for delay in range(FIRST_DELAY, LAST_DELAY + 1, DELAY_STEP):
    start = hand_off(case, CHANNEL, nominal, case.signal_time + samples + 500, config,
                     status_interval=1, coefficients=setup)
    run_to(case, case.line_of(start.arm_sample) + samples)
    epoch = hold_behind_closing_epoch(case)
    generation = case.model.channels[CHANNEL].generation

    # branch A takes the whole job, branch B none of it
    job = len(case.expected) - 1
    periodic = case.expected[job]
    assert periodic[0] == STATUS and periodic[1] == CHANNEL
    assert periodic[2][0] >> 16 == (epoch // samples) & 0xFFFF
    assert periodic[2][0] & 0xFF == TRACK | generation << 4
    discarded = copy.deepcopy(case)
    withdraw_job(discarded)
    for branch in (case, discarded):
        mode_change_and_stop(branch, delay)

    case.join_branches(discarded, job, delay)

case.finish()

from common import (CHANNEL_STATUS, CN0_CONFIG, STATUS, TRACK, Case, cn0_value, config_value,
                    hand_off)
from dgnmodel.signal import Signal

LENGTH = 500
SHORT_CYCLE = 490
SAMPLES = 4 * LENGTH
CN0 = 60.0
CHANNEL = 12
STATUS_MASK = 0x3FF7

case = Case(seed=43)
rng = case.rng
channel = case.model.channels[CHANNEL]
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)
satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                   length=LENGTH, short_cycle=SHORT_CYCLE, code_phase=rng.uniform(0, LENGTH),
                   doppler=rng.uniform(-1000, 1000), carrier_phase=rng.random(),
                   data_index=rng.randrange(10), pilot_index=rng.randrange(20))

# Loop jobs with zero coefficients keep the start rates, which match the signal, and a
# status record from every job carries the estimate. The channel never locks, so no
# fallback clears the sums.
hand_off(case, CHANNEL, satellite, SAMPLES + 300, config_value(tp=1, records=0, loop=1),
         status_interval=1, coefficients=((CN0_CONFIG, cn0_value(8, 4, 500)),))
case.run_periods(12, [satellite], CN0)


def run_to_count(count):
    for _ in range(300):
        case.quiet_point(CHANNEL, [satellite], CN0)
        case.sync()
        if channel.cn0.count == count:
            return
    raise AssertionError("the estimate never reached %d jobs" % count)


def rewrite(value, periods):
    first = len(case.expected)
    case.write_channel(CHANNEL, CN0_CONFIG, value, expect_error=False)
    case.read_channel(CHANNEL, CN0_CONFIG)
    case.run_periods(periods, [satellite], CN0)
    case.sync()
    return [record[2][3] for record in case.expected[first:]
            if record[0] == STATUS and record[1] == CHANNEL]


# N cut below the count under way closes the estimate at the next job, with D taken at
# the new N
run_to_count(5)
before = channel.cn0.estimate
estimates = rewrite(cn0_value(3, 4, 500), 1)
assert estimates and estimates[0] != before

# N of 0 clears the sums, and the estimate stays
run_to_count(2)
before = channel.cn0.estimate
assert set(rewrite(cn0_value(0, 4, 500), 6)) == {before}

# N raised again starts from empty sums, then a wider shift and a negative offset
estimates = rewrite(cn0_value(5, 4, 500), 12)
assert len(set(estimates)) >= 2
run_to_count(3)
rewrite(cn0_value(5, 7, -300), 12)

# N of 1 closes an estimate at every job, always at the top of the range because its
# mean equals its root, N of 2 every second job, and N of 255 leaves it alone for long
assert set(rewrite(cn0_value(1, 4, 500), 4)) == {0xFFFF}
assert len(set(rewrite(cn0_value(2, 4, 500), 12))) >= 3
before = channel.cn0.estimate
assert set(rewrite(cn0_value(255, 4, 500), 20)) == {before}

# the same N rewritten while a count runs changes nothing
run_to_count(4)
rewrite(cn0_value(6, 4, 500), 1)
rewrite(cn0_value(6, 4, 500), 10)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.state(CHANNEL) == TRACK
case.finish()

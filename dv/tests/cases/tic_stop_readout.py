from common import (CHANNEL_STATUS, IRQ_STATUS, IRQ_TIC_LATCHED, IRQ_TIC_OVERRUN, LOOK_AHEAD,
                    OBSERVABLES, STOP, TRACK, Case, command, config_value, hand_off,
                    random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
# lines a sample may take from the stream to its frame
LATENCY_LINES = 12
DELAYS = range(LATENCY_LINES + 1, LATENCY_LINES + 33)
STOPPED = (15, 7)

case = Case(seed=41)
rng = case.rng
model = case.model
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = [random_signal(rng, LENGTH) for _ in range(16)]
config = config_value(records=0)
for channel, satellite in enumerate(satellites):
    hand_off(case, channel, satellite, SAMPLES + 120 * channel, config)
case.idle(400)
case.signal(3 * SAMPLES - case.signal_time, satellites, CN0)

# The samples stop four samples after the TIC sample, so it is the last one processed, and
# the stops of the channels read last by each lane follow while the latch may still be
# reading out. The channels were active on the TIC sample, so their records stand, with
# the fields of that sample.
for index, delay in enumerate(DELAYS):
    case.sync()
    assert all(channel.state == TRACK for channel in model.channels)
    first = len(case.expected)
    tic_sample = case.signal_time + 1500
    case.tic_on(tic_sample, satellites, CN0)
    case.run_to(case.line_of(tic_sample + LOOK_AHEAD) + 1, satellites, CN0)
    case.idle(delay)
    case.wait(3 * index % 10)
    for channel in STOPPED:
        command(case, channel, STOP, outcome=True)
    case.idle(2 * 120)
    observed = [record[1] for record in case.expected[first:] if record[0] == OBSERVABLES]
    assert observed == list(range(16)), observed

    for channel in STOPPED:
        hand_off(case, channel, satellites[channel], case.signal_time + SAMPLES, config)
    case.run_periods(2, satellites, CN0)
    case.run_to(case.line + 300, satellites, CN0)

case.read(IRQ_STATUS, mask=IRQ_TIC_LATCHED | IRQ_TIC_OVERRUN)
for channel in STOPPED:
    case.read_channel(channel, CHANNEL_STATUS)
assert case.expected_count(OBSERVABLES) == 16 * len(DELAYS)
case.finish()

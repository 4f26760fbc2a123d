from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, CODE_AIDING, IDLE,
                    INIT_CARRIER_RATE, INIT_CODE_RATE, MASK32, OBSERVABLES, STATUS, STOP, TRACK,
                    Case, command, config_value, hand_off, random_signal)

LENGTH = 300
SAMPLES = 4 * LENGTH
STATUS_MASK = 0x3FF7
MOST = 0x7FFF_FFFF
LEAST = 0x8000_0000

case = Case(seed=61)
rng = case.rng
model = case.model
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=290)
satellites = [random_signal(rng, LENGTH, 290) for _ in range(16)]

# channel: (carrier aiding, code aiding, initial carrier rate, initial code rate)
# at the handoff. Every coefficient is zero, so each loop job writes the aiding plus
# the integrators set at the handoff, limited as Filters and rates gives.
CHANNELS = {
    1: (0, 0, 0x4000_0000, 0x4000_0000),
    6: (0, 0, -0x4000_0000 & MASK32, 0x4000_0000),
    10: (0, LEAST, 0, MASK32),
    13: (0, MOST, 0, 0x3F00_0000),
}
AIDED = (1,)


def commit(channel, carrier, code):
    case.write_channel(channel, CARRIER_AIDING, carrier, expect_error=False)
    case.write_channel(channel, CODE_AIDING, code, expect_error=False)
    case.write_channel(channel, AIDING_COMMIT, 0, expect_error=False)


for channel, (carrier, code, init_carrier, init_code) in CHANNELS.items():
    commit(channel, carrier, code)
    config = config_value(tp=1, records=1, loop=1, carrier_aided=int(channel in AIDED),
                          carrier_order3=1, code_order2=1)
    start = hand_off(case, channel, satellites[channel], SAMPLES + 300, config,
                     status_interval=1,
                     coefficients=((INIT_CARRIER_RATE, init_carrier),
                                   (INIT_CODE_RATE, init_code)))
case.noise(4 * SAMPLES)


def rates(channel, first):
    case.sync()
    return [tuple(record[2][1:3]) for record in case.expected[first:]
            if record[0] == STATUS and record[1] == channel]


def tic():
    case.tic()
    case.noise(SAMPLES // 2)


# aiding committed past the limits of each sum, one channel at a time at quiet points
steps = [
    (1, 0x6000_0000, 0, (MOST, None)),
    (6, -0x6000_0000 & MASK32, 0, (LEAST, None)),
    (10, 0, MOST, (None, MASK32)),
    (13, 0, LEAST, (None, 0)),
    (1, LEAST, 0, (-0x4000_0000 & MASK32, None)),
]
for channel, carrier, code, (want_carrier, want_code) in steps:
    epoch = case.next_epoch(channel)
    case.run_to(case.line_of(epoch) + SAMPLES // 4, [], None, noise_sigma=2.0)
    case.sync()
    first = len(case.expected)
    commit(channel, carrier, code)
    tic()
    case.noise(2 * SAMPLES)
    tic()
    seen = rates(channel, first)
    assert seen, channel
    if want_carrier is not None:
        assert seen[-1][0] == want_carrier, (channel, [hex(r) for r in seen[-1]])
    if want_code is not None:
        assert seen[0][1] == want_code, (channel, [hex(r) for r in seen[0]])

# the channel whose code rate is held at zero makes no more epochs, so it is stopped
command(case, 13, STOP, outcome=True)
case.noise(SAMPLES)
for channel in CHANNELS:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
assert [case.state(channel) for channel in CHANNELS] == [TRACK, TRACK, TRACK, IDLE]
assert case.expected_count(OBSERVABLES) == 10 * len(CHANNELS)
case.finish()

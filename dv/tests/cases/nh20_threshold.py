import copy

from common import (CHANNEL_STATUS, COMMAND, CORRELATION, HANDOFF, NH_SYNC, PULLIN_CONFIG,
                    STATUS, SYNC_CONFIG, SYNC_THRESHOLD, TRACK, Case, config_value, loop_gains,
                    prepare_handoff, pullin_value, signed32, sync_value)
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
WINDOWS = 2
SHIFT = 4
# exact decides at the threshold and margin, strict needs one more in the margin
EXACT = 3
STRICT = 9
LOBE_SHIFT = 7
LEVEL = {"amplitude": [2.0, 1.7], "noise_sigma": 1.0}
STATUS_MASK = 0x3FF7

case = Case(seed=20)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# a weaker copy of the signal with its pilot secondary code seven periods on
common = dict(length=LENGTH, short_cycle=1000, code_phase=rng.uniform(0, LENGTH),
              doppler=rng.choice((-1, 1)) * rng.uniform(40e3, 60e3), carrier_phase=rng.random(),
              data_index=rng.randrange(10), symbols=[rng.choice((-1, 1)) for _ in range(40)])
states = ((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)))
pilot_index = rng.randrange(20)
satellite = Signal(*states, pilot_index=pilot_index, **common)
lobe = Signal(*states, pilot_index=(pilot_index + LOBE_SHIFT) % 20, **common)
signals = [satellite, lobe]

setup = loop_gains(SAMPLES, tp=1, costas_hz=50.0) + (
    (PULLIN_CONFIG, pullin_value(5, 40, tries=3)),
    (SYNC_CONFIG, sync_value(WINDOWS, margin=16, shift=SHIFT)),
    (SYNC_THRESHOLD, 1),
)
config = config_value(spacing=8, tp=1, pullin=1, records=1, loop=1, carrier_aided=1)
for channel in (EXACT, STRICT):
    prepare_handoff(case, channel, satellite, SAMPLES + 500, config, status_interval=20,
                    coefficients=setup, doppler_error=15.0)
for channel in (EXACT, STRICT):
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
case.idle(100)
model = [case.model.channels[channel] for channel in (EXACT, STRICT)]


def pilot_decision(channel):
    """The pilot's coming decision, from a copy of the scenario run on to it."""
    trial = copy.deepcopy(case)
    search = trial.model.channels[channel].components[0].search
    decisions = []
    original = search.period

    def spy(*arguments):
        decision = original(*arguments)
        if decision is not None:
            decisions.append(decision)
        return decision

    search.period = spy
    while not decisions:
        trial.run_periods(1, signals, None, **LEVEL)
    return decisions[0]


# pull-in, then the data decides after 30 periods of nh sync with any threshold
while case.state(EXACT) != NH_SYNC:
    case.run_periods(1, signals, None, **LEVEL)
case.run_periods((WINDOWS + 1) * 10 + 3, signals, None, **LEVEL)
assert [(channel.data_synced, channel.pilot_synced) for channel in model] == [(True, False)] * 2
case.quiet_point(EXACT, signals, None, **LEVEL)
for channel in (EXACT, STRICT):
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)

# both channels see the same samples, so their pilot energies agree
decision = pilot_decision(EXACT)
assert pilot_decision(STRICT).energies == decision.energies
best = decision.energies[decision.best]
second = decision.second
assert second == decision.energies[(decision.best + LOBE_SHIFT) % 20]
assert best // 2 < second < best
margin = 16 * best // second
assert 16 * best >= margin * second and 16 * best < (margin + 1) * second and margin < 255
for channel, wanted in ((EXACT, margin), (STRICT, margin + 1)):
    case.write_channel(channel, SYNC_THRESHOLD, best, expect_error=False)
    case.write_channel(channel, SYNC_CONFIG, sync_value(WINDOWS, margin=wanted, shift=SHIFT),
                       expect_error=False)

# the exact channel takes the true phase, the strict one tries again; the samples are
# made a period at a time as in the copy, so the noise is the same
while not model[0].pilot_synced:
    case.run_periods(1, signals, None, **LEVEL)
    case.sync()
exact_search = model[0].components[0].search
assert exact_search.tries == 0 and exact_search.energies == decision.energies
assert not model[1].pilot_synced
assert model[1].components[0].search.tries == 1
case.run_periods(3, signals, None, **LEVEL)
assert case.state(EXACT) == TRACK and case.state(STRICT) == NH_SYNC
case.quiet_point(EXACT, signals, None, **LEVEL)
for channel in (EXACT, STRICT):
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.write_channel(STRICT, SYNC_CONFIG, sync_value(WINDOWS, margin=16, shift=SHIFT),
                   expect_error=False)
case.run_periods((WINDOWS + 1) * 20 + 5, signals, None, **LEVEL)
assert case.state(STRICT) == TRACK
case.run_periods(12, signals, None, **LEVEL)
case.quiet_point(EXACT, signals, None, **LEVEL)
for channel in (EXACT, STRICT):
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)

# both track the true pilot phase, not the lobe
for channel in (EXACT, STRICT):
    states = [record[2][0] & 7 for record in case.expected_records(STATUS, channel)]
    assert states[-1] == TRACK and NH_SYNC in states
    correlation = case.expected_records(CORRELATION, channel)
    assert len(correlation) >= 10
    for record in correlation[-5:]:
        words = record[2]
        epoch = (words[0] >> 16) * SAMPLES + (words[0] & 0xFFFF)
        period = int(satellite.code_phase(epoch - SAMPLES // 2) // LENGTH)
        assert words[1] >> 24 & 0x1F == (period + pilot_index) % 20, record
        assert words[1] >> 16 & 0x1F == (period + satellite.data_index) % 10, record
        assert signed32(words[4]) > 0, record
case.finish()

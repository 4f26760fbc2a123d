from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, CN0_CONFIG, COMMAND, CONFIG,
                    FALLBACK_CODE_ONLY, FALLBACK_PULLIN, FALLBACK_REACQUIRE, FALLBACK_STOP,
                    HANDOFF, IDLE, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE, IRQ_STATUS, LOCK_CONFIG,
                    MODE_CHANGE, NH_SYNC, PEAKS, PULLIN, PULLIN_CONFIG, REACQUIRE, STATUS, STOP,
                    SYNC_CONFIG, SYNC_THRESHOLD, TRACK, Case, cn0_value, config_value,
                    lock_value, loop_gains, prepare_handoff, pullin_value, sync_value)
from dgnmodel import engine
from dgnmodel.signal import Signal, carrier_rate_word

LENGTH = 1023
SAMPLES = 4 * LENGTH
LEVEL = {"amplitude": 1.0, "noise_sigma": 1.0}
# c/n0 of the pilot at that level, its power over the complex noise density
TRUE_CN0 = 73.1
STATUS_MASK = 0x3FF7

# channel: (satellite, first track mode, fallback, fll periods, costas periods)
COMMANDED = 0
PULLIN_AGAIN = 2
CODE_ONLY = 3
STOPS = 4
# these three reacquire and are taken out of Reacquire by a stop, a handoff and a mode
# change before any of their jobs can end; fallback 2 needs a synchronized pilot, so they
# start in NH sync
REACQUIRE_STOPPED = 5
REACQUIRE_HANDED_OFF = 9
REACQUIRE_MODE = 13
REACQUIRING = (REACQUIRE_STOPPED, REACQUIRE_HANDED_OFF, REACQUIRE_MODE)
CHANNELS = {COMMANDED: (1, 0, FALLBACK_PULLIN, 5, 10),
            PULLIN_AGAIN: (0, 0, FALLBACK_PULLIN, 40, 30),
            CODE_ONLY: (0, 1, FALLBACK_CODE_ONLY, 40, 30),
            STOPS: (0, 0, FALLBACK_STOP, 40, 30)}
for channel in REACQUIRING:
    CHANNELS[channel] = (0, 0, FALLBACK_REACQUIRE, 0, 2)
FIRST = (COMMANDED, PULLIN_AGAIN, CODE_ONLY, STOPS)

case = Case(seed=3)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = []
for _ in range(2):
    satellites.append(Signal((0x1FFF, rng.randrange(1, 0x2000)),
                             (0x1FFF, rng.randrange(1, 0x2000)), length=LENGTH,
                             short_cycle=1000, code_phase=rng.uniform(0, LENGTH),
                             doppler=rng.choice((-1, 1)) * rng.uniform(40e3, 60e3),
                             carrier_phase=rng.random(), data_index=rng.randrange(10),
                             pilot_index=rng.randrange(20),
                             symbols=[rng.choice((-1, 1)) for _ in range(40)]))
both = satellites
only_second = satellites[1:]
model = case.model.channels


def config(mode, pullin=0):
    return config_value(spacing=8, tp=1, track_mode=mode, pullin=pullin, records=0, loop=1,
                        carrier_aided=1)


# every channel runs on the aiding of its satellite, so code only holds the frequency
for channel, (satellite, mode, fallback, fll, costas) in CHANNELS.items():
    doppler = carrier_rate_word(satellites[satellite].doppler)
    case.write_channel(channel, CARRIER_AIDING, doppler, expect_error=False)
    case.write_channel(channel, AIDING_COMMIT, 0, expect_error=False)
    setup = loop_gains(SAMPLES, tp=1, pll_hz=100.0, costas_hz=50.0) + (
        (PULLIN_CONFIG, pullin_value(fll, costas, fallback=fallback, tries=2)),
        (SYNC_CONFIG, sync_value(1, margin=24, shift=4)),
        (SYNC_THRESHOLD, 1 << 16),
        # the commanded channel never loses lock, so only commands move it
        (LOCK_CONFIG, lock_value(2048, 4, 0 if channel == COMMANDED else 3)),
        (CN0_CONFIG, cn0_value(8, 4, 640)),
    )
    prepare_handoff(case, channel, satellites[satellite], SAMPLES + 500,
                    config(mode, pullin=int(channel in REACQUIRING)), status_interval=8,
                    coefficients=setup)
for channel in CHANNELS:
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
case.idle(100)


def mode_change(channel, value, signals):
    case.quiet_point(channel, signals, None, **LEVEL)
    case.write_channel(channel, CONFIG, value, expect_error=False)
    case.write_channel(channel, COMMAND, MODE_CHANGE, expect_error=False)


def check_status(signals):
    case.quiet_point(COMMANDED, signals, None, **LEVEL)
    for channel in CHANNELS:
        case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)


# every channel locks in track and makes c/n0 estimates
case.run_periods(25, both, None, **LEVEL)
check_status(both)
assert all(model[channel].state == TRACK and model[channel].lock.locked for channel in FIRST)
estimates = [model[channel].cn0.estimate / 16 for channel in FIRST]
assert all(abs(estimate - TRUE_CN0) < 3.0 for estimate in estimates), estimates
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)
case.write(IRQ_STATUS, IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE, expect_error=False)

# the reacquiring channels synchronize and lock
for _ in range(40):
    case.sync()
    if all(model[channel].state == TRACK and model[channel].lock.locked
           for channel in REACQUIRING):
        break
    case.run_periods(1, both, None, **LEVEL)
check_status(both)
assert all(model[channel].state == TRACK and model[channel].lock.locked for channel in CHANNELS)
assert all(model[channel].pilot_synced for channel in REACQUIRING)

# four periods more, so that no periodic status record meets a lock loss, which the
# record order checks at the end rely on
case.run_periods(4, both, None, **LEVEL)

# the first satellite drops out: six channels lose lock and take their fallbacks
periods = 0
while case.state(REACQUIRE_STOPPED) != REACQUIRE:
    case.run_periods(1, only_second, None, **LEVEL)
    periods += 1
    assert periods < 12
case.sync()
assert all(model[channel].state == REACQUIRE for channel in REACQUIRING)

# the three reacquiring channels requested a job each, and leave Reacquire by commands
# while the first job runs
case.quiet_point(REACQUIRE_STOPPED, only_second, None, **LEVEL)
for channel in REACQUIRING:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(engine.JOB_STATUS)
case.write_channel(REACQUIRE_STOPPED, COMMAND, STOP, expect_error=False)
doppler = carrier_rate_word(satellites[1].doppler)
case.write_channel(REACQUIRE_HANDED_OFF, CARRIER_AIDING, doppler, expect_error=False)
case.write_channel(REACQUIRE_HANDED_OFF, AIDING_COMMIT, 0, expect_error=False)
prepare_handoff(case, REACQUIRE_HANDED_OFF, satellites[1], case.signal_time + SAMPLES, config(0),
                status_interval=8)
case.write_channel(REACQUIRE_HANDED_OFF, COMMAND, HANDOFF, expect_error=False)
case.write_channel(REACQUIRE_MODE, CONFIG, config(1), expect_error=False)
case.write_channel(REACQUIRE_MODE, COMMAND, MODE_CHANGE, expect_error=False)
case.run_periods(2, only_second, None, **LEVEL)
case.read(engine.JOB_STATUS)
for channel in REACQUIRING:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
assert [model[channel].state for channel in REACQUIRING] == [IDLE, TRACK, TRACK]
assert not case.model.engine.status() & engine.STATUS_BUSY
case.run_periods(max(15 - periods - 4, 1), only_second, None, **LEVEL)
check_status(only_second)
assert model[PULLIN_AGAIN].state == PULLIN
assert model[CODE_ONLY].state == TRACK and model[CODE_ONLY].mode == 2
assert model[STOPS].state == IDLE
assert model[REACQUIRE_HANDED_OFF].state == TRACK
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)

# meanwhile the commanded channel goes through every mode
mode_change(COMMANDED, config(1), only_second)
case.run_periods(12, only_second, None, **LEVEL)
mode_change(COMMANDED, config(2), both)
case.run_periods(12, both, None, **LEVEL)
mode_change(COMMANDED, config(0, pullin=1), both)
case.run_periods(8, both, None, **LEVEL)
assert model[COMMANDED].state == PULLIN
mode_change(COMMANDED, config(0), both)
case.run_periods(15, both, None, **LEVEL)
check_status(both)
assert model[COMMANDED].state == TRACK and model[COMMANDED].lock.locked

# the pulled-in channel synchronizes again and relocks
for _ in range(140):
    if model[PULLIN_AGAIN].state == TRACK and model[PULLIN_AGAIN].lock.locked:
        break
    case.run_periods(1, both, None, **LEVEL)
assert model[PULLIN_AGAIN].state == TRACK and model[PULLIN_AGAIN].lock.locked

# nh sync left by a mode change too
mode_change(COMMANDED, config(0, pullin=1), both)
while model[COMMANDED].state != NH_SYNC:
    case.run_periods(1, both, None, **LEVEL)
case.run_periods(5, both, None, **LEVEL)
mode_change(COMMANDED, config(1), both)
case.run_periods(15, both, None, **LEVEL)
check_status(both)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)

assert model[PULLIN_AGAIN].state == TRACK and model[PULLIN_AGAIN].lock.locked
assert model[COMMANDED].state == TRACK and model[COMMANDED].mode == 1
assert model[REACQUIRE_HANDED_OFF].state == TRACK and model[REACQUIRE_HANDED_OFF].lock.locked

# the state order of each channel, and a locked record before every fallback
orders = {COMMANDED: [1, 4, 2, 4, 2, 3, 4], PULLIN_AGAIN: [1, 4, 2, 3, 4],
          CODE_ONLY: [1, 4], STOPS: [1, 4, 0]}
for channel, wanted in orders.items():
    words = [record[2][0] for record in case.expected_records(STATUS, channel)]
    states = [word & 7 for word in words]
    order = [state for k, state in enumerate(states) if k == 0 or state != states[k - 1]]
    assert order == wanted, (channel, order)
    locks = [word >> 8 & 1 for word in words]
    assert 1 in locks
assert not any(case.expected_records(PEAKS, channel) for channel in REACQUIRING)
for channel, wanted in ((REACQUIRE_STOPPED, [1, 2, 3, 4, 5, 0]),
                        (REACQUIRE_HANDED_OFF, [1, 2, 3, 4, 5, 1, 4]),
                        (REACQUIRE_MODE, [1, 2, 3, 4, 5, 4])):
    states = [record[2][0] & 7 for record in case.expected_records(STATUS, channel)]
    order = [state for k, state in enumerate(states) if k == 0 or state != states[k - 1]]
    assert order[:len(wanted)] == wanted, (channel, order)
for channel in REACQUIRING:
    words = [record[2][0] for record in case.expected_records(STATUS, channel)]
    entry = [word & 7 for word in words].index(REACQUIRE)
    assert words[entry - 1] & 0xF7 == TRACK | 1 << 4 and words[entry] & 0x1F0 == 2 << 4

# a lost lock writes no record of its own, so the fallback's record follows the last of the
# old generation
for channel in (PULLIN_AGAIN, CODE_ONLY, STOPS):
    words = [record[2][0] for record in case.expected_records(STATUS, channel)]
    fallback = [word >> 4 & 0xF for word in words].index(2)
    assert words[fallback - 1] >> 4 & 0xF == 1 and not words[fallback] >> 8 & 1
case.finish()

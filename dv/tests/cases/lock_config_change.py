from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, FALLBACK_CODE_ONLY,
                    IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE, IRQ_STATUS, LOCK_CONFIG, PULLIN_CONFIG,
                    STATUS, TRACK, Case, config_value, hand_off, lock_value, loop_gains,
                    pullin_value)
from dgnmodel.signal import Signal, carrier_rate_word, handoff

LENGTH = 1023
SAMPLES = 4 * LENGTH
LEVEL = {"amplitude": 1.0, "noise_sigma": 1.0}
CHANNEL = 10
STATUS_MASK = 0x3FF7
THRESHOLD = 1024
TIGHT = 4000

case = Case(seed=47)
rng = case.rng
channel = case.model.channels[CHANNEL]
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                   length=LENGTH, short_cycle=1000, code_phase=rng.uniform(0, LENGTH),
                   doppler=rng.uniform(-2000, 2000), carrier_phase=rng.random(),
                   data_index=rng.randrange(10), pilot_index=rng.randrange(20))

# lock and its loss both turned off at first, with a status record from every job
case.write_channel(CHANNEL, CARRIER_AIDING, carrier_rate_word(satellite.doppler),
                   expect_error=False)
case.write_channel(CHANNEL, AIDING_COMMIT, 0, expect_error=False)
setup = loop_gains(SAMPLES, tp=1, pll_hz=40.0) + (
    (PULLIN_CONFIG, pullin_value(0, 0, fallback=FALLBACK_CODE_ONLY)),
    (LOCK_CONFIG, lock_value(THRESHOLD, 0, 0)),
)


def misalignment(start):
    phase = float(satellite.carrier_phase(start.arm_sample)) % 1
    return min(phase, 1 - phase)


# the epoch whose carrier phase is closest to the NCO's start phase, so the loop starts
# in lock
earliest = min((handoff(satellite, SAMPLES + 500 + k * SAMPLES) for k in range(16)),
               key=misalignment).arm_sample
hand_off(case, CHANNEL, satellite, earliest,
         config_value(tp=1, records=0, loop=1, carrier_aided=1), status_interval=1,
         coefficients=setup)


def rewrite(hits, misses, threshold=THRESHOLD):
    case.write_channel(CHANNEL, LOCK_CONFIG, lock_value(threshold, hits, misses),
                       expect_error=False)
    case.read_channel(CHANNEL, LOCK_CONFIG)


def last_status():
    case.sync()
    return case.expected_records(STATUS, CHANNEL)[-1][2][0]


# The hit run passes 63 with lock turned off. A count of 40 then locks at the next hit,
# because the run already holds more.
for _ in range(200):
    case.quiet_point(CHANNEL, [satellite], None, **LEVEL)
    case.sync()
    if channel.lock.hits >= 63:
        break
assert channel.lock.hits >= 63 and not channel.lock.locked
rewrite(40, 0)
for _ in range(20):
    case.run_periods(1, [satellite], None, **LEVEL)
    case.sync()
    if channel.lock.locked:
        break
assert channel.lock.locked and last_status() >> 8 & 1
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE)
case.write(IRQ_STATUS, IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE, expect_error=False)

# On noise alone with loss turned off and a tight threshold the miss run grows. A count
# below it then drops the lock at the next miss, and the code-only fallback follows.
case.quiet_point(CHANNEL, [satellite], None, **LEVEL)
rewrite(40, 0, TIGHT)
for _ in range(200):
    case.quiet_point(CHANNEL, [], None, **LEVEL)
    case.sync()
    if channel.lock.misses >= 12:
        break
assert channel.lock.misses >= 12 and channel.lock.locked
generation = channel.generation
rewrite(40, 5, TIGHT)
for _ in range(40):
    case.run_periods(1, [], None, **LEVEL)
    case.sync()
    if not channel.lock.locked:
        break
assert not channel.lock.locked and channel.generation == (generation + 1) & 0xF
assert last_status() & 0x1F7 == TRACK | channel.generation << 4
case.run_periods(4, [], None, **LEVEL)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.finish()

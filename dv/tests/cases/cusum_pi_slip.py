import math

from common import (CHANNEL_STATUS, CORRELATION, CUSUM_DRIFT, CUSUM_THRESHOLD, SAMPLE_RATE,
                    STATUS, Case, config_value, hand_off, loop_gains, signed32)
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
CHANNEL = 7
TP = 2
STEP_HZ = 300.0
LEVEL = {"amplitude": 2.0, "noise_sigma": 1.0}
STATUS_MASK = 0x3FF7
QUARTER = 1 << 22
DRIFT = 1 << 20
THRESHOLD = 3 << 21

case = Case(seed=31)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
parameters = dict(length=LENGTH, short_cycle=1000, data_index=rng.randrange(10),
                  pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(40)])
states = ((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)))
doppler = rng.choice((-1, 1)) * rng.uniform(40e3, 60e3)
before = Signal(*states, code_phase=rng.uniform(0, LENGTH), doppler=doppler,
                carrier_phase=rng.random(), **parameters)

setup = loop_gains(SAMPLES, tp=TP, pll_hz=200.0) + (
    (CUSUM_DRIFT, DRIFT),
    (CUSUM_THRESHOLD, THRESHOLD),
)
config = config_value(spacing=8, tp=TP, track_mode=1, records=1, loop=1, carrier_aided=1)
start = hand_off(case, CHANNEL, before, SAMPLES + 500, config, status_interval=10,
                 coefficients=setup)
case.idle(100)
channel = case.model.channels[CHANNEL]

# every cusum step of the channel, as (ep, dd, toggled)
steps = []
cusum_step = channel.cusum.step


def spy(ep, data_i, data_q, drift, threshold):
    result = cusum_step(ep, data_i, data_q, drift, threshold)
    steps.append((ep, result[2], result[3]))
    return result


channel.cusum.step = spy

# settle in track on the pilot and the data
case.run_to(start.arm_sample + 40 * SAMPLES, [before], None, **LEVEL)
case.quiet_point(CHANNEL, [before], None, **LEVEL)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
settled = len(steps)
assert settled >= 15 and not any(toggled for _, _, toggled in steps)
assert all(abs(dd) < QUARTER // 2 for _, dd, _ in steps[-5:])

# the doppler steps with the carrier and code phases continuous
moment = case.signal_time / SAMPLE_RATE
after = Signal(*states, doppler=doppler + STEP_HZ,
               code_phase=before.code_phase0 - STEP_HZ * moment / 115,
               carrier_phase=before.carrier_phase0 - STEP_HZ * moment, **parameters)
assert abs(after.code_phase(case.signal_time) - before.code_phase(case.signal_time)) < 1e-6
case.run_periods(120, [after], None, **LEVEL)
case.quiet_point(CHANNEL, [after], None, **LEVEL)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)

# the pilot error passes a quarter cycle but stays well short of half a cycle, so the pilot
# loop keeps its cycle, while the data error slips by half a cycle twice, out and back, and
# the cusum takes both back
slip = steps[settled:]
pilot = [abs(ep) for ep, _, _ in slip]
toggles = [k for k, (_, _, toggled) in enumerate(slip) if toggled]
assert QUARTER < max(pilot) < 3 * QUARTER // 2, max(pilot)
assert len(toggles) == 2 and channel.cusum.h == 0, toggles
assert all(abs(dd) < QUARTER // 2 for _, dd, _ in slip[toggles[0]:toggles[1] + 1])
assert all(abs(ep) < QUARTER // 4 for ep, _, _ in slip[-10:])
assert all(abs(dd) < QUARTER // 2 for _, dd, _ in slip[-10:])

# the records show the same: the pilot prompt back on the i axis, the data with it
correlation = case.expected_records(CORRELATION, CHANNEL)
for record in correlation[-5:]:
    words = [signed32(word) for word in record[2]]
    ppi, ppq, dpi, dpq = words[4], words[5], words[10], words[11]
    assert abs(math.atan2(ppq, ppi)) < 0.1 * math.pi, record
    assert abs(dpq) < abs(dpi) / 3, record
states_seen = {record[2][0] & 7 for record in case.expected_records(STATUS, CHANNEL)}
assert states_seen == {1, 4}
case.finish()

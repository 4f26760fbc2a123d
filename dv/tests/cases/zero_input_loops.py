from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, CN0_CONFIG, CUSUM_DRIFT,
                    CUSUM_THRESHOLD, FALLBACK_CODE_ONLY, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE,
                    IRQ_STATUS, LOCK_CONFIG, PULLIN, PULLIN_CONFIG, STATUS, TRACK, Case,
                    cn0_value, config_value, hand_off, lock_value, loop_gains, pullin_value)
from dgnmodel.signal import Signal, carrier_rate_word

LENGTH = 400
SHORT_CYCLE = 390
SAMPLES = 4 * LENGTH
CN0 = 50.0
STATUS_MASK = 0x3FF7

case = Case(seed=59)
rng = case.rng
model = case.model
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)

# one channel in each TRACK_MODE and one in pull-in, on one code phase
phase = rng.uniform(0, LENGTH)
modes = {0: 0, 5: 1, 9: 2}
channels = list(modes) + [14]
satellites = {channel: Signal((0x1FFF, rng.randrange(1, 0x2000)),
                              (0x1FFF, rng.randrange(1, 0x2000)), length=LENGTH,
                              short_cycle=SHORT_CYCLE, code_phase=phase,
                              doppler=rng.uniform(-500, 500), carrier_phase=rng.random(),
                              data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                              symbols=[rng.choice((-1, 1)) for _ in range(40)])
              for channel in channels}
signals = list(satellites.values())
setup = loop_gains(SAMPLES, tp=1, pll_hz=30.0, costas_hz=40.0, fll_gain=0.1) + (
    (CUSUM_DRIFT, 1 << 18),
    (CUSUM_THRESHOLD, 1 << 22),
    (LOCK_CONFIG, lock_value(1024, 3, 3)),
    (CN0_CONFIG, cn0_value(2, 4, 400)),
    (PULLIN_CONFIG, pullin_value(12, 200, fallback=FALLBACK_CODE_ONLY)),
)
for channel, satellite in satellites.items():
    case.write_channel(channel, CARRIER_AIDING, carrier_rate_word(satellite.doppler),
                       expect_error=False)
    case.write_channel(channel, AIDING_COMMIT, 0, expect_error=False)
    if channel in modes:
        config = config_value(tp=1, track_mode=modes[channel], records=1, loop=1,
                              carrier_aided=1, carrier_order3=1, code_order2=1)
    else:
        config = config_value(tp=1, pullin=1, records=0, loop=1, carrier_aided=1)
    hand_off(case, channel, satellite, SAMPLES + 300, config, status_interval=1,
             coefficients=setup)


def zeros(count):
    case.samples([0] * count, [0] * count)
    case.signal_time += count


# Sums of zero give the discriminators their zero-input values (the carrier CORDIC runs
# on x = y = 0, the code divide on a zero denominator), a phase-lock hit on a = b = 0 and
# a C/N0 estimate of 0. The FLL period count ends inside the stretch.
case.run_periods(6, signals, CN0)
zeros(10 * SAMPLES)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)
for channel in channels:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.run_periods(8, signals, CN0)
zeros(3 * SAMPLES + SAMPLES // 3)
case.run_periods(4, signals, CN0)
for channel in channels:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)

case.sync()
assert all(case.state(channel) == TRACK for channel in modes)
assert case.state(14) == PULLIN and model.channels[14].pullin_jobs > 12
assert len(case.expected_records(STATUS)) > 4 * 30
case.finish()

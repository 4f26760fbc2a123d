from common import (AIDING_COMMIT, CARRIER_AIDING, CARRIER_COEF0, CARRIER_COEF1, CARRIER_COEF2,
                    CHANNEL_STATUS, CODE_COEF0, CODE_COEF1, CUSUM_DRIFT, CUSUM_THRESHOLD,
                    FLL_COEF, PULLIN, PULLIN_COEF0, PULLIN_COEF1, PULLIN_CONFIG, STATUS, TRACK,
                    Case, config_value, hand_off, loop_gains, pullin_value)
from dgnmodel.signal import Signal, carrier_rate_word

LENGTH = 600
SHORT_CYCLE = 590
SAMPLES = 4 * LENGTH
CN0 = 55.0
STATUS_MASK = 0x3FF7
TRACKING = 3
PULLING = 11
ROUNDS = 24

case = Case(seed=53)
rng = case.rng
model = case.model
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)

# one code phase, so both channels dump on the same sample
phase = rng.uniform(0, LENGTH)
satellites = {channel: Signal((0x1FFF, rng.randrange(1, 0x2000)),
                              (0x1FFF, rng.randrange(1, 0x2000)), length=LENGTH,
                              short_cycle=SHORT_CYCLE, code_phase=phase,
                              doppler=rng.uniform(-500, 500), carrier_phase=rng.random(),
                              data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                              symbols=[rng.choice((-1, 1)) for _ in range(40)])
              for channel in (TRACKING, PULLING)}
signals = list(satellites.values())
gains = dict(loop_gains(SAMPLES, tp=1, pll_hz=30.0, costas_hz=40.0, fll_gain=0.1))
gains.update({CARRIER_COEF2: 1 << 10, CODE_COEF1: 1 << 16, CUSUM_DRIFT: 1 << 18,
              CUSUM_THRESHOLD: 1 << 22})

# the tracking channel in TRACK_MODE 1 with a third-order carrier and a second-order code
# filter, the other held in pull-in, both with a status record from every job
configs = {TRACKING: config_value(tp=1, track_mode=1, records=0, loop=1, carrier_aided=1,
                                  carrier_order3=1, code_order2=1),
           PULLING: config_value(tp=1, pullin=1, records=0, loop=1)}
for channel, satellite in satellites.items():
    case.write_channel(channel, CARRIER_AIDING, carrier_rate_word(satellite.doppler),
                       expect_error=False)
    case.write_channel(channel, AIDING_COMMIT, 0, expect_error=False)
setup = tuple(gains.items()) + ((PULLIN_CONFIG, pullin_value(2 * ROUNDS, 4 * ROUNDS)),)
starts = [hand_off(case, channel, satellites[channel], SAMPLES + 300, configs[channel],
                   status_interval=1, coefficients=setup) for channel in satellites]
assert starts[0].arm_sample == starts[1].arm_sample
case.run_periods(3, signals, CN0)

# every coefficient rewritten at quiet points, within half and twice its start value
for index in range(ROUNDS):
    case.quiet_point(TRACKING, signals, CN0)
    for channel in satellites:
        for register in rng.sample(sorted(gains), 4):
            value = int(gains[register] * rng.uniform(0.5, 2.0))
            case.write_channel(channel, register, value, expect_error=False)
            case.read_channel(channel, register)
    case.run_periods(rng.randint(1, 3), signals, CN0)

for channel in satellites:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.state(TRACKING) == TRACK and case.state(PULLING) == PULLIN
rates = {record[2][1] for record in case.expected_records(STATUS, PULLING)}
assert len(rates) > ROUNDS
case.finish()

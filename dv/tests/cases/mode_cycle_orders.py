from common import (AIDING_COMMIT, CARRIER_AIDING, CARRIER_COEF2, CHANNEL_STATUS, CN0_CONFIG,
                    CODE_COEF1, CONFIG, CORRELATION, CUSUM_DRIFT, CUSUM_THRESHOLD,
                    FALLBACK_PULLIN, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE, IRQ_STATUS, LOCK_CONFIG,
                    MODE_CHANGE, NH_SYNC, PULLIN, PULLIN_CONFIG, STATUS, SYMBOL, SYNC_CONFIG,
                    SYNC_THRESHOLD, TRACK, Case, cn0_value, command, config_value, hand_off,
                    lock_value, loop_gains, pullin_value, sync_value)
from dgnmodel.signal import Signal, carrier_rate_word

LENGTH = 1023
SAMPLES = 4 * LENGTH
LEVEL = {"amplitude": 1.0, "noise_sigma": 1.0}
STATUS_MASK = 0x3FF7
CHANNEL = 6
COMMAND_LINES = 120

case = Case(seed=11)
rng = case.rng
model = case.model.channels[CHANNEL]
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                   length=LENGTH, short_cycle=1000, code_phase=rng.uniform(0, LENGTH),
                   doppler=rng.uniform(-3000, 3000), doppler_rate=rng.uniform(-20, 20),
                   carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20),
                   symbols=[rng.choice((-1, 1)) for _ in range(80)])


def config(mode, tp, pullin=0):
    return config_value(spacing=8, tp=tp, track_mode=mode, pullin=pullin, records=1, loop=1,
                        carrier_aided=1, carrier_order3=1, code_order2=1, symbols=1)


# third-order carrier and second-order code filters in every mode, a status record from
# every loop job, and the aiding at the signal's starting Doppler
case.write_channel(CHANNEL, CARRIER_AIDING, carrier_rate_word(satellite.doppler),
                   expect_error=False)
case.write_channel(CHANNEL, AIDING_COMMIT, 0, expect_error=False)
setup = loop_gains(SAMPLES, tp=1, pll_hz=60.0, costas_hz=50.0, dll_hz=3.0) + (
    (CARRIER_COEF2, 1 << 12),
    (CODE_COEF1, 1 << 18),
    (CUSUM_DRIFT, 1 << 18),
    (CUSUM_THRESHOLD, 1 << 22),
    (PULLIN_CONFIG, pullin_value(3, 5, fallback=FALLBACK_PULLIN)),
    (SYNC_CONFIG, sync_value(1, margin=24, shift=4)),
    (SYNC_THRESHOLD, 1 << 16),
    (LOCK_CONFIG, lock_value(2048, 4, 0)),
    (CN0_CONFIG, cn0_value(8, 4, 640)),
)
hand_off(case, CHANNEL, satellite, SAMPLES + 500, config(0, 1), status_interval=1,
         coefficients=setup)
case.run_periods(20, [satellite], None, **LEVEL)


def mode_change(value, periods):
    """A mode change written at a quiet point with the samples held, so it lands inside
    the period, then `periods` periods in the new mode."""
    case.quiet_point(CHANNEL, [satellite], None, **LEVEL)
    case.write_channel(CHANNEL, CONFIG, value, expect_error=False)
    case.idle(20)
    command(case, CHANNEL, MODE_CHANGE, outcome=True)
    case.idle(COMMAND_LINES)
    case.run_periods(periods, [satellite], None, **LEVEL)
    case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)


# every mode after every other, at predetection intervals of 1, 2, 5 and 10 periods
mode_change(config(1, 2), 24)
mode_change(config(2, 5), 30)
mode_change(config(1, 10), 40)
mode_change(config(0, 5), 30)
mode_change(config(2, 1), 12)
mode_change(config(0, 2), 20)

# pull-in from the current rates, FLL to Costas to NH sync, then Track in mode 1
first = len(case.expected)
mode_change(config(1, 1, pullin=1), 4)
assert case.state(CHANNEL) == PULLIN
for _ in range(120):
    if case.state(CHANNEL) == TRACK:
        break
    case.run_periods(1, [satellite], None, **LEVEL)
case.run_periods(12, [satellite], None, **LEVEL)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)

states = [record[2][0] & 7 for record in case.expected_records(STATUS, CHANNEL)]
order = [state for k, state in enumerate(states) if k == 0 or state != states[k - 1]]
assert order == [1, 4, 2, 3, 4], order
after = [record[2][0] & 7 for record in case.expected[first:]
         if record[0] == STATUS and record[1] == CHANNEL]
assert after.count(PULLIN) >= 8 and NH_SYNC in after and model.mode == 1
assert case.state(CHANNEL) == TRACK and model.lock.locked
assert case.expected_count(SYMBOL, CHANNEL) >= 10
assert case.expected_count(CORRELATION, CHANNEL) >= 60
case.finish()

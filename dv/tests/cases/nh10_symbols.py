from common import (CHANNEL_STATUS, CORRELATION, NH_SYNC, PULLIN_CONFIG, STATUS, SYMBOL,
                    SYNC_CONFIG, SYNC_THRESHOLD, TRACK, Case, config_value, hand_off, loop_gains,
                    pullin_value, signed32, sync_value)
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
CHANNEL = 12
WINDOWS = 2
TRACK_PERIODS = 100
LEVEL = {"amplitude": 2.0, "noise_sigma": 1.0}
STATUS_MASK = 0x3FF7

case = Case(seed=10)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# the symbol changes at every boundary but one in seven
symbols = [1]
while len(symbols) < 40:
    symbols.append(symbols[-1] if len(symbols) % 7 == 6 else -symbols[-1])
satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                   length=LENGTH, short_cycle=1000, code_phase=rng.uniform(0, LENGTH),
                   doppler=rng.choice((-1, 1)) * rng.uniform(40e3, 60e3),
                   carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=symbols)
signals = [satellite]

setup = loop_gains(SAMPLES, tp=10, costas_hz=50.0) + (
    (PULLIN_CONFIG, pullin_value(5, 40, tries=2)),
    (SYNC_CONFIG, sync_value(WINDOWS, margin=32, shift=4)),
    (SYNC_THRESHOLD, 1 << 16),
)
config = config_value(spacing=8, tp=10, pullin=1, records=1, loop=1, carrier_aided=1,
                      symbols=1)
start = hand_off(case, CHANNEL, satellite, SAMPLES + 500, config, status_interval=25,
                 coefficients=setup, doppler_error=-12.0)
case.idle(100)
channel = case.model.channels[CHANNEL]


def signal_period(word0):
    epoch = (word0 >> 16) * SAMPLES + (word0 & 0xFFFF)
    return int(satellite.code_phase(epoch - SAMPLES // 2) // LENGTH)


# nh sync over windows that mostly hold a symbol change
while case.state(CHANNEL) != NH_SYNC:
    case.run_periods(1, signals, None, **LEVEL)
first = signal_period(case.expected_records(STATUS, CHANNEL)[-1][2][0]) + 1
last = first + (WINDOWS + 1) * 10
indices = range((first + satellite.data_index) // 10, (last + satellite.data_index) // 10 + 1)
changes = sum(symbols[k] != symbols[k - 1] for k in indices if k)
assert 3 * changes >= 2 * len(indices), (changes, len(indices))
case.run_periods((WINDOWS + 1) * 10 + 3, signals, None, **LEVEL)
assert channel.data_synced
case.quiet_point(CHANNEL, signals, None, **LEVEL)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)

# track with a soft symbol per data symbol
while case.state(CHANNEL) != TRACK:
    case.run_periods(1, signals, None, **LEVEL)
case.run_periods(TRACK_PERIODS, signals, None, **LEVEL)
case.quiet_point(CHANNEL, signals, None, **LEVEL)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)

soft = case.expected_records(SYMBOL, CHANNEL)
correlation = {record[2][0] >> 16: record for record in case.expected_records(CORRELATION, CHANNEL)}
assert len(soft) >= TRACK_PERIODS // 10 - 1
assert [record[2][0] & 0xFFFF for record in soft] == list(range(len(soft)))
for record in soft:
    period_field = record[2][0] >> 16
    # with TP 10 every interval is a symbol, so the correlation record gives the epoch
    interval = correlation[period_field]
    period = signal_period(interval[2][0])
    assert (period + satellite.data_index) % 10 == 9
    assert interval[2][1] >> 16 & 0x1F == 9
    truth = symbols[(period + satellite.data_index) // 10 % len(symbols)]
    value = signed32(record[2][1])
    assert value * truth > 0, (record, truth)
case.finish()

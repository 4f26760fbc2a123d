from common import (CHANNEL_STATUS, IRQ_STATUS, IRQ_TIC_LATCHED, IRQ_TIC_OVERRUN, OBSERVABLES,
                    PULLIN, PULLIN_CONFIG, STATUS, Case, config_value, hand_off, loop_gains,
                    pullin_value)
from dgnmodel.signal import Signal

LENGTH = 128
SAMPLES = 4 * LENGTH
CN0 = 55.0
CHANNELS = (7, 8, 15)
STATUS_MASK = 0x3FF7

case = Case(seed=37)
rng = case.rng
model = case.model
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=120)
satellites = {channel: Signal((0x1FFF, rng.randrange(1, 0x2000)),
                              (0x1FFF, rng.randrange(1, 0x2000)), length=LENGTH,
                              short_cycle=120, code_phase=rng.uniform(0, LENGTH),
                              doppler=rng.uniform(-2000, 2000), carrier_phase=rng.random(),
                              data_index=rng.randrange(10), pilot_index=rng.randrange(20))
              for channel in CHANNELS}
signals = list(satellites.values())

# the lane-end channels stay in pull-in, with a status record from every FLL and Costas job
setup = loop_gains(SAMPLES, tp=1, fll_gain=0.1, costas_hz=50.0) + (
    (PULLIN_CONFIG, pullin_value(150, 150)),)
config = config_value(tp=1, pullin=1, records=1, loop=1)
for channel in CHANNELS:
    hand_off(case, channel, satellites[channel], SAMPLES + 200, config, status_interval=1,
             coefficients=setup)
case.run_periods(6, signals, CN0)


def next_half(channel):
    """Index of the sample on which a channel in pull-in makes its half dump."""
    case.sync()
    lane = model.channels[channel].lane
    half = lane.code.length // 2
    if lane.chip >= half:
        return None
    need = (half - lane.chip) * (1 << 32) - lane.fraction
    ahead = -(-need // lane.code_rate)
    return len(case.fed_lines) - len(model.front.held_i) + ahead - 1


# TICs on, before and after the half-dump and epoch samples of each channel, one a period
schedule = [(channel, kind, offset) for kind in ("half", "epoch") for offset in (0, -1, 1)
            for channel in CHANNELS]
for channel, kind, offset in schedule:
    # start just after the channel's epoch, so its half dump and next epoch lie ahead
    case.run_periods(1, signals, CN0)
    case.run_to(case.line_of(case.next_epoch(channel)) + 30, signals, CN0)
    target = next_half(channel) if kind == "half" else case.next_epoch(channel)
    first = len(case.expected)
    case.tic_on(target + offset, signals, CN0)
    case.run_to(case.line + SAMPLES // 4, signals, CN0)
    case.sync()
    observed = [record[1] for record in case.expected[first:] if record[0] == OBSERVABLES]
    assert observed == list(CHANNELS), (channel, kind, offset, observed)

case.read(IRQ_STATUS, mask=IRQ_TIC_LATCHED | IRQ_TIC_OVERRUN)
for channel in CHANNELS:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
    assert case.state(channel) == PULLIN
assert case.expected_count(OBSERVABLES) == 3 * len(schedule)
assert case.expected_count(STATUS) >= 3 * len(schedule)
case.finish()

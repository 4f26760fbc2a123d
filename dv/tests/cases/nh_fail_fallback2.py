from common import (CHANNEL_STATUS, FALLBACK_REACQUIRE, HOST, IRQ_STATUS, NH_SYNC, PEAKS, PULLIN,
                    PULLIN_CONFIG, REACQ_CONFIG, REACQ_THRESHOLD, REACQUIRE, STATUS,
                    SYNC_CONFIG, SYNC_THRESHOLD, Case, config_value, hand_off, loop_gains,
                    pullin_value, reacq_value, sync_value)
from dgnmodel import engine
from dgnmodel.signal import Signal

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 48.0
CHANNEL = 9
STATUS_MASK = 0x3FF7
EVENTS = 1 << 2 | 1 << 5 | 1 << 8 | 1 << 9 | 1 << 13

case = Case(seed=31)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=290)
satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                   length=LENGTH, short_cycle=290, code_phase=rng.uniform(0, LENGTH),
                   doppler=rng.uniform(-800, 800), carrier_phase=rng.random(),
                   data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                   symbols=[rng.choice((-1, 1)) for _ in range(80)])
signals = [satellite]
model = case.model.channels[CHANNEL]

# the engine would take any request at once
case.write(REACQ_CONFIG, reacq_value(2, 1, 2), expect_error=False)
case.write(REACQ_THRESHOLD, 1, expect_error=False)

# no energy reaches the threshold, so each component fails its one try
setup = loop_gains(SAMPLES, tp=1, costas_hz=50.0) + (
    (PULLIN_CONFIG, pullin_value(2, 3, fallback=FALLBACK_REACQUIRE, tries=1)),
    (SYNC_CONFIG, sync_value(1, margin=16, shift=4)),
    (SYNC_THRESHOLD, 0xFFFF_FFFF),
)
config = config_value(spacing=8, tp=1, pullin=1, records=1, loop=1, carrier_aided=1)
hand_off(case, CHANNEL, satellite, SAMPLES + 200, config, status_interval=4,
         coefficients=setup)

# two rounds of pull-in and a failed NH sync, each ending in pull-in again
for round_index in range(2):
    for _ in range(60):
        case.run_periods(1, signals, CN0)
        if case.state(CHANNEL) == NH_SYNC:
            break
    assert case.state(CHANNEL) == NH_SYNC
    case.quiet_point(CHANNEL, signals, CN0)
    case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
    generation = model.generation
    for _ in range(40):
        case.run_periods(1, signals, CN0)
        if model.generation != generation:
            break
    assert case.state(CHANNEL) == PULLIN, case.state(CHANNEL)
    case.quiet_point(CHANNEL, signals, CN0)
    case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
    case.read(engine.JOB_STATUS)

case.run_periods(3, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read(IRQ_STATUS, mask=EVENTS)
case.read(engine.JOB_STATUS)

states = [record[2][0] & 7 for record in case.expected_records(STATUS, CHANNEL)]
transitions = [state for index, state in enumerate(states)
               if index == 0 or state != states[index - 1]]
assert transitions[:6] == [1, PULLIN, NH_SYNC, PULLIN, NH_SYNC, PULLIN], transitions
assert REACQUIRE not in states
assert not case.expected_records(PEAKS, CHANNEL) and not case.expected_records(PEAKS, HOST)
case.finish()

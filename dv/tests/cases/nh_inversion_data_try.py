from common import (CHANNEL_STATUS, COMMAND, HANDOFF, NH_SYNC, OBSERVABLES, PULLIN_CONFIG,
                    SYNC_CONFIG, SYNC_THRESHOLD, TRACK, Case, config_value, loop_gains,
                    prepare_handoff, pullin_value, sync_value)
from dgnmodel.signal import Signal, handoff

LENGTH = 128
SAMPLES = 4 * LENGTH
CN0 = 70.0
CHANNELS = range(4)
INVERTED = 1
WINDOWS = 1
# the pilot decides at k = 7, inside the data's first try of k = 0 to 9
DATA_CODE = (0b00011, 5)
PILOT_CODE = (0b0001, 4)
# the lane's wipe at phase 0 is at 26.6 degrees, so a pilot at this carrier phase is locked
LOCKED_PHASE = 0.074
STATUS_MASK = 0x3FF7

case = Case(seed=5)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=LENGTH - 2, sec_data=DATA_CODE[0],
                 sec_data_length=DATA_CODE[1], sec_pilot=PILOT_CODE[0],
                 sec_pilot_length=PILOT_CODE[1])
satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                   length=LENGTH, short_cycle=LENGTH - 2, code_phase=rng.uniform(0, LENGTH),
                   doppler=2500.0, carrier_phase=rng.random(), data_secondary=DATA_CODE,
                   pilot_secondary=PILOT_CODE, data_index=rng.randrange(DATA_CODE[1]),
                   pilot_index=rng.randrange(PILOT_CODE[1]),
                   symbols=[rng.choice((-1, 1)) for _ in range(400)])
models = case.model.channels

# A period is too short for the Costas loop to turn the carrier, so every channel arms where
# the carrier already sits on the pilot's axis, and one of them half a cycle from it, which
# gets its pilot accepted inverted.
config = config_value(tp=1, pullin=1, records=0, loop=1, carrier_aided=1)
setup = loop_gains(SAMPLES, tp=1, costas_hz=20.0) + (
    (PULLIN_CONFIG, pullin_value(0, 4)),
    (SYNC_CONFIG, sync_value(WINDOWS, margin=24, shift=0)),
    (SYNC_THRESHOLD, 1 << 12),
)
earliest = 20 * SAMPLES
for channel in CHANNELS:
    target = LOCKED_PHASE + (0.5 if channel == INVERTED else 0.0)
    for _ in range(400):
        start = handoff(satellite, earliest)
        phase = float(satellite.carrier_phase(start.arm_sample))
        if abs((phase - target + 0.5) % 1 - 0.5) < 0.02:
            break
        earliest = start.arm_sample + SAMPLES
    prepare_handoff(case, channel, satellite, start.arm_sample, config, status_interval=0,
                    coefficients=setup)
    earliest = start.arm_sample + SAMPLES
for channel in CHANNELS:
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
case.idle(300)

# note where each data search stands when its pilot is accepted
found = {}
for _ in range(1500):
    case.run_periods(1, [satellite], CN0)
    case.sync()
    for channel in CHANNELS:
        model = models[channel]
        if model.state == NH_SYNC and model.pilot_synced and channel not in found:
            data = model.components[1]
            found[channel] = (model.inverted, data.accepted, data.search.tries, data.search.k)
    if all(models[channel].state == TRACK for channel in CHANNELS):
        break
assert all(models[channel].state == TRACK for channel in CHANNELS)
assert found[INVERTED] == (True, False, 0, 8), found
case.run_periods(3, [satellite], CN0)
for channel in CHANNELS:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)

# observables show every channel on the signal's data index
case.quiet_point(0, [satellite], CN0)
index = len(case.fed_lines) + 40
case.tic_on(index, [satellite], CN0)
case.run_periods(2, [satellite], CN0)
case.sync()
truth = (int(satellite.code_phase(index) // LENGTH) + satellite.data_index) % DATA_CODE[1]
records = case.expected_records(OBSERVABLES)
assert [record[1] for record in records] == list(CHANNELS)
assert all(record[2][1] >> 16 & 0x1F == truth for record in records), (truth, records)
case.finish()

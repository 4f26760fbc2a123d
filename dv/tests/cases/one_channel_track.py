from common import (ARM_TIME, CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CODE_COEF0,
                    COMMAND, CONFIG, CORRELATION, HANDOFF, IRQ_STATE_CHANGE, IRQ_STATUS,
                    OBSERVABLES, STATUS, STATUS_INTERVAL, Case, config_value)
from dgnmodel.signal import Signal, handoff

LENGTH = 1023
SAMPLES = 4 * LENGTH
PERIODS = 44
TP = 2

# loop gains for a 0.2 ms interval: carrier about 60 Hz, code about 4 Hz
CARRIER_C0 = 1_600_000
CARRIER_C1 = 9_000
CODE_K0 = 50_000_000

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=rng.uniform(0, LENGTH), doppler=rng.uniform(-4000, 4000),
                   doppler_rate=rng.uniform(-50, 50), carrier_phase=rng.random(),
                   data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                   symbols=[rng.choice((-1, 1)) for _ in range(8)])

# start on the first epoch after one full period, well after the handoff lands
start = handoff(satellite, SAMPLES + 500)
channel = 0
for address, data in start.writes(channel):
    case.write(address, data, expect_error=False)
case.write_channel(channel, CONFIG, config_value(spacing=8, tp=TP, records=1, loop=1,
                                                 carrier_aided=1), expect_error=False)
case.write_channel(channel, STATUS_INTERVAL, 5)
case.write_channel(channel, CARRIER_COEF0, CARRIER_C0)
case.write_channel(channel, CARRIER_COEF1, CARRIER_C1)
case.write_channel(channel, CODE_COEF0, CODE_K0)
case.idle(400)
case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
case.read_channel(channel, ARM_TIME)
case.idle(100)

# observables on three tics, each well inside a period
case.signal(start.arm_sample + 3 * SAMPLES + 1700, [satellite], 40.0)
for _ in range(3):
    case.tic()
    case.signal(11 * SAMPLES + 333, [satellite], 40.0)
case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)
case.read(IRQ_STATUS, mask=IRQ_STATE_CHANGE)
case.signal((start.arm_sample + PERIODS * SAMPLES) - case.signal_time, [satellite], 40.0)

assert case.expected_count(CORRELATION) >= 20
assert case.expected_count(OBSERVABLES) == 3
assert case.expected_count(STATUS) >= 6
case.finish()

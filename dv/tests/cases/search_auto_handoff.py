from common import (AUTO_HANDOFF, CHANNEL_STATUS, CN0_CONFIG, CONFIG, HOST, INIT_CARRIER_RATE,
                    INIT_CODE_PHASE, INIT_CODE_RATE, INIT_DATA_STATES, INIT_PILOT_STATES,
                    INIT_SECONDARY, ARM_TIME, IRQ_SEARCH_DONE, IRQ_STATE_CHANGE, IRQ_STATUS,
                    LOCK_CONFIG, NH_SYNC, PEAKS, PULLIN, PULLIN_CONFIG, STATUS, SYNC_CONFIG,
                    SYNC_THRESHOLD, TRACK, Case, bin_rate, cn0_value, config_value, lock_value,
                    loop_gains, peak_handoff, pullin_value, sync_value)
from dgnmodel import engine
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 68.0
CHANNEL = 9
STATUS_MASK = 0x3FF7
SEARCH_BITS = IRQ_SEARCH_DONE | 1 << 12 | 1 << 13

case = Case(seed=4)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# the signal sits 40 Hz above the first bin and in its upper sixteen blocks, so the job
# stops after its second group
REFERENCE = 2
DOPPLER = -960.0
BINS = dict(first_bin=-1000, bin_count=5, bin_step=500)
TERMS = 2
THRESHOLD = 4_000_000
start = rng.uniform(18 * 64, 30 * 64)
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=engine.code_phase_for(start, DOPPLER, LENGTH, REFERENCE * SAMPLES),
                   doppler=DOPPLER, carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(40)])
signals = [satellite]

# the channel's own settings; START_PULLIN stays clear, which the handoff overrides
setup = loop_gains(SAMPLES, tp=1, fll_gain=0.1, costas_hz=200.0, pll_hz=100.0) + (
    (PULLIN_CONFIG, pullin_value(4, 40, tries=2)),
    (SYNC_CONFIG, sync_value(1, margin=24, shift=4)),
    (SYNC_THRESHOLD, 1 << 12),
    (LOCK_CONFIG, lock_value(2048, 4, 0)),
    (CN0_CONFIG, cn0_value(8, 4, 640)),
)
for offset, value in setup:
    case.write_channel(CHANNEL, offset, value, expect_error=False)
case.write_channel(CHANNEL, CONFIG, config_value(spacing=8, tp=1, records=0, loop=1,
                                                 carrier_aided=1), expect_error=False)
case.write_channel(CHANNEL, INIT_SECONDARY, 0x0307, expect_error=False)
case.write_channel(CHANNEL, INIT_CODE_PHASE, 0x1234_5678, expect_error=False)

case.signal(SAMPLES + SAMPLES // 2, signals, CN0)
for address, data in engine.job_writes(**BINS, first_block=0, block_count=32, replays=16,
                                       terms=TERMS, stop=True, threshold=THRESHOLD,
                                       reference=REFERENCE, data_states=data_states,
                                       pilot_states=pilot_states):
    if address == engine.JOB_CONTROL:
        data |= AUTO_HANDOFF | CHANNEL << 8
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)

# the job stops after its second group; the handoff is written well before its arm time
case.run_to(7 * SAMPLES, signals, CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS | IRQ_STATE_CHANGE)
case.sync()
(record,) = case.expected_records(PEAKS, HOST)
words = record[2]
assert words[0] == 0x10 and words[1] == REFERENCE + TERMS and words[3] == 2 * TERMS, words
assert words[4] >> 16 == 0 and abs((words[4] & 0xFFFF) - start) < 2, words
carrier, code, arm = peak_handoff(words, bin_rate(BINS["first_bin"]), REFERENCE, 1, TERMS,
                                  LENGTH)
for offset in (INIT_CARRIER_RATE, INIT_CODE_RATE, ARM_TIME, INIT_CODE_PHASE, INIT_DATA_STATES,
               INIT_PILOT_STATES, INIT_SECONDARY, CONFIG):
    case.read_channel(CHANNEL, offset)
registers = case.model.channels[CHANNEL].regs
assert (registers[INIT_CARRIER_RATE], registers[INIT_CODE_RATE], registers[ARM_TIME]) == (
    carrier, code, arm), (hex(registers[ARM_TIME]), hex(arm))
assert registers[INIT_CODE_PHASE] == 0
assert registers[INIT_DATA_STATES] == data_states[0] | data_states[1] << 16
assert registers[INIT_PILOT_STATES] == pilot_states[0] | pilot_states[1] << 16
assert registers[INIT_SECONDARY] == 0x0307
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.state(CHANNEL) == 1

# pull-in from the bin's rate, then nh sync and track on the signal
arm_period = arm >> 16
case.run_to((arm_period + 2) * SAMPLES, signals, CN0)
assert case.state(CHANNEL) == PULLIN
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
for _ in range(120):
    if case.state(CHANNEL) == TRACK:
        break
    case.run_periods(1, signals, CN0)
assert case.state(CHANNEL) == TRACK
case.run_periods(10, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
channel = case.model.channels[CHANNEL]
assert channel.pilot_synced and channel.data_synced and channel.lock.locked

states = [r[2][0] & 7 for r in case.expected_records(STATUS, CHANNEL)]
assert states == [1, PULLIN, NH_SYNC, TRACK, TRACK], states
case.finish()

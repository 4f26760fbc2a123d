from common import (ARM_TIME, AUTO_HANDOFF, CHANNEL_STATUS, CN0_CONFIG, CONFIG, HOST,
                    INIT_CARRIER_RATE, INIT_CODE_PHASE, INIT_CODE_RATE, INIT_DATA_STATES,
                    INIT_PILOT_STATES, IRQ_SEARCH_DONE, IRQ_STATE_CHANGE, IRQ_STATUS,
                    LOCK_CONFIG, NH_SYNC, PEAKS, PULLIN, PULLIN_CONFIG, STATUS, SYNC_CONFIG,
                    SYNC_THRESHOLD, TRACK, Case, bin_rate, cn0_value, config_value, lock_value,
                    loop_gains, peak_handoff, pullin_value, sync_value)
from dgnmodel import engine
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
BLOCKS = 32
CN0 = 68.0
CHANNEL = 3
STATUS_MASK = 0x3FF7
SEARCH_BITS = IRQ_SEARCH_DONE | 1 << 12 | 1 << 13

case = Case(seed=11)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# cold bins of 6 kHz, the 0.1 ms period's counterpart of 500 Hz on the full code; the
# signal is 1,950 Hz above the first bin and early in block 0, so the cold peak comes
# from the first group and the refine job walks from block 31 across the wrap to block 0.
# A code start close to the capture start keeps secondary changes from splitting the
# window, and its fraction, 0.9 at the reference and drifting up by 0.007 half chip a
# period, keeps the refined cells aligned, so the bins compare on the carrier alone
REFERENCE = 2
DOPPLER = -4050.0
COLD = dict(first_bin=-6000, bin_count=3, bin_step=6000)
COLD_TERMS = 2
COLD_GROUPS = 6
REFINE_TERMS = 4
THRESHOLD = 4_000_000
start = rng.randrange(4, 12) + 0.9
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=engine.code_phase_for(start, DOPPLER, LENGTH, REFERENCE * SAMPLES),
                   doppler=DOPPLER, carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(40)])
signals = [satellite]

setup = loop_gains(SAMPLES, tp=1, fll_gain=0.1, costas_hz=200.0, pll_hz=100.0) + (
    (PULLIN_CONFIG, pullin_value(4, 40, tries=2)),
    (SYNC_CONFIG, sync_value(1, margin=24, shift=4)),
    (SYNC_THRESHOLD, 1 << 12),
    (LOCK_CONFIG, lock_value(2048, 4, 0)),
    (CN0_CONFIG, cn0_value(8, 4, 640)),
)
for offset, value in setup:
    case.write_channel(CHANNEL, offset, value, expect_error=False)
case.write_channel(CHANNEL, CONFIG, config_value(spacing=8, tp=1, pullin=1, records=0, loop=1,
                                                 carrier_aided=1), expect_error=False)

# cold search over the whole code, no stop
case.signal(SAMPLES + SAMPLES // 2, signals, CN0)
for address, data in engine.job_writes(**COLD, first_block=0, block_count=BLOCKS, replays=16,
                                       terms=COLD_TERMS, threshold=THRESHOLD,
                                       reference=REFERENCE, data_states=data_states,
                                       pilot_states=pilot_states):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)
case.run_to((REFERENCE + COLD_GROUPS * COLD_TERMS + 1) * SAMPLES + SAMPLES // 2, signals, CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)
case.write(IRQ_STATUS, SEARCH_BITS, expect_error=False)

case.sync()
(cold,) = case.expected_records(PEAKS, HOST)
words = cold[2]
assert words[0] == 0x10 and words[3] == COLD_GROUPS * COLD_TERMS, words
peak_bin = words[4] >> 16
peak_offset = words[4] & 0xFFFF
assert peak_bin == 0 and abs(peak_offset - start) < 2, (peak_bin, peak_offset, start)

# refine: a third of the cold step around the peak's bin, the blocks within 16 half chips
# of its offset, on the same reference, handing the channel off from the best cell
step = COLD["bin_step"] // 3
centre = COLD["first_bin"] + peak_bin * COLD["bin_step"]
first_block = (peak_offset - 16) // 64 % BLOCKS
block_count = (peak_offset + 16) // 64 - (peak_offset - 16) // 64 + 1
refine = dict(first_bin=centre - step, bin_count=3, bin_step=step, first_block=first_block,
              block_count=block_count, replays=3 * block_count, terms=REFINE_TERMS,
              threshold=THRESHOLD, reference=REFERENCE, data_states=data_states,
              pilot_states=pilot_states)
for address, data in engine.job_writes(**refine):
    if address == engine.JOB_CONTROL:
        data |= AUTO_HANDOFF | CHANNEL << 8
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)
refine_start = case.model.engine.run.first_period
case.run_to((refine_start + REFINE_TERMS + 1) * SAMPLES + SAMPLES // 2, signals, CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS | IRQ_STATE_CHANGE)

# the best refined bin is the one 50 Hz from the signal
case.sync()
first, second = case.expected_records(PEAKS, HOST)
words = second[2]
assert words[0] == 0x11 and words[1] == refine_start and words[3] == REFINE_TERMS, words
best_bin = words[4] >> 16
assert refine["first_bin"] + best_bin * step == -4000, words
carrier, code, arm = peak_handoff(words, bin_rate(-4000), REFERENCE, 1, REFINE_TERMS, LENGTH)
for offset in (INIT_CARRIER_RATE, INIT_CODE_RATE, ARM_TIME, INIT_CODE_PHASE, INIT_DATA_STATES,
               INIT_PILOT_STATES):
    case.read_channel(CHANNEL, offset)
registers = case.model.channels[CHANNEL].regs
assert (registers[INIT_CARRIER_RATE], registers[INIT_CODE_RATE], registers[ARM_TIME]) == (
    carrier, code, arm), (hex(registers[ARM_TIME]), hex(arm))
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)

# the arm sample falls within a quarter chip of the signal's chip 0
arm_sample = (arm >> 16) * SAMPLES + (arm & 0xFFFF)
phase = float(satellite.code_phase(arm_sample)) % LENGTH
assert min(phase, LENGTH - phase) < 0.3, phase

case.run_to(((arm >> 16) + 2) * SAMPLES, signals, CN0)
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

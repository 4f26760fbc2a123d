from common import (ARM_TIME, CHANNEL_STATUS, INIT_CARRIER_RATE, INIT_CODE_RATE, IRQ_LOCK_CHANGE,
                    IRQ_SEARCH_DONE, IRQ_STATE_CHANGE, IRQ_STATUS, NH_SYNC, PEAKS, PULLIN,
                    REACQ_CONFIG, REACQ_THRESHOLD, REACQUIRE, STATUS, TRACK, Case, epoch_signal,
                    peak_handoff, reacq_value, reacquiring_channel, settle, signed32)
from dgnmodel import engine

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 68.0
CHANNEL = 6
STATUS_MASK = 0x3FF7
EVENTS = IRQ_SEARCH_DONE | IRQ_STATE_CHANGE | IRQ_LOCK_CHANGE | 1 << 12 | 1 << 13
BLOCKS = 3
TERMS = 2
COHERENT = 4

case = Case(seed=21)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# epochs in mid-period, so the job's reference and first capture are clear of the channel's
# dump
satellite = epoch_signal(rng, LENGTH, 2300.0, SAMPLES // 2)
signals = [satellite]
model = case.model.channels[CHANNEL]

case.write(REACQ_CONFIG, reacq_value(BLOCKS, TERMS, COHERENT, scale=1), expect_error=False)
case.write(REACQ_THRESHOLD, 10_000_000, expect_error=False)
case.read(REACQ_CONFIG)
start = reacquiring_channel(case, CHANNEL, satellite, SAMPLES + 500)

# track and lock
settle(case, CHANNEL, start, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.state(CHANNEL) == TRACK and model.lock.locked
generation = model.generation

# the signal goes: two misses, the lock is lost and the channel reacquires
for _ in range(10):
    case.quiet_point(CHANNEL, [], CN0)
    if case.state(CHANNEL) == REACQUIRE:
        break
assert case.state(CHANNEL) == REACQUIRE
case.sync()
reacquire = case.expected_records(STATUS, CHANNEL)[-1][2]
assert reacquire[0] & 0xFF == REACQUIRE | (generation + 1) % 16 << 4, reacquire
rate = reacquire[1]

# the signal is back before the job's first capture
case.quiet_point(CHANNEL, signals, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.run_periods(3, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read(engine.JOB_STATUS)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
for _ in range(COHERENT * TERMS + 4):
    case.sync()
    if case.expected_records(PEAKS, CHANNEL):
        break
    case.run_periods(1, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)

# one bin at the channel's rate, three blocks around its epoch, detected
case.sync()
(record,) = case.expected_records(PEAKS, CHANNEL)
words = record[2]
assert words[0] == 0x10 | (generation + 1) % 16, words
assert words[3] == COHERENT * TERMS, words
offset = words[4] & 0xFFFF
assert words[4] >> 16 == 0 and abs(offset - LENGTH) < 4, words
reference = words[1] - 1
carrier, code, arm = peak_handoff(words, 2 * signed32(rate), reference,
                                  COHERENT, TERMS, LENGTH)
case.read_channel(CHANNEL, INIT_CARRIER_RATE)
case.read_channel(CHANNEL, INIT_CODE_RATE)
case.read_channel(CHANNEL, ARM_TIME)
assert (model.regs[INIT_CARRIER_RATE], model.regs[INIT_CODE_RATE], model.regs[ARM_TIME]) == (
    carrier, code, arm), (hex(model.regs[ARM_TIME]), hex(arm))

# armed, then pull-in, nh sync and track again
case.run_to(((arm >> 16) + 2) * SAMPLES, signals, CN0)
assert case.state(CHANNEL) == PULLIN
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
for _ in range(120):
    if case.state(CHANNEL) == TRACK and model.lock.locked:
        break
    case.run_periods(1, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.state(CHANNEL) == TRACK and model.lock.locked

states = [r[2][0] & 7 for r in case.expected_records(STATUS, CHANNEL)]
assert states == [1, PULLIN, NH_SYNC, TRACK, TRACK, REACQUIRE, 1, PULLIN, NH_SYNC, TRACK,
                  TRACK], states
case.finish()

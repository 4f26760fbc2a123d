from common import (CHANNEL_STATUS, IDLE, IRQ_LOCK_CHANGE, IRQ_SEARCH_DONE, IRQ_STATE_CHANGE,
                    IRQ_STATUS, NH_SYNC, PEAKS, PULLIN, REACQ_CONFIG, REACQ_THRESHOLD, REACQUIRE,
                    STATUS, TRACK, Case, epoch_signal, reacq_value, reacquiring_channel, settle)
from dgnmodel import engine

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 68.0
CHANNEL = 12
STATUS_MASK = 0x3FF7
EVENTS = IRQ_SEARCH_DONE | IRQ_STATE_CHANGE | IRQ_LOCK_CHANGE | 1 << 12 | 1 << 13
BLOCKS = 9
COHERENT = 2

case = Case(seed=22)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# epochs early in the period: the replica's offset is close to 0, so the nine blocks run
# from block -3 to block 5 and their starts cross the code end
satellite = epoch_signal(rng, LENGTH, -1700.0, 150)
signals = [satellite]
model = case.model.channels[CHANNEL]

case.write(REACQ_THRESHOLD, 10_000_000, expect_error=False)
start = reacquiring_channel(case, CHANNEL, satellite, SAMPLES + 500)
settle(case, CHANNEL, start, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.state(CHANNEL) == TRACK and model.lock.locked
generation = model.generation

# the signal goes for good
for _ in range(10):
    case.quiet_point(CHANNEL, [], CN0)
    if case.state(CHANNEL) == REACQUIRE:
        break
assert case.state(CHANNEL) == REACQUIRE

# the settings that the engine reads when it takes the job at the next epoch
case.write(REACQ_CONFIG, reacq_value(BLOCKS, 1, COHERENT), expect_error=False)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.run_periods(2, [], CN0)
case.quiet_point(CHANNEL, [], CN0)
case.read(engine.JOB_STATUS)
for _ in range(COHERENT + 4):
    if case.state(CHANNEL) != REACQUIRE:
        break
    case.run_periods(1, [], CN0)
case.run_periods(1, [], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)

# nothing above the threshold: the record has no peak and the channel stops
case.sync()
(record,) = case.expected_records(PEAKS, CHANNEL)
words = record[2]
assert words[0] == (generation + 1) % 16 and words[3] == COHERENT, words
assert words[4:] == [0] * 8 and words[2] > 0, words
states = [r[2][0] & 7 for r in case.expected_records(STATUS, CHANNEL)]
assert states == [1, PULLIN, NH_SYNC, TRACK, TRACK, REACQUIRE, IDLE], states
assert case.state(CHANNEL) == IDLE
case.run_periods(3, [], CN0)
case.finish()

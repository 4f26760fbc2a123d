import copy

from common import (CHANNEL_STATUS, IRQ_LOCK_CHANGE, IRQ_SEARCH_DONE, IRQ_STATE_CHANGE,
                    IRQ_STATUS, NH_SYNC, PEAKS, PULLIN, REACQ_CONFIG, REACQ_THRESHOLD, REACQUIRE,
                    STATUS, TRACK, Case, epoch_signal, reacq_value, reacquiring_channel, settle)
from dgnmodel import engine

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 68.0
CHANNEL = 9
STATUS_MASK = 0x3FF7
EVENTS = IRQ_SEARCH_DONE | IRQ_STATE_CHANGE | IRQ_LOCK_CHANGE | 1 << 8 | 1 << 9 | 1 << 13
BLOCKS = 9
TERMS = 2
COHERENT = 4
EPOCH = 400
ADVANCE = 460

case = Case(seed=39)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellite = epoch_signal(rng, LENGTH, 1300.0, EPOCH)
model = case.model.channels[CHANNEL]

# The same signal comes back 460 samples earlier. The request's replica lies at half chip
# 200 of the reference period, so the window of nine blocks starts at block -1, and the
# signal's code period begins 30 half chips before the capture's.
returned = copy.copy(satellite)
returned.code_phase0 = float(satellite.code_phase(ADVANCE))
returned.carrier_phase0 = float(satellite.carrier_phase(ADVANCE))

case.write(REACQ_CONFIG, reacq_value(BLOCKS, TERMS, COHERENT, scale=2), expect_error=False)
case.write(REACQ_THRESHOLD, 10_000_000, expect_error=False)
start = reacquiring_channel(case, CHANNEL, satellite, SAMPLES + 500)
settle(case, CHANNEL, start, [satellite], CN0)
case.quiet_point(CHANNEL, [satellite], CN0)
assert case.state(CHANNEL) == TRACK and model.lock.locked

for _ in range(10):
    case.quiet_point(CHANNEL, [], CN0)
    if case.state(CHANNEL) == REACQUIRE:
        break
assert case.state(CHANNEL) == REACQUIRE
case.quiet_point(CHANNEL, [returned], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
for _ in range(COHERENT * TERMS + 4):
    case.sync()
    if case.expected_records(PEAKS, CHANNEL):
        break
    case.run_periods(1, [returned], CN0)
case.quiet_point(CHANNEL, [returned], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)

# found in block -1, reported modulo 2L, near 2L - 30
case.sync()
(record,) = case.expected_records(PEAKS, CHANNEL)
words = record[2]
run = case.model.engine.finished_runs[-1]
assert run.job.request is not None and run.job.first_block == -1, run.job.first_block
offset = words[4] & 0xFFFF
assert words[0] & 0x10 and abs(offset - (2 * LENGTH - 30)) <= 4, words
case.read_channel(CHANNEL, 0x0C)

# the handoff takes the channel onto the returned signal, with epochs just before the
# period start
for _ in range(160):
    if case.state(CHANNEL) == TRACK:
        break
    case.run_periods(1, [returned], CN0)
case.quiet_point(CHANNEL, [returned], CN0)
case.run_periods(4, [returned], CN0)
case.quiet_point(CHANNEL, [returned], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.state(CHANNEL) == TRACK
states = [r[2][0] & 7 for r in case.expected_records(STATUS, CHANNEL)]
assert states[:6] == [1, PULLIN, NH_SYNC, TRACK, TRACK, REACQUIRE], states
assert states[6:9] == [1, PULLIN, NH_SYNC], states
case.finish()

from common import (CHANNEL_STATUS, CORRELATION, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE,
                    IRQ_STATUS, STATUS, TRACK, Case, short_code_signal, track_until_locked)

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 58.0
CHANNEL = 3
STATUS_MASK = 0x3FF7
# the four samples after an epoch stay in the blanker's look-ahead, so the epoch sample
# is processed and the next period has not begun
LOOK_AHEAD = 4
# a quarter period for the epoch's dump and the loop job that decides the fallback
JOB_LINES = SAMPLES // 4

case = Case(seed=41)
satellite = short_code_signal(case, LENGTH, 290)
model = case.model.channels[CHANNEL]

# records of every period, lock after two hits and loss after two misses
track_until_locked(case, CHANNEL, satellite, SAMPLES, CN0, records=1, status_interval=1)
case.write(IRQ_STATUS, IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE, expect_error=False)
generation = model.generation

# the signal goes, and the samples are held behind the epoch whose job takes the fallback
for _ in range(40):
    epoch = case.next_epoch(CHANNEL)
    case.run_to(case.line_of(epoch) + 1 + LOOK_AHEAD, [], CN0)
    case.sync()
    if model.generation != generation:
        break
assert model.generation == generation + 1 and model.mode == 2
assert model.lane.since_epoch == 0
epoch_period = epoch // SAMPLES
case.idle(JOB_LINES)
case.model.jobs_ended()

# the signal comes back for the first periods of code only
case.run_periods(3, [satellite], CN0)
case.quiet_point(CHANNEL, [satellite], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)
case.sync()

# the period after the deciding epoch began after the fallback and gives the first records
status = [record[2] for record in case.expected_records(STATUS, CHANNEL)]
new = [words[0] for words in status if words[0] >> 4 & 0xF == generation + 1]
assert new[0] & 0xFF == TRACK | (generation + 1) << 4
assert [word >> 16 for word in new[:3]] == [epoch_period, epoch_period + 1, epoch_period + 2]
periods = {}
for record in case.expected_records(CORRELATION, CHANNEL):
    periods.setdefault(record[2][1] >> 8 & 0xF, []).append(record[2][0] >> 16)
assert periods[generation][-1] == epoch_period
assert periods[generation + 1][:2] == [epoch_period + 1, epoch_period + 2]
case.finish()

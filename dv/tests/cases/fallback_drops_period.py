from common import (CHANNEL_STATUS, CORRELATION, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE,
                    IRQ_STATUS, STATUS, Case, short_code_signal, track_until_locked)

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 58.0
CHANNEL = 9
STATUS_MASK = 0x3FF7

case = Case(seed=23)
satellite = short_code_signal(case, LENGTH, 290)
model = case.model.channels[CHANNEL]

# records of every period, lock after two hits and loss after two misses
track_until_locked(case, CHANNEL, satellite, SAMPLES, CN0, records=1, status_interval=1)
case.write(IRQ_STATUS, IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE, expect_error=False)
generation = model.generation

# the signal goes until the fallback, then comes back for the first periods of code only
for _ in range(40):
    case.run_periods(1, [], CN0)
    if model.generation != generation:
        break
assert model.generation == generation + 1 and model.mode == 2
case.run_periods(3, [satellite], CN0)
case.quiet_point(CHANNEL, [satellite], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)
case.sync()

# the period under way when the fallback is decided gives no record and no loop job
status = [record[2] for record in case.expected_records(STATUS, CHANNEL)]
new = [words for words in status if words[0] >> 4 & 0xF == generation + 1]
decided = new[0][0] >> 16
assert [words[0] >> 16 for words in new[1:3]] == [decided + 2, decided + 3]
periods = {}
for record in case.expected_records(CORRELATION, CHANNEL):
    periods.setdefault(record[2][1] >> 8 & 0xF, []).append(record[2][0] >> 16)
assert periods[generation][-1] == decided
assert periods[generation + 1][:2] == [decided + 2, decided + 3]
case.finish()

from common import (CHANNEL_STATUS, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE, IRQ_STATUS, STATUS,
                    TRACK, Case, short_code_signal, track_until_locked)

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 58.0
CHANNEL = 5
STATUS_MASK = 0x3FF7

case = Case(seed=23)
satellite = short_code_signal(case, LENGTH, 290)
model = case.model.channels[CHANNEL]

# track with closed loops, lock after two hits and lose it after two misses
track_until_locked(case, CHANNEL, satellite, SAMPLES, CN0, records=0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.write(IRQ_STATUS, IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE, expect_error=False)
generation = model.generation

# the signal goes, and the second miss in a row takes the fallback
for _ in range(40):
    case.run_periods(1, [], CN0)
    if model.generation != generation:
        break
assert model.generation == generation + 1 and model.mode == 2
case.quiet_point(CHANNEL, [], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=IRQ_LOCK_CHANGE | IRQ_STATE_CHANGE)
case.sync()

# after the lock record only the fallback's record follows
words = [record[2][0] for record in case.expected_records(STATUS, CHANNEL)]
locked = [k for k, word in enumerate(words) if word >> 8 & 1]
assert len(locked) == 1
after = words[locked[0]:]
assert [word & 0x1FF for word in after] == [TRACK | generation << 4 | 1 << 8,
                                            TRACK | (generation + 1) << 4]
case.finish()

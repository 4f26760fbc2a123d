import copy

from common import (ARM_TIME, CHANNEL_STATUS, CN0_CONFIG, COMMAND, CONFIG, CORRELATION,
                    FALLBACK_CODE_ONLY, HANDOFF, INIT_CARRIER_RATE, INIT_CODE_PHASE,
                    INIT_CODE_RATE, INIT_DATA_STATES, INIT_PILOT_STATES, INIT_SECONDARY,
                    LOCK_CONFIG, PULLIN_CONFIG, STATUS, STATUS_INTERVAL, TRACK, Case,
                    channel_register, cn0_value, config_value, lock_value, pullin_value)

LENGTH = 100
SAMPLES = 4 * LENGTH
CHANNEL = 15
# The loop processor takes channel 15's job last of an epoch's sixteen. Two channels on
# the longest job bring its end a few hundred clocks past the frame of the next epoch,
# while that epoch's dumps still queue.
LONG_JOBS = (0, 1)
LOOK_AHEAD = 4
# sixteen loop jobs of at most 1,000 clocks each
DRAIN_LINES = 1800
LOOP_LATE_BIT = 1 << 10
STATUS_MASK = 0x3FF7 & ~LOOP_LATE_BIT

case = Case(seed=53)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=90)
model = case.model.channels[CHANNEL]


def uniform_to(line):
    count = line - case.line
    case.samples([rng.randint(-8, 7) for _ in range(count)],
                 [rng.randint(-8, 7) for _ in range(count)])


# Every loop coefficient is zero, so each job writes the rates the channel started with and
# a late result changes no sample. Channel 15 locks on a job whose pilot prompt lies nearer
# the I axis than the Q axis and falls back to code only on the first one that does not.
short_job = config_value(spacing=8, tp=1, records=1, loop=1)
long_job = config_value(spacing=8, tp=1, track_mode=1, records=1, loop=1, carrier_aided=1,
                        carrier_order3=1, code_order2=1)
for channel in range(16):
    start = ((ARM_TIME, 1 << 16), (INIT_CARRIER_RATE, 0), (INIT_CODE_RATE, 0x4000_0000),
             (INIT_CODE_PHASE, 0),
             (INIT_DATA_STATES, 0x1FFF | rng.randrange(1, 0x2000) << 16),
             (INIT_PILOT_STATES, 0x1FFF | rng.randrange(1, 0x2000) << 16),
             (INIT_SECONDARY, 0))
    for offset, value in start:
        case.write_channel(channel, offset, value, expect_error=False)
    if channel in LONG_JOBS:
        case.write_channel(channel, CONFIG, long_job, expect_error=False)
        case.write_channel(channel, CN0_CONFIG, cn0_value(1, 4, 0), expect_error=False)
    else:
        case.write_channel(channel, CONFIG, short_job, expect_error=False)
case.write_channel(CHANNEL, STATUS_INTERVAL, 1, expect_error=False)
case.write_channel(CHANNEL, LOCK_CONFIG, lock_value(0, 1, 1), expect_error=False)
case.write_channel(CHANNEL, PULLIN_CONFIG, pullin_value(0, 0, fallback=FALLBACK_CODE_ONLY),
                   expect_error=False)

# sixteen handoffs armed on one sample
for channel in range(16):
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
case.idle(300)
uniform_to(case.line + SAMPLES + SAMPLES // 2)
assert case.state(CHANNEL) == TRACK
generation = model.generation

# a hold after every epoch drains the loop jobs, until the epoch whose job loses lock
for _ in range(40):
    epoch = case.next_epoch(CHANNEL)
    before = copy.deepcopy(case.model)
    first_value = len(case.fed_values)
    uniform_to(case.line_of(epoch) + 1 + LOOK_AHEAD)
    case.sync()
    if model.generation != generation:
        break
    case.idle(DRAIN_LINES)
    case.model.jobs_ended()
assert model.generation == generation + 1 and model.mode == 2
epoch_period = epoch // SAMPLES

# no hold there, so the samples stop behind the next epoch before that job ends
following = case.next_epoch(CHANNEL)
uniform_to(case.line_of(following) + 1 + LOOK_AHEAD)
case.sync()
assert model.lane.since_epoch == 0
following_period = following // SAMPLES
assert following_period == epoch_period + 1
case.idle(DRAIN_LINES)
case.model.jobs_ended()

# The period ending at the next epoch was over before the fallback, so its record of the
# old generation may come. A copy of the model that never loses lock gives it.
values = case.fed_values[first_value:]
before.write(channel_register(CHANNEL, LOCK_CONFIG), lock_value(0, 1, 0))
before.samples([i for i, _ in values], [q for _, q in values])
late = [record for record in before.records()
        if record.type == CORRELATION and record.source == CHANNEL
        and record.words[0] >> 16 == following_period]
assert len(late) == 1 and late[0].words[1] >> 8 & 0xF == generation

# three periods of code only, held behind each epoch
for _ in range(3):
    next_epoch = case.next_epoch(CHANNEL)
    uniform_to(case.line_of(next_epoch) + 1 + LOOK_AHEAD)
    case.idle(DRAIN_LINES)
    case.model.jobs_ended()
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.sync()

# the fallback's status record, then the optional record of the old generation before it
fallback = next(index for index, record in enumerate(case.expected)
                if record[0] == STATUS and record[1] == CHANNEL
                and record[2][0] >> 4 & 0xF == generation + 1)
case.expected.insert(fallback, [CORRELATION, CHANNEL, list(late[0].words),
                                list(late[0].masks)])
case.optional([case.expected[fallback]])

# the loop late bit depends on how long the loop processor takes, which the model leaves open
for record in case.expected_records(STATUS, CHANNEL):
    record[3][0] &= ~LOOP_LATE_BIT

# the period after the next epoch began after the fallback and gives the first records
status = [record[2][0] for record in case.expected_records(STATUS, CHANNEL)]
new = [word for word in status if word >> 4 & 0xF == generation + 1]
assert new[0] & 0xFF == TRACK | (generation + 1) << 4 and new[0] >> 16 == epoch_period
assert new[1] >> 16 == epoch_period + 2
periods = {}
for record in case.expected_records(CORRELATION, CHANNEL):
    required = len(record) == 4
    periods.setdefault((record[2][1] >> 8 & 0xF, required), []).append(record[2][0] >> 16)
assert periods[generation, True][-1] == epoch_period
assert periods[generation, False] == [following_period]
assert periods[generation + 1, True][:2] == [epoch_period + 2, epoch_period + 3]
case.finish()

from common import (CHANNEL_STATUS, CORRELATION, DUMP_LOSSES, HOST, IRQ_LOCK_CHANGE,
                    IRQ_SEARCH_DONE, IRQ_STATE_CHANGE, IRQ_STATUS, PEAKS, PULLIN, REACQ_CONFIG,
                    REACQ_THRESHOLD, REACQUIRE, STATUS, TRACK, Case, config_value, epoch_signal,
                    hand_off, reacq_value, reacquiring_channel, random_signal, settle)
from dgnmodel import engine

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 68.0
CHANNEL = 5
STATUS_MASK = 0x3FF7
OVERRUN_LATE = 1 << 8 | 1 << 9
EVENTS = IRQ_SEARCH_DONE | IRQ_STATE_CHANGE | IRQ_LOCK_CHANGE | OVERRUN_LATE | 1 << 12 | 1 << 13
HOST_BINS = 4
HOST_BLOCKS = 8
HOST_REPLAYS = 8
HOST_TERMS = 6
HOST_PERIODS = HOST_BINS * HOST_BLOCKS // HOST_REPLAYS * HOST_TERMS
TERMS = 2
COHERENT = 2
COEFFICIENTS = ((0x40, 3_200_000), (0x44, 36_000), (0x4C, 100_000_000))

case = Case(seed=27)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# the other fifteen channels track their own signals with closed loops and records
satellite = epoch_signal(rng, LENGTH, 1800.0, SAMPLES // 2)
others = {channel: random_signal(rng, LENGTH, doppler=rng.uniform(-3000, 3000))
          for channel in range(16) if channel != CHANNEL}
model = case.model.channels[CHANNEL]

case.write(REACQ_CONFIG, reacq_value(2, TERMS, COHERENT, scale=1), expect_error=False)
case.write(REACQ_THRESHOLD, 10_000_000, expect_error=False)
start = reacquiring_channel(case, CHANNEL, satellite, SAMPLES + 500)
for channel, signal in others.items():
    config = config_value(spacing=8, tp=1, records=1, loop=1, carrier_aided=1)
    hand_off(case, channel, signal, SAMPLES + 600 + 100 * channel, config, status_interval=10,
             coefficients=COEFFICIENTS)
everything = [satellite] + list(others.values())
without = list(others.values())
settle(case, CHANNEL, start, everything, CN0)
assert case.state(CHANNEL) == TRACK and model.lock.locked

# one cold search runs and fifteen wait, so the queue is full
case.quiet_point(CHANNEL, everything, CN0)
for address, data in engine.job_writes(first_bin=-6, bin_count=HOST_BINS, bin_step=500,
                                       first_block=0, block_count=HOST_BLOCKS,
                                       replays=HOST_REPLAYS, terms=HOST_TERMS,
                                       threshold=0xFFFF_FFFF,
                                       reference=case.model.last_period):
    case.write(address, data, expect_error=False)
for _ in range(16):
    case.write(engine.JOB_PUSH, 0, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=True)
case.read(engine.JOB_STATUS)
first_host = case.model.engine.run.first_period

# the signal goes, and the request waits for the running search while the others track
for _ in range(10):
    case.quiet_point(CHANNEL, without, CN0)
    if case.state(CHANNEL) == REACQUIRE:
        break
assert case.state(CHANNEL) == REACQUIRE
case.quiet_point(CHANNEL, everything, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(engine.JOB_STATUS)
assert case.model.engine.status() & 0x10F == 0x10F
case.run_to((first_host + HOST_PERIODS) * SAMPLES + SAMPLES // 4, everything, CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=OVERRUN_LATE)

# the channel's job comes before the fourteen left waiting
for _ in range(COHERENT * TERMS + 4):
    case.sync()
    if case.expected_records(PEAKS, CHANNEL):
        break
    case.run_periods(1, everything, CN0)
case.sync()
(record,) = case.expected_records(PEAKS, CHANNEL)
assert record[2][0] & 0x10 and record[2][1] == first_host + HOST_PERIODS + 1, record
assert len(case.expected_records(PEAKS, HOST)) == 1
case.run_periods(12, everything, CN0)
case.quiet_point(CHANNEL, everything, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)
case.read(DUMP_LOSSES)
for channel in others:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
    assert case.state(channel) == TRACK

states = [r[2][0] & 7 for r in case.expected_records(STATUS, CHANNEL)]
assert REACQUIRE in states and states[-1] == PULLIN, states
assert case.expected_count(CORRELATION) > 15 * 40
case.finish()

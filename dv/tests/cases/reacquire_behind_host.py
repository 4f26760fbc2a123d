from common import (CHANNEL_STATUS, HOST, IRQ_LOCK_CHANGE, IRQ_SEARCH_DONE, IRQ_STATE_CHANGE,
                    IRQ_STATUS, PEAKS, PULLIN, REACQ_CONFIG, REACQ_THRESHOLD, REACQUIRE, STATUS,
                    NH_SYNC, TRACK, Case, epoch_signal, reacq_value, reacquiring_channel, settle)
from dgnmodel import engine

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 68.0
CHANNEL = 14
STATUS_MASK = 0x3FF7
EVENTS = IRQ_SEARCH_DONE | IRQ_STATE_CHANGE | IRQ_LOCK_CHANGE | 1 << 12 | 1 << 13
HOST_GROUPS = 8
HOST_TERMS = 2
TERMS = 3
COHERENT = 2

case = Case(seed=24)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellite = epoch_signal(rng, LENGTH, -2600.0, 5 * SAMPLES // 8)
signals = [satellite]
model = case.model.channels[CHANNEL]

case.write(REACQ_CONFIG, reacq_value(2, 1, COHERENT), expect_error=False)
case.write(REACQ_THRESHOLD, 10_000_000, expect_error=False)
start = reacquiring_channel(case, CHANNEL, satellite, SAMPLES + 500)
settle(case, CHANNEL, start, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
assert case.state(CHANNEL) == TRACK and model.lock.locked

# one host job runs for sixteen periods and fifteen wait behind it
case.sync()
for address, data in engine.job_writes(first_bin=-5000, bin_count=1, bin_step=0, first_block=0,
                                       block_count=4 * HOST_GROUPS, replays=4,
                                       terms=HOST_TERMS, threshold=0xFFFF_FFFF,
                                       reference=case.model.last_period):
    case.write(address, data, expect_error=False)
for _ in range(16):
    case.write(engine.JOB_PUSH, 0, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=True)
case.read(engine.JOB_STATUS)
first_host = case.model.engine.run.first_period

# the signal goes, the channel falls back and its request waits for the running job
for _ in range(10):
    case.quiet_point(CHANNEL, [], CN0)
    if case.state(CHANNEL) == REACQUIRE:
        break
assert case.state(CHANNEL) == REACQUIRE
case.quiet_point(CHANNEL, signals, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.run_periods(1, signals, CN0)

# the job takes REACQ_CONFIG as it is when the engine takes it, not at the request
case.quiet_point(CHANNEL, signals, CN0)
case.write(REACQ_CONFIG, reacq_value(3, TERMS, COHERENT, scale=1), expect_error=False)
case.read(engine.JOB_STATUS)
case.run_to((first_host + HOST_GROUPS * HOST_TERMS) * SAMPLES + SAMPLES // 4, signals, CN0)
case.sync()
(host,) = case.expected_records(PEAKS, HOST)
assert host[2][0] == 0 and host[2][3] == HOST_GROUPS * HOST_TERMS, host
case.run_periods(2, signals, CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)
assert case.model.engine.status() & 0x10F == 0x10F

# a cancel empties the host queue and leaves the channel's job running
case.write(engine.JOB_CANCEL, 0, expect_error=False)
case.read(engine.JOB_STATUS)
case.run_periods(1, signals, CN0)
case.read(engine.JOB_STATUS)
for _ in range(COHERENT * TERMS + 4):
    case.sync()
    if case.expected_records(PEAKS, CHANNEL):
        break
    case.run_periods(1, signals, CN0)
case.run_periods(2, signals, CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)

# the channel's job started with the period after the host job's last capture
case.sync()
(record,) = case.expected_records(PEAKS, CHANNEL)
words = record[2]
assert words[0] & 0x10 and words[3] == COHERENT * TERMS, words
assert words[1] == first_host + HOST_GROUPS * HOST_TERMS + 1, words

# the handoff goes ahead, and no host job is left
case.run_periods(6, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(engine.JOB_STATUS)
assert case.state(CHANNEL) == PULLIN
assert len(case.expected_records(PEAKS, HOST)) == 1
states = [r[2][0] & 7 for r in case.expected_records(STATUS, CHANNEL)]
assert states == [1, PULLIN, NH_SYNC, TRACK, TRACK, REACQUIRE, 1, PULLIN], states
case.finish()

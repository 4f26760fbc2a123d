from common import (CHANNEL_STATUS, CODE_LENGTH, HOST, IDLE, IRQ_STATUS, PEAKS, REACQ_CONFIG,
                    REACQ_THRESHOLD, REACQUIRE, STATUS, TRACK, Case, epoch_signal, reacq_value,
                    reacquiring_channel, settle)
from dgnmodel import engine

LENGTH = 1023
SHORT = 32
SAMPLES = 4 * LENGTH
CN0 = 68.0
CHANNEL = 11
BLOCKS = 9
STATUS_MASK = 0x3FF7
JOB_REFUSED = 1 << 13
TAKE_CLOCKS = 20000
EVENTS = 1 << 2 | 1 << 5 | 1 << 8 | 1 << 9 | 1 << 12 | JOB_REFUSED

case = Case(seed=35)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellite = epoch_signal(rng, LENGTH, -1500.0, SAMPLES // 2)
signals = [satellite]
model = case.model.channels[CHANNEL]

# nine blocks, so the window is R = 9 at 1,023 chips
case.write(REACQ_CONFIG, reacq_value(BLOCKS, 1, 2), expect_error=False)
case.write(REACQ_THRESHOLD, 10_000_000, expect_error=False)
start = reacquiring_channel(case, CHANNEL, satellite, SAMPLES + 500)
settle(case, CHANNEL, start, signals, CN0)
assert case.state(CHANNEL) == TRACK and model.lock.locked

# a long host search holds the engine, so the channel's request waits in the slot
case.quiet_point(CHANNEL, signals, CN0)
for address, data in engine.job_writes(first_bin=0, bin_count=1, block_count=16, replays=4,
                                       terms=40, threshold=0xFFFF_FFFF,
                                       reference=case.model.last_period):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
for _ in range(10):
    case.quiet_point(CHANNEL, [], CN0)
    if case.state(CHANNEL) == REACQUIRE:
        break
assert case.state(CHANNEL) == REACQUIRE
case.run_periods(2, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
assert model.requested and case.model.engine.requests
case.read(engine.JOB_STATUS)
case.write(IRQ_STATUS, EVENTS, expect_error=False)

# At 32 chips R = 9 breaks the period budget, 9 (264 + 127) > 40 L. The code length may
# change only while no channel runs, so the channel's records stay undefined until its
# stop, but the refusal at the take is defined: the cancel frees the engine, which takes
# the request, refuses it and stops the channel as an undetected job.
case.write(CODE_LENGTH, SHORT | SHORT << 16, expect_error=False)
case.write(engine.JOB_CANCEL, 0, expect_error=False)
assert case.state(CHANNEL) == IDLE and not case.model.engine.requests
case.sync()
idle = case.expected_records(STATUS, CHANNEL)[-1]
assert idle[2][0] & 7 == IDLE
idle[3][1:4] = [0, 0, 0]

# the engine takes the request once the cancelled search has drained
case.poll(0x800 + 0x80 * CHANNEL + CHANNEL_STATUS, 0x7, TAKE_CLOCKS)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)
assert case.model.read(IRQ_STATUS)[0] & EVENTS == JOB_REFUSED | 1 << 5

case.idle(2000)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
assert not case.expected_records(PEAKS, CHANNEL) and not case.expected_records(PEAKS, HOST)
case.finish()

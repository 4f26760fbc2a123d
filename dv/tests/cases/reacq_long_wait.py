from common import (AIDING_COMMIT, ARM_TIME, CARRIER_AIDING, CHANNEL_STATUS, HOST,
                    INIT_CARRIER_RATE, INIT_CODE_PHASE, INIT_CODE_RATE, INIT_DATA_STATES,
                    INIT_PILOT_STATES, IRQ_LOCK_CHANGE, IRQ_SEARCH_DONE, IRQ_STATE_CHANGE,
                    IRQ_STATUS, LOCK_CONFIG, MASK32, PEAKS, PERIOD_COUNT, PULLIN, PULLIN_CONFIG,
                    REACQ_CONFIG, REACQ_THRESHOLD, REACQUIRE, STATUS, TRACK, Case, config_value,
                    epoch_signal, hand_off, lock_value, peak_handoff, pullin_value,
                    reacq_value, FALLBACK_REACQUIRE)
from dgnmodel import engine
from dgnmodel.signal import carrier_rate_word

LENGTH = 16
SAMPLES = 4 * LENGTH
DOPPLER = 4000.0
LEVEL = {"amplitude": 2.0, "noise_sigma": 0.0}
CHANNEL = 11
WRAP = 1 << 16
EVENTS = IRQ_SEARCH_DONE | IRQ_STATE_CHANGE | IRQ_LOCK_CHANGE | 1 << 13

# 258 groups of one block at M = 255 hold the engine for 65,790 periods
HOST_BLOCKS = 258
HOST_TERMS = 255
TERMS = 4
THRESHOLD = 12_000
POLL_PERIODS = 8192
LOOK_AHEAD = 4
# lines from an epoch that closes an interval to past the 1,000 clocks of its job
JOB_LINES = 112

# At 16 chips a loop job can outlast a period, so a result may reach the lane one epoch
# late. Every filter coefficient stays 0 and the start rates equal the aiding, so each
# job writes the rates already active and only the loop late bit depends on its timing.
LOOP_LATE = 1 << 10
STATUS_MASK = 0x3FF7 & ~LOOP_LATE

case = Case(seed=29)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=LENGTH)
model = case.model.channels[CHANNEL]


def status_open(records):
    """Leaves the loop late bit of the channel's status records open."""
    for record in records:
        record[3][0] &= ~LOOP_LATE & MASK32


# straight into track on a noise-free signal, carrier phase 0 at the arm sample
satellite = epoch_signal(rng, LENGTH, DOPPLER, SAMPLES // 2)
signals = [satellite]
case.write(REACQ_CONFIG, reacq_value(1, TERMS, 1), expect_error=False)
case.write(REACQ_THRESHOLD, THRESHOLD, expect_error=False)
case.write_channel(CHANNEL, CARRIER_AIDING, carrier_rate_word(DOPPLER), expect_error=False)
case.write_channel(CHANNEL, AIDING_COMMIT, 0, expect_error=False)
setup = (
    (PULLIN_CONFIG, pullin_value(0, 255, fallback=FALLBACK_REACQUIRE)),
    (LOCK_CONFIG, lock_value(2048, 2, 2)),
)
config = config_value(spacing=8, tp=2, records=0, loop=1, carrier_aided=1)
start = hand_off(case, CHANNEL, satellite, case.signal_time + 4 * SAMPLES, config,
                 coefficients=setup)
satellite.carrier_phase0 = -DOPPLER * start.arm_sample / 40.92e6 % 1
assert start.carrier_rate == carrier_rate_word(DOPPLER)

case.run_to(case.line_of(start.arm_sample) + 12 * SAMPLES, signals, None, **LEVEL)
case.quiet_point(CHANNEL, signals, None, **LEVEL)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
assert case.state(CHANNEL) == TRACK and model.lock.locked

def after_job():
    """Runs past the job of the channel's next closed interval, so a write there meets
    no job."""
    for _ in range(4):
        epoch = case.next_epoch(CHANNEL)
        case.run_to(case.line_of(epoch) + 1 + LOOK_AHEAD, signals, None, **LEVEL)
        case.sync()
        if model.interval_count == 0:
            break
    assert model.interval_count == 0
    case.run_to(case.line_of(epoch) + JOB_LINES, signals, None, **LEVEL)


# the host job that keeps the engine
case.read(PERIOD_COUNT)
for address, data in engine.job_writes(first_block=0, block_count=HOST_BLOCKS, replays=1,
                                       terms=HOST_TERMS, threshold=MASK32,
                                       reference=case.model.last_period + 1):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)
host_run = case.model.engine.run
host_end = host_run.first_period + HOST_BLOCKS * HOST_TERMS - 1

# every job now misses on the C/N0 minimum, so the lock goes and the channel falls back
generation = model.generation
after_job()
case.write_channel(CHANNEL, LOCK_CONFIG, lock_value(2048, 2, 2, cn0_minimum=255),
                   expect_error=False)
for _ in range(12):
    case.quiet_point(CHANNEL, signals, None, **LEVEL)
    if case.state(CHANNEL) == REACQUIRE and model.requested:
        break
assert case.state(CHANNEL) == REACQUIRE and model.requested
assert model.generation == (generation + 1) & 0xF
case.sync()
reacquire = case.expected_records(STATUS, CHANNEL)[-1][2]
assert reacquire[0] & 0xFF == REACQUIRE | model.generation << 4, reacquire
rate = reacquire[1]

# the request, from the first full-period dump in Reacquire, two periods after the deciding
# epoch because the dumps of the period under way are dropped
(request,) = case.model.engine.requests
dump = case.next_epoch(CHANNEL) - SAMPLES
dump_period, position = divmod(dump, SAMPLES)
assert request.channel == CHANNEL and dump_period & 0xFFFF == (reacquire[0] >> 16) + 2
reference = dump_period if position + 1 < SAMPLES else dump_period + 1
assert request.reference == reference and request.offset == (position + 1) % SAMPLES // 2
assert host_end - reference >= WRAP
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(engine.JOB_STATUS)

# the wait, with the channel coasting and the engine busy
while case.model.last_period + POLL_PERIODS < host_end:
    case.run_periods(POLL_PERIODS, signals, None, **LEVEL)
    case.quiet_point(CHANNEL, signals, None, **LEVEL)
    case.read(engine.JOB_STATUS)
    case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
    assert case.model.engine.run is host_run and case.state(CHANNEL) == REACQUIRE

# the host job drains and the channel's job runs
for _ in range(host_end - case.model.last_period + TERMS + 16):
    case.run_periods(1, signals, None, **LEVEL)
    case.sync()
    if case.expected_records(PEAKS, CHANNEL):
        break
case.sync()
(host,) = case.expected_records(PEAKS, HOST)
assert host[2][0] == 0 and host[2][3] == HOST_BLOCKS * HOST_TERMS, host
(record,) = case.expected_records(PEAKS, CHANNEL)
words = record[2]
channel_run = case.model.engine.finished_runs[-1]
first_capture = channel_run.first_period
assert channel_run.job.reference == reference
assert first_capture - reference >= WRAP and first_capture > host_end
assert words[0] == 0x10 | request.generation and words[1] == first_capture
assert words[3] == TERMS

# The best peak is the signal's code start at Q. A reference 65,536 periods later would
# put it several half chips lower, by the code Doppler over those periods.
doppler = engine.code_doppler(request.rate, LENGTH)
truth = float(satellite.code_phase(reference * SAMPLES)) % LENGTH
offset = (LENGTH - truth) * 2 % (2 * LENGTH)
late = (offset - WRAP * doppler / 2 ** 32) % (2 * LENGTH)
best = words[4] & 0xFFFF
assert words[4] >> 16 == 0
assert min(abs(best - offset), 2 * LENGTH - abs(best - offset)) <= 1, (best, offset)
assert min(abs(late - best), 2 * LENGTH - abs(late - best)) >= 4, (best, late)

# the automatic handoff arms from the peak projected from Q
carrier, code, arm = peak_handoff(words, request.rate, reference, 1, TERMS, LENGTH)
assert arm == model.regs[ARM_TIME] and carrier == model.regs[INIT_CARRIER_RATE]
assert code == model.regs[INIT_CODE_RATE]
assert (arm >> 16) == (words[1] + TERMS - 1 + 8) & 0xFFFF
assert case.state(CHANNEL) in (1, PULLIN)

# the channel arms where its registers say and pulls in
case.run_periods(12, signals, None, **LEVEL)
case.quiet_point(CHANNEL, signals, None, **LEVEL)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
for register in (ARM_TIME, INIT_CARRIER_RATE, INIT_CODE_RATE, INIT_CODE_PHASE,
                 INIT_DATA_STATES, INIT_PILOT_STATES):
    case.read_channel(CHANNEL, register)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)
assert case.state(CHANNEL) == PULLIN
states = [r[2][0] & 7 for r in case.expected_records(STATUS, CHANNEL)]
assert states == [1, TRACK, TRACK, REACQUIRE, 1, PULLIN], states
status_open(case.expected_records(STATUS, CHANNEL))
case.finish()

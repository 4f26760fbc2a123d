from common import (ARM_TIME, AUTO_HANDOFF, CHANNEL_STATUS, COMMAND, CONFIG, HANDOFF, HOST, IDLE,
                    INIT_CARRIER_RATE, INIT_CODE_PHASE, INIT_CODE_RATE, INIT_DATA_STATES,
                    INIT_PILOT_STATES, IRQ_LOCK_CHANGE, IRQ_SEARCH_DONE, IRQ_STATE_CHANGE,
                    IRQ_STATUS, NH_SYNC, PEAKS, PULLIN, REACQ_CONFIG, REACQ_THRESHOLD, REACQUIRE,
                    STATUS, STOP, TRACK, Case, config_value, epoch_signal, reacq_value,
                    reacquiring_channel, settle)
from dgnmodel import engine

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 68.0
CHANNEL = 2
ARMED_CHANNEL = 10
STATUS_MASK = 0x3FF7
EVENTS = IRQ_SEARCH_DONE | IRQ_STATE_CHANGE | IRQ_LOCK_CHANGE | 1 << 12 | 1 << 13
BLOCKS = 3
TERMS = 2
COHERENT = 5

case = Case(seed=23)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellite = epoch_signal(rng, LENGTH, 3100.0, 3 * SAMPLES // 8)
signals = [satellite]
model = case.model.channels[CHANNEL]
armed = case.model.channels[ARMED_CHANNEL]
case.write(REACQ_CONFIG, reacq_value(BLOCKS, TERMS, COHERENT, scale=1), expect_error=False)
case.write(REACQ_THRESHOLD, 10_000_000, expect_error=False)


def armed_handoff(carrier):
    """A handoff of the second channel that waits far ahead."""
    case.sync()
    period = case.model.last_period + 1000
    case.write_channel(ARMED_CHANNEL, ARM_TIME, (period & 0xFFFF) << 16 | 77,
                       expect_error=False)
    case.write_channel(ARMED_CHANNEL, INIT_CARRIER_RATE, carrier, expect_error=False)
    case.write_channel(ARMED_CHANNEL, COMMAND, HANDOFF, expect_error=False)


def lose_lock():
    """Removes the signal until the channel reacquires, then gives it back."""
    for _ in range(10):
        case.quiet_point(CHANNEL, [], CN0)
        if case.state(CHANNEL) == REACQUIRE:
            break
    assert case.state(CHANNEL) == REACQUIRE
    case.quiet_point(CHANNEL, signals, CN0)
    case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)


# a host job with automatic handoff of the armed channel, which a command hands off again
# before the job ends: the automatic handoff is dropped and the registers stay
case.write_channel(ARMED_CHANNEL, CONFIG, config_value(spacing=8, tp=1, records=0),
                   expect_error=False)
case.write_channel(ARMED_CHANNEL, INIT_CODE_PHASE, 0x0BAD_CAFE, expect_error=False)
armed_handoff(0x0001_0000)
start = reacquiring_channel(case, CHANNEL, satellite, SAMPLES + 500)
case.run_to(3 * SAMPLES + SAMPLES // 2, signals, CN0)
for address, data in engine.job_writes(first_bin=3000, bin_count=1, bin_step=0, first_block=11,
                                       block_count=2, replays=2, terms=2, threshold=4_000_000,
                                       reference=4, data_states=satellite.data_states,
                                       pilot_states=satellite.pilot_states):
    if address == engine.JOB_CONTROL:
        data |= AUTO_HANDOFF | ARMED_CHANNEL << 8
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.run_to(5 * SAMPLES + SAMPLES // 4, signals, CN0)
armed_handoff(0x0002_0000)
case.run_to(7 * SAMPLES + SAMPLES // 2, signals, CN0)
case.sync()
(host,) = case.expected_records(PEAKS, HOST)
assert host[2][0] == 0x10, host
for offset in (INIT_CARRIER_RATE, INIT_CODE_RATE, INIT_CODE_PHASE, ARM_TIME, INIT_DATA_STATES,
               INIT_PILOT_STATES):
    case.read_channel(ARMED_CHANNEL, offset)
case.read_channel(ARMED_CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=EVENTS)
case.write(IRQ_STATUS, EVENTS, expect_error=False)
assert case.state(ARMED_CHANNEL) == 1 and armed.regs[INIT_CARRIER_RATE] == 0x0002_0000
assert armed.regs[INIT_CODE_PHASE] == 0x0BAD_CAFE
assert [r[2][0] & 7 for r in case.expected_records(STATUS, ARMED_CHANNEL)] == [1, 1]

# the first reacquisition job is stopped in its second term
settle(case, CHANNEL, start, signals, CN0)
assert case.state(CHANNEL) == TRACK and model.lock.locked
generation = model.generation
lose_lock()
case.run_periods(COHERENT + 3, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read(engine.JOB_STATUS)
assert case.model.engine.status() & engine.STATUS_BUSY
case.write_channel(CHANNEL, COMMAND, STOP, expect_error=False)
case.sync()
stopped = case.expected_records(STATUS, CHANNEL)

# well past the end it would have had: no record, no SEARCH_DONE, no handoff
case.run_periods(COHERENT * TERMS + 6, signals, CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.sync()
assert case.state(CHANNEL) == IDLE and not case.expected_records(PEAKS, CHANNEL)
assert case.expected_records(STATUS, CHANNEL) == stopped
assert not case.model.host.irq_status & IRQ_SEARCH_DONE

# a new handoff, a second loss of lock and a second job, detected and handed off
case.write(IRQ_STATUS, EVENTS, expect_error=False)
start = reacquiring_channel(case, CHANNEL, satellite, case.signal_time + SAMPLES)
settle(case, CHANNEL, start, signals, CN0)
assert case.state(CHANNEL) == TRACK and model.lock.locked
lose_lock()
for _ in range(COHERENT * TERMS + 6):
    case.sync()
    if case.expected_records(PEAKS, CHANNEL):
        break
    case.run_periods(1, signals, CN0)
case.sync()
(record,) = case.expected_records(PEAKS, CHANNEL)
assert record[2][0] == 0x10 | (generation + 4) % 16, record
assert record[2][3] == COHERENT * TERMS, record
case.run_periods(8, signals, CN0)
case.quiet_point(CHANNEL, signals, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=EVENTS)
assert case.state(CHANNEL) == PULLIN
states = [r[2][0] & 7 for r in case.expected_records(STATUS, CHANNEL)]
assert states == ([1, PULLIN, NH_SYNC, TRACK, TRACK, REACQUIRE, IDLE]
                  + [1, PULLIN, NH_SYNC, TRACK, TRACK, REACQUIRE, 1, PULLIN]), states
case.finish()

from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, CODE_AIDING, IRQ_LOCK_CHANGE,
                    IRQ_SEARCH_DONE, IRQ_STATE_CHANGE, IRQ_STATUS, OBSERVABLES, PEAKS, PULLIN,
                    REACQ_CONFIG, REACQ_THRESHOLD, REACQUIRE, STATUS, TRACK, Case, epoch_signal,
                    pull_in, reacq_value, reacquiring_channel)
from dgnmodel import engine
from dgnmodel.signal import carrier_rate_word

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 68.0
STATUS_MASK = 0x3FF7
EVENTS = IRQ_SEARCH_DONE | IRQ_STATE_CHANGE | IRQ_LOCK_CHANGE | 1 << 8 | 1 << 9 | 1 << 13
BLOCKS = 3
TERMS = 2
COHERENT = 2
HOST_PERIODS = 12

# three channels whose epochs lie a quarter period apart and clear of the period start,
# where a job ends and the engine's request slot frees
CHANNELS = {3: (2300.0, SAMPLES // 4), 7: (-1700.0, SAMPLES // 2),
            12: (900.0, 3 * SAMPLES // 4)}

case = Case(seed=37)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = {channel: epoch_signal(rng, LENGTH, doppler, position)
              for channel, (doppler, position) in CHANNELS.items()}
everything = list(satellites.values())
models = {channel: case.model.channels[channel] for channel in CHANNELS}

case.write(REACQ_CONFIG, reacq_value(BLOCKS, TERMS, COHERENT, scale=1), expect_error=False)
case.write(REACQ_THRESHOLD, 10_000_000, expect_error=False)
starts = {channel: reacquiring_channel(case, channel, satellite, SAMPLES + 500)
          for channel, satellite in satellites.items()}
case.run_to(max(start.arm_sample for start in starts.values()) + 40 * SAMPLES, everything, CN0)
for _ in range(30):
    if all(case.state(c) == TRACK and models[c].lock.locked for c in CHANNELS):
        break
    case.run_periods(1, everything, CN0)
assert all(case.state(c) == TRACK and models[c].lock.locked for c in CHANNELS)
for channel in CHANNELS:
    case.quiet_point(channel, everything, CN0)
    pull_in(case, channel)

# a host job holds the engine while the three lose their signals together
first = min(CHANNELS)
case.quiet_point(first, everything, CN0)
for address, data in engine.job_writes(first_bin=0, bin_count=1, block_count=8, replays=4,
                                       terms=HOST_PERIODS // 2, threshold=0xFFFF_FFFF,
                                       reference=case.model.last_period):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
for _ in range(10):
    case.run_periods(1, [], CN0)
    if all(case.state(c) == REACQUIRE for c in CHANNELS):
        break
assert all(case.state(c) == REACQUIRE for c in CHANNELS)
case.run_periods(1, [], CN0)
case.quiet_point(first, [], CN0)
waiting = [c for c in CHANNELS if models[c].requested]
assert len(waiting) == 1 and len(case.model.engine.requests) == 1
for channel in CHANNELS:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(engine.JOB_STATUS)

# the lanes coast on the aiding, one channel with new aiding from its next coast job
moved = max(CHANNELS)
case.quiet_point(moved, [], CN0)
case.write_channel(moved, CARRIER_AIDING, carrier_rate_word(CHANNELS[moved][0] + 40.0),
                   expect_error=False)
case.write_channel(moved, CODE_AIDING, 9000, expect_error=False)
case.write_channel(moved, AIDING_COMMIT, 0, expect_error=False)
case.run_periods(2, [], CN0)
case.tic_on(case.next_epoch(first) + SAMPLES // 8, [], CN0)
case.run_periods(1, [], CN0)

# the signals return, and every channel's job runs in turn, then hands it off
for _ in range(HOST_PERIODS + 3 * COHERENT * TERMS + 12):
    case.sync()
    if all(case.expected_records(PEAKS, c) for c in CHANNELS):
        break
    case.run_periods(1, everything, CN0)
case.run_periods(10, everything, CN0)
case.quiet_point(first, everything, CN0)
for channel in CHANNELS:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=EVENTS)

case.sync()
peaks = {c: case.expected_records(PEAKS, c) for c in CHANNELS}
assert all(len(records) == 1 and records[0][2][0] & 0x10 for records in peaks.values()), peaks
order = sorted(CHANNELS, key=lambda c: peaks[c][0][2][1])
assert order[0] == waiting[0]
starts = [peaks[c][0][2][1] for c in order]
assert all(later - earlier >= COHERENT * TERMS for earlier, later in zip(starts, starts[1:]))
assert case.expected_count(OBSERVABLES) == 3
for channel in CHANNELS:
    states = [record[2][0] & 7 for record in case.expected_records(STATUS, channel)]
    assert states[-3:] == [REACQUIRE, 1, PULLIN] or states[-4:-1] == [REACQUIRE, 1, PULLIN], states
case.finish()

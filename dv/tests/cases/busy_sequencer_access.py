from common import (ARMED, CHANNEL_STATUS, COMMAND, FIFO_LEVEL, HANDOFF, IDLE, IRQ_STATUS, MASK32,
                    NH_SYNC, PULLIN, PULLIN_CONFIG, SAMPLE_POS, STATUS, STOP, SYNC_CONFIG,
                    SYNC_THRESHOLD, TRACK, Case, channel_register, config_value, loop_gains,
                    prepare_handoff, pullin_value, sync_value)
from dgnmodel import engine
from dgnmodel.signal import Signal

# the shortest code the suite runs sixteen channels on
LENGTH = 300
SHORT_CYCLE = 290
SAMPLES = 4 * LENGTH
CN0 = 50.0
ROUNDS = 64
LEAD_LINES = 20
# the model holds four samples ahead of its blanker, so the epoch sample is
# processed one line after the four of look-ahead
MODEL_LINES = 5
STATUS_MASK = 0x3FF7

case = Case(seed=13)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)

# one code phase for every satellite, so every channel has its epoch on the same sample
phase = rng.uniform(0, LENGTH)
satellites = [Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                     length=LENGTH, short_cycle=SHORT_CYCLE, code_phase=phase,
                     doppler=rng.uniform(-500, 500), carrier_phase=rng.random(),
                     data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                     symbols=[rng.choice((-1, 1)) for _ in range(8)])
              for _ in range(16)]
CONFIG = config_value(tp=1, pullin=1, records=1, loop=1, carrier_aided=1)
gains = loop_gains(SAMPLES, tp=1, costas_hz=50.0)


def setup(channel):
    # even channels reach NH sync after a short pull-in, odd ones stay in pull-in
    fll, costas = (3, 4) if channel % 2 == 0 else (60, 120)
    return gains + ((PULLIN_CONFIG, pullin_value(fll, costas)), (SYNC_CONFIG, sync_value(4)),
                    (SYNC_THRESHOLD, 1 << 20))


def start(channel, earliest):
    arm = prepare_handoff(case, channel, satellites[channel], earliest, CONFIG,
                          status_interval=1, coefficients=setup(channel))
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
    return arm.arm_sample


arms = {start(channel, SAMPLES + 100) for channel in range(16)}
assert len(arms) == 1, arms
case.idle(300)
case.run_to(case.line + 8 * SAMPLES, satellites, CN0)


def snapshot():
    values = {channel: case.model.read(channel_register(channel, CHANNEL_STATUS))[0]
              for channel in range(16)}
    values["irq"] = case.model.read(IRQ_STATUS)[0]
    return values


def stable(before, key, address, mask):
    """Reads a register, comparing only the bits the epoch left as they were in the model,
    because the block may not have reached the epoch's results yet."""
    now = case.model.read(address)[0]
    case.read(address, mask=mask & ~(before[key] ^ now) & MASK32)


stopped = None
states = []
for index in range(ROUNDS):
    # every channel that runs dumps on this sample
    running = [channel for channel in range(16) if case.state(channel) in (PULLIN, NH_SYNC)]
    epoch = case.next_epoch(running[0])
    while case.line_of(epoch) - LEAD_LINES < case.line:
        case.run_to(case.line_of(epoch) + 40, satellites, CN0)
        epoch = case.next_epoch(running[0])
    for channel in range(16):
        if case.model.channels[channel].state not in (IDLE, ARMED):
            assert abs(case.next_epoch(channel) - epoch) <= 2, channel
    states.append(sorted(case.state(channel) for channel in range(16)))

    # a stop and a handoff every fourth round, the stopped channel's restart in the next
    commands = index % 4 == 0
    armed = index // 4 % 16
    stopping = (armed + 5 + index // 16) % 16
    case.run_to(case.line_of(epoch) - LEAD_LINES, satellites, CN0)
    case.sync()
    before = snapshot()
    first = len(case.expected)

    # a sweep over the sixteen dumps and their loop jobs, to about 2,000 clocks after the
    # epoch sample
    offset = 131 * index % 2000
    case.run_to(case.line_of(epoch) + MODEL_LINES + offset // 10, satellites, CN0)
    case.sync()
    if offset % 10:
        case.wait(offset % 10)
    for channel in (armed, stopping) if commands else ():
        old = [record for record in case.expected[first:] if record[1] == channel]
        case.optional(old)

    case.read(IRQ_STATUS, mask=0)
    stable(before, "irq", IRQ_STATUS, 1 << 5 | 1 << 6 | 1 << 8 | 1 << 9)
    case.read(SAMPLE_POS, mask=0)
    case.read(FIFO_LEVEL, mask=0)
    case.read(engine.JOB_STATUS)

    # the stopped channel of the last round starts again on the common epoch
    restart = [stopped] if index % 4 == 1 else []
    for channel in ([armed] if commands else []) + restart:
        prepare_handoff(case, channel, satellites[channel], epoch + SAMPLES // 2, CONFIG,
                        status_interval=1, coefficients=setup(channel))

    count = len(case.expected)
    if commands:
        case.write_channel(armed, COMMAND, HANDOFF, expect_error=False)
    for channel in range(16):
        stable(before, channel, channel_register(channel, CHANNEL_STATUS), STATUS_MASK)
        if channel == 8 and commands:
            case.write_channel(stopping, COMMAND, STOP, expect_error=False)
    for channel in restart:
        case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
    case.read(IRQ_STATUS, mask=0)

    # the idle record repeats the rates of the latest status record, which may be the one
    # still in flight
    idle = [record for record in case.expected[count:]
            if record[1] == stopping and record[2][0] & 7 == IDLE]
    if commands:
        assert len(idle) == 1, idle
        stopped = stopping
        statuses = case.expected_records(STATUS, stopping)
        if len(statuses[-2]) > 4:
            earlier = statuses[-3]
            for word in (1, 2):
                idle[0][3][word] &= ~(idle[0][2][word] ^ earlier[2][word]) & MASK32
    case.run_to(case.line + SAMPLES // 2, satellites, CN0)

# the block still answers and every channel still runs
case.run_to(case.line + 4 * SAMPLES, satellites, CN0)
case.quiet_point(0, satellites, CN0)
for channel in range(16):
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.run_to(case.line + 300, satellites, CN0)

busy = [sum(1 for state in round_states if state in (PULLIN, NH_SYNC)) for round_states in states]
assert min(busy) >= 14 and busy.count(16) >= ROUNDS // 4, busy
assert any(NH_SYNC in round_states for round_states in states)
assert all(case.state(channel) in (PULLIN, NH_SYNC, TRACK) or channel == stopped
           for channel in range(16))
case.finish()

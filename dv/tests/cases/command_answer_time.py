from common import (CARRIER_AIDING, CHANNEL_STATUS, COMMAND_CLOCKS, COMMAND_OUTCOME,
                    COMMAND_PENDING, HANDOFF, IDLE, ARMED, IRQ_STATUS, MASK32, NH_SYNC, PULLIN,
                    PULLIN_CONFIG, SYNC_CONFIG, SYNC_THRESHOLD, TRACK, Case, channel_register,
                    config_value, loop_gains, prepare_handoff, pullin_value, sync_value)
from dgnmodel.signal import Signal

# the shortest code at which the loop results of sixteen channels are never late
LENGTH = 403
SHORT_CYCLE = 390
SAMPLES = 4 * LENGTH
CN0 = 50.0
ROUNDS = 40
LEAD_LINES = 20
# the model holds four samples ahead of its blanker, so the epoch sample is
# processed one line after the four of look-ahead
MODEL_LINES = 5
ANSWER_CLOCKS = 48
STATUS_MASK = 0x3FF7

case = Case(seed=17)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)
case.limit(ANSWER_CLOCKS)

# one code phase for every satellite, so every channel dumps on the same sample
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


for channel in range(16):
    prepare_handoff(case, channel, satellites[channel], SAMPLES + 100, CONFIG,
                    status_interval=1, coefficients=setup(channel))
for channel in range(16):
    case.write_channel(channel, 0, HANDOFF, expect_error=False)
case.idle(300)
case.run_to(case.line + 8 * SAMPLES, satellites, CN0)


def snapshot():
    return {channel: case.model.read(channel_register(channel, CHANNEL_STATUS))[0]
            for channel in range(16)}


busy = []
armed = ()
for index in range(ROUNDS):
    running = [channel for channel in range(16) if case.state(channel) in (PULLIN, NH_SYNC)]
    epoch = case.next_epoch(running[0])
    while case.line_of(epoch) - LEAD_LINES < case.line:
        case.run_to(case.line_of(epoch) + 40, satellites, CN0)
        epoch = case.next_epoch(running[0])
    busy.append(sum(1 for channel in range(16) if case.state(channel) in (PULLIN, NH_SYNC)))

    # two channels next to each other, so that both can sit on one lane or on both
    first = (2 * index + index // 8) % 16
    second = (first + 1 + index % 2 * 7) % 16
    aided = (first + 4) % 16
    case.run_to(case.line_of(epoch) - LEAD_LINES, satellites, CN0)
    case.sync()
    before = snapshot()
    records = len(case.expected)

    # the commands land from the epoch's dumps to the end of its loop jobs
    offset = 53 * index % 2000
    case.run_to(case.line_of(epoch) + MODEL_LINES + offset // 10, satellites, CN0)
    case.sync()
    for channel in (first, second):
        # what the model made of the epoch may still be in flight for a commanded channel
        case.optional([record for record in case.expected[records:] if record[1] == channel])
        prepare_handoff(case, channel, satellites[channel], epoch + SAMPLES // 2, CONFIG,
                        status_interval=1, coefficients=setup(channel))
    if offset % 10:
        case.wait(offset % 10)

    # back to back: an aiding write, the two commands, then each command carried out
    case.write_channel(aided, CARRIER_AIDING, rng.randrange(-3000, 3000), expect_error=False)
    case.write_channel(first, 0, HANDOFF, expect_error=False)
    case.write_channel(second, 0, HANDOFF, expect_error=False)
    for channel in (first, second):
        case.poll(channel_register(channel, CHANNEL_STATUS), COMMAND_PENDING | COMMAND_OUTCOME,
                  COMMAND_CLOCKS)
        assert case.state(channel) == ARMED
    case.read_channel(aided, CARRIER_AIDING)
    # the last round's channels arm on the sample after this epoch, which the reads race
    for channel in range(16):
        if channel in (first, second) + armed:
            continue
        now = case.model.read(channel_register(channel, CHANNEL_STATUS))[0]
        case.read_channel(channel, CHANNEL_STATUS,
                          mask=STATUS_MASK & ~(before[channel] ^ now) & MASK32)
    armed = (first, second)
    case.run_to(case.line + SAMPLES // 2, satellites, CN0)

case.run_to(case.line + 4 * SAMPLES, satellites, CN0)
case.quiet_point(0, satellites, CN0)
for channel in range(16):
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=1 << 8 | 1 << 9)
case.run_to(case.line + 300, satellites, CN0)

assert min(busy) >= 14, busy
assert all(case.state(channel) in (PULLIN, NH_SYNC, TRACK) for channel in range(16))
assert not any(case.state(channel) == IDLE for channel in range(16))
case.finish()

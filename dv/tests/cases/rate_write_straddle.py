from common import (CHANNEL_STATUS, CORRELATION, HANDOFF, IRQ_STATUS, MASK32, RATE_CARRIER,
                    RATE_CODE, SAMPLE_POS, Case, channel_register, config_value, prepare_handoff)
from dgnmodel.signal import Signal

LENGTH = 300
SHORT_CYCLE = 290
SAMPLES = 4 * LENGTH
CN0 = 50.0
ROUNDS = 40
LEAD = 16
BEFORE = 5
AFTER = 2
POLL_CLOCKS = 600
STATUS_MASK = 0x3FF7

case = Case(seed=41)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)


def satellite(phase):
    return Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                  length=LENGTH, short_cycle=SHORT_CYCLE, code_phase=phase,
                  doppler=rng.uniform(-500, 500), carrier_phase=rng.random(),
                  data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                  symbols=[rng.choice((-1, 1)) for _ in range(8)])


# two written channels dump on one sample; two others are handed off half a period away
phase = rng.uniform(0, LENGTH)
WRITTEN = (2, 10)
HANDED = (4, 12)
satellites = {channel: satellite(phase) for channel in WRITTEN}
satellites.update({channel: satellite((phase + LENGTH / 2) % LENGTH) for channel in HANDED})
signals = list(satellites.values())
CONFIG = config_value(spacing=8, tp=1, records=1, loop=0)
for channel, signal in satellites.items():
    prepare_handoff(case, channel, signal, SAMPLES + 100, CONFIG)
    case.write_channel(channel, 0, HANDOFF, expect_error=False)
case.run_periods(4, signals, CN0)


def raw(line, text):
    case.operations.append("%d %s" % (line, text))


# Each round waits for SAMPLE_POS to show a sample a few before or after the written
# channels' epoch, then 0 to 9 clocks more, and writes RATE_CODE. A write that completes
# before the epoch's frame is applied at that epoch, one after it at the next, so the
# lane's rate words meet the epoch's frame from either side as the offset moves.
for index in range(ROUNDS):
    epoch = case.next_epoch(WRITTEN[0])
    if case.line_of(epoch) - LEAD - 4 < case.line:
        case.run_to(case.line_of(epoch) + 40, signals, CN0)
        epoch = case.next_epoch(WRITTEN[0])
    assert case.next_epoch(WRITTEN[1]) == epoch
    case.run_to(case.line_of(epoch) - LEAD, signals, CN0)
    case.sync()
    before = index % 2 == 0
    line = max(case.line - 1, 0)
    rates = {channel: (rng.randint(-300_000, 300_000) & MASK32,
                       (1 << 30) + rng.randint(-4000, 4000)) for channel in WRITTEN}
    for channel in WRITTEN:
        case.write_channel(channel, RATE_CARRIER, rates[channel][0], expect_error=False)

    target = epoch - BEFORE if before else epoch + AFTER
    raw(line, "POLL %03x %08x %08x %d" % (SAMPLE_POS, target % SAMPLES, 0xFFFF, POLL_CLOCKS))
    if index // 2 % 10:
        raw(line, "WAIT %d" % (index // 2 % 10))
    for channel in WRITTEN:
        raw(line, "W %03x %08x" % (channel_register(channel, RATE_CODE), rates[channel][1]))
    handed = HANDED[index % 2]
    if before:
        for channel in WRITTEN:
            assert not case.model.write(channel_register(channel, RATE_CODE), rates[channel][1])
    else:
        # the model takes the write once the epoch sample has been processed
        case.run_to(case.line_of(epoch + 8), signals, CN0)
        case.sync()
        assert case.model.last_position != epoch % SAMPLES
        for channel in WRITTEN:
            assert not case.model.write(channel_register(channel, RATE_CODE), rates[channel][1])
        case._collect()

    # a handoff of a channel on the other half of the period, its lane words close behind
    prepare_handoff(case, handed, satellites[handed], epoch + SAMPLES // 4, CONFIG)
    case.write_channel(handed, 0, HANDOFF, expect_error=False)
    case.run_to(case.line_of(epoch) + SAMPLES // 2, signals, CN0)

case.run_periods(3, signals, CN0)
case.quiet_point(WRITTEN[0], signals, CN0)
for channel in WRITTEN + HANDED:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=1 << 8 | 1 << 9)
assert case.expected_count(CORRELATION) >= 2 * ROUNDS
case.finish()

from common import (CHANNEL_STATUS, CORRELATION, IRQ_SAMPLE_GAP, IRQ_STATUS, LATENCY_LINES,
                    MASK32, OBSERVABLES, PERIOD_COUNT, SAMPLE_POS, Case, config_value, hand_off,
                    random_signal)
from dgnmodel.signal import generate

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
LOOK_AHEAD = 4
RESET_LINES = 30
FLOWING = 40

# samples that may still be in the crossing when the reset starts
IN_FLIGHT = range(LATENCY_LINES - LOOK_AHEAD + 1)


def scenario(lost):
    """The whole case with `lost` samples flushed from the crossing."""
    case = Case()
    rng = case.rng
    case.idle(30)
    case.setup_codes(length=LENGTH, short_cycle=1000)
    satellites = [random_signal(rng, LENGTH) for _ in range(3)]
    for channel, satellite in zip((0, 7, 11), satellites):
        hand_off(case, channel, satellite, SAMPLES + 400 * channel,
                 config_value(spacing=rng.randint(4, 16), tp=1, records=1))
    case.idle(400)
    case.run_to(case.line + 3 * SAMPLES + 1500, satellites, CN0)
    case.tic()
    case.run_to(case.line + 1500, satellites, CN0)

    # samples run straight into the reset and keep coming while it is held
    i, q = generate(FLOWING + RESET_LINES, satellites, start=case.signal_time, cn0=CN0,
                    seed=rng.getrandbits(32))
    case.signal_time += FLOWING + RESET_LINES
    for index in range(FLOWING):
        if index < FLOWING - lost:
            case.sample(i[index], q[index])
        else:
            case.lost_sample(i[index], q[index])
    case.fe_reset_flowing(RESET_LINES, zip(i[FLOWING:], q[FLOWING:]))
    case.sync()
    case.model.fe_reset()
    case.idle(6)

    case.read(SAMPLE_POS)
    case.read(PERIOD_COUNT)
    case.read(IRQ_STATUS, mask=IRQ_SAMPLE_GAP)
    case.write(IRQ_STATUS, IRQ_SAMPLE_GAP, expect_error=False)
    case.read(IRQ_STATUS, mask=IRQ_SAMPLE_GAP)
    case.run_to(case.line + 2 * SAMPLES + 700, satellites, CN0)
    case.tic()
    case.run_to(case.line + SAMPLES, satellites, CN0)
    case.idle(30)
    case.read(SAMPLE_POS)
    for channel in (0, 7, 11):
        case.read_channel(channel, CHANNEL_STATUS)
    case.run_to(case.line + SAMPLES, satellites, CN0)
    case.idle(200)
    case.sync()
    return case


def common_mask(word, mask, other):
    return mask & ~(word ^ other) & MASK32


runs = [scenario(lost) for lost in IN_FLIGHT]
case = runs[0]
for other in runs[1:]:
    assert other.lines == case.lines

    # reads keep the bits that every count of lost samples agrees on
    for index, (mine, theirs) in enumerate(zip(case.operations, other.operations)):
        words, other_words = mine.split(), theirs.split()
        assert words[:3] == other_words[:3]
        if words[1] == "R":
            mask = common_mask(int(words[3], 16), int(words[4], 16), int(other_words[3], 16))
            words[4] = "%08x" % mask
            case.operations[index] = " ".join(words)

    # records pair up within each type and source
    for key in {(record[0], record[1]) for record in case.expected}:
        mine = [record for record in case.expected if (record[0], record[1]) == key]
        theirs = [record for record in other.expected if (record[0], record[1]) == key]
        assert len(mine) == len(theirs), key
        for record, twin in zip(mine, theirs):
            record[3] = [common_mask(word, mask, other_word)
                         for word, mask, other_word in zip(record[2], record[3], twin[2])]

# the records before the reset stay exact, and the reset leaves the channels in place
correlation = case.expected_records(CORRELATION)
assert sum(record[3] == [MASK32] * 14 for record in correlation) >= 4
assert all(record[3][:2] == [MASK32] * 2 for record in correlation)
assert case.expected_count(OBSERVABLES) == 6
case.finish()

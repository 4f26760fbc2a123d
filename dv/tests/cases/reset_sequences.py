from common import (CORRELATION, ID, IRQ_SAMPLE_GAP, IRQ_STATUS, PERIOD_COUNT, SAMPLE_POS, Case,
                    config_value, hand_off, random_signal)

LENGTH = 256
SAMPLES = 4 * LENGTH
CN0 = 45.0

case = Case()
rng = case.rng
satellites = [random_signal(rng, LENGTH, short_cycle=LENGTH) for _ in range(2)]


def start():
    """Codes and two channels from the block's current sample count."""
    case.setup_codes(length=LENGTH, short_cycle=LENGTH)
    offset = case.signal_time
    for channel, satellite in zip((3, 12), satellites):
        hand_off(case, channel, satellite, offset + SAMPLES // 2 + 10 * channel,
                 config_value(spacing=rng.randint(4, 16), tp=1, records=1),
                 block_offset=-offset)
    case.idle(200)


def counters(gap):
    case.idle(20)
    case.read(SAMPLE_POS)
    case.read(PERIOD_COUNT)
    case.read(IRQ_STATUS, mask=IRQ_SAMPLE_GAP)
    if gap:
        case.write(IRQ_STATUS, IRQ_SAMPLE_GAP, expect_error=False)


def core_reset_flowing(clocks, flowing_lines):
    """A core reset with samples presented in its middle; the ends of the reset stay quiet,
    where the specification leaves open which samples are taken."""
    case.idle(60)
    case.core_reset(clocks)
    case.idle(6)
    for _ in range(flowing_lines):
        case.lost_sample(rng.randint(-8, 7), rng.randint(-8, 7))
    case.idle(clocks // 10 - 6 - flowing_lines + 25)
    case.read(ID, expect_error=False)
    counters(False)


case.idle(30)
start()
case.signal(3 * SAMPLES + 500, satellites, CN0)

# samples presented while the core is held in reset never count
core_reset_flowing(600, 40)
start()
case.signal(3 * SAMPLES + 300, satellites, CN0)
counters(False)

# a short front-end reset right after a core reset ends
case.idle(60)
case.core_reset(40)
case.fe_reset(8, quiet_before=8, quiet_after=20)
case.read(ID, expect_error=False)
counters(True)
start()
case.signal(3 * SAMPLES + 300, satellites, CN0)
counters(False)

# front-end resets back to back in traffic, the second one the shortest allowed
case.fe_reset(12, quiet_before=20, quiet_after=2)
case.fe_reset(8, quiet_before=0, quiet_after=20)
counters(True)
case.signal(SAMPLES + 200, satellites, CN0)
counters(False)

# a front-end reset inside a core reset, samples presented before, under and after it
case.idle(60)
case.core_reset(600)
case.idle(4)
for _ in range(6):
    case.lost_sample(rng.randint(-8, 7), rng.randint(-8, 7))
case.fe_reset_flowing(10, ((rng.randint(-8, 7), rng.randint(-8, 7)) for _ in range(10)))
for _ in range(30):
    case.lost_sample(rng.randint(-8, 7), rng.randint(-8, 7))
case.idle(60 - 50 + 25)
case.read(ID, expect_error=False)
counters(False)
start()
case.signal(3 * SAMPLES + 300, satellites, CN0)
counters(False)

# a core reset long enough to fill the sample FIFO several times over
core_reset_flowing(4000, 300)
start()
case.signal(3 * SAMPLES + 300, satellites, CN0)
counters(False)

case.sync()
assert case.expected_count(CORRELATION) >= 10, case.expected_count(CORRELATION)
case.finish()

from common import (BLANK_CONFIG, BLANK_COUNT, CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS,
                    CODE_COEF0, CORRELATION, HIST_I0, HIST_Q0, HIST_WINDOW, Case, config_value,
                    hand_off, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
NOISE = 1.5
THRESHOLD = 7
HOLD = 12
WINDOW = 8192
LOOK_AHEAD = 4
COEFFICIENTS = ((CARRIER_COEF0, 3_200_000), (CARRIER_COEF1, 36_000), (CODE_COEF0, 100_000_000))

# dme-like pairs: 3.5 us pulses 12 us apart, a pair every 2,600 samples
PULSE = 143
PAIR_SPACING = 491
DME = tuple((start + offset, PULSE, 7.5) for start in range(3000, 60000, 2600)
            for offset in (0, PAIR_SPACING))

# weak tone below the threshold, and strong bursts of another tone
WEAK_TONE = (1.21e6, 2.0, 0.1)
STRONG_TONE = (-3.3e6, 9.0, 0.4)

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
blank_config = THRESHOLD | HOLD << 8
case.write(BLANK_CONFIG, blank_config, expect_error=False)
case.write(HIST_WINDOW, WINDOW, expect_error=False)
channels = (0, 5, 12)
satellites = [random_signal(rng, LENGTH) for _ in channels]
for channel, satellite in zip(channels, satellites):
    closed = int(channel == 12)
    hand_off(case, channel, satellite, SAMPLES + 200 * channel,
             config_value(spacing=rng.randint(4, 16), tp=1, records=1, loop=closed,
                          carrier_aided=closed),
             coefficients=COEFFICIENTS if closed else ())
case.idle(400)
case.read(BLANK_CONFIG)
case.read(HIST_WINDOW)


def run(count, **interference):
    case.signal(count, satellites, CN0, noise_sigma=NOISE, **interference)


def clean(count, **interference):
    """Runs on until no recent sample has reached the threshold, then pauses the port."""
    run(count, **interference)
    threshold = blank_config & 0xF
    tail = HOLD + 2 * LOOK_AHEAD + 16
    while threshold and any(max(abs(i), abs(q)) >= threshold
                            for i, q in case.fed_values[-tail:]):
        run(tail, **interference)
    case.idle(30)


def read_histogram(**interference):
    """Reads both histograms well inside a window, so no window ends during the reads."""
    case.sync()
    while not 300 <= case.model.front.window_fill <= WINDOW - 400:
        run(200, **interference)
        case.sync()
    for base in (HIST_I0, HIST_Q0):
        for index in range(9):
            case.read(base + 4 * index, expect_error=False)


# pulse pairs with blanking on
run(2 * SAMPLES, pulses=DME)
read_histogram(pulses=DME)
clean(SAMPLES, pulses=DME)
case.read(BLANK_COUNT)
run(SAMPLES, pulses=DME)
read_histogram(pulses=DME)
clean(SAMPLES // 2, pulses=DME)
case.read(BLANK_COUNT)
case.write(BLANK_COUNT, 0, expect_error=False)
case.read(BLANK_COUNT)

# a weak tone passes, strong bursts of a second tone are blanked
for _ in range(3):
    run(SAMPLES - 400, cw=(WEAK_TONE,))
    run(300, cw=(WEAK_TONE, STRONG_TONE))
    run(100, cw=(WEAK_TONE,))
read_histogram(cw=(WEAK_TONE,))
clean(500, cw=(WEAK_TONE,))
case.read(BLANK_COUNT)

# blanking off: the pulses reach the correlators and the count holds
blank_config = 0
case.write(BLANK_CONFIG, blank_config, expect_error=False)
run(2 * SAMPLES, pulses=DME)
read_histogram(pulses=DME)
clean(SAMPLES // 2, pulses=DME)
case.read(BLANK_COUNT)

# on again with a short hold
blank_config = THRESHOLD - 1 | 2 << 8
case.write(BLANK_CONFIG, blank_config, expect_error=False)
run(2 * SAMPLES, pulses=DME, cw=(WEAK_TONE,))
clean(SAMPLES // 2, pulses=DME, cw=(WEAK_TONE,))
case.read(BLANK_COUNT)
for channel in channels:
    case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)

case.sync()
assert case.model.front.blank_count > 0
assert case.expected_count(CORRELATION) >= 3 * 10
case.finish()

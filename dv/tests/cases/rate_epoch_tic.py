from common import (CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CODE_COEF0, CORRELATION,
                    IRQ_LOOP_LATE, IRQ_STATUS, IRQ_TIC_LATCHED, IRQ_TIC_OVERRUN, OBSERVABLES,
                    RATE_CARRIER, RATE_CODE, Case, config_value, hand_off)
from dgnmodel.signal import Signal, carrier_rate_word, code_rate_word

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
COEFFICIENTS = ((CARRIER_COEF0, 3_200_000), (CARRIER_COEF1, 36_000), (CODE_COEF0, 100_000_000))

# a write lands this many lines before or after the frame of the epoch sample
MARGIN = 40

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# epochs near positions 1000, 2200 and 3400, so the events of one period never overlap
early, late, closed = 0, 9, 5
satellites = {}
for channel, chips in ((early, 250), (late, 550), (closed, 850)):
    satellites[channel] = Signal((0x1FFF, rng.randrange(1, 0x2000)),
                                 (0x1FFF, rng.randrange(1, 0x2000)), length=LENGTH,
                                 short_cycle=1000, code_phase=LENGTH - chips,
                                 doppler=rng.uniform(-3000, 3000), carrier_phase=rng.random(),
                                 data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                                 symbols=[rng.choice((-1, 1)) for _ in range(8)])
signals = list(satellites.values())
for channel, satellite in satellites.items():
    loop = int(channel == closed)
    hand_off(case, channel, satellite, SAMPLES + 100,
             config_value(spacing=rng.randint(4, 16), tp=1, records=1, loop=loop,
                          carrier_aided=loop),
             coefficients=COEFFICIENTS if loop else ())
case.idle(500)
case.run_to(case.line + 2 * SAMPLES + 3600, signals, CN0)


def new_rates(channel):
    """Rates near the signal's own, far enough apart to move phase and fraction."""
    doppler = satellites[channel].doppler + rng.choice((-1, 1)) * rng.uniform(50, 400)
    case.write_channel(channel, RATE_CARRIER, carrier_rate_word(doppler) & 0xFFFFFFFF,
                       expect_error=False)
    case.write_channel(channel, RATE_CODE, code_rate_word(doppler), expect_error=False)


# one tic a period on or beside an epoch sample, with the early channel's rate written well
# before its epoch frame and the late channel's well after its own
schedule = [(early, -1), (late, 0), (closed, 1), (early, 0), (late, 1), (closed, -1),
            (early, 1), (late, -1), (closed, 0)]
for target, offset in schedule:
    epochs = {channel: case.next_epoch(channel) for channel in satellites}
    events = [(case.line_of(epochs[early]) - MARGIN, "early"),
              (case.line_of(epochs[target] + offset) - 3, "tic"),
              (case.line_of(epochs[late]) + MARGIN, "late")]
    for line, event in sorted(events):
        case.run_to(line, signals, CN0)
        if event == "tic":
            case.tic()
        else:
            new_rates(early if event == "early" else late)
    case.run_to(case.line_of(epochs[closed]) + MARGIN, signals, CN0)

case.read(IRQ_STATUS, mask=IRQ_TIC_LATCHED | IRQ_TIC_OVERRUN | IRQ_LOOP_LATE)
for channel in satellites:
    case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)
case.run_to(case.line + SAMPLES // 2, signals, CN0)

assert case.expected_count(OBSERVABLES) == 3 * len(schedule)
assert case.expected_count(CORRELATION) >= 3 * (len(schedule) + 1)
case.finish()

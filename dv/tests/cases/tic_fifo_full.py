from common import (FIFO_DATA, FIFO_LEVEL, IRQ_FIFO_OVERFLOW, IRQ_STATUS, IRQ_TIC_LATCHED,
                    IRQ_TIC_OVERRUN, OBSERVABLES, RECORD_DROPS, Case, config_value, hand_off,
                    random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
TIC_SPACING = 1500
RECORD_WORDS = 7
FIFO_WORDS = 1024
WATCHED = IRQ_FIFO_OVERFLOW | IRQ_TIC_LATCHED | IRQ_TIC_OVERRUN

case = Case()
rng = case.rng
model = case.model
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = [random_signal(rng, LENGTH) for _ in range(16)]
for channel, satellite in enumerate(satellites):
    hand_off(case, channel, satellite, SAMPLES + 120 * channel, config_value(records=0))
case.idle(400)
case.signal(2 * SAMPLES + 1000 - case.signal_time, satellites, CN0)
case.sync()
assert all(channel.state == 4 for channel in model.channels)

# the reader stops on an empty fifo, so only observables fill it from here on
case.idle(300)
case.reader(False)
first = len(case.expected)


def tic_and_check(level, drops):
    case.write(IRQ_STATUS, WATCHED, expect_error=False)
    case.tic()
    case.signal(TIC_SPACING, satellites, CN0)
    case.read(FIFO_LEVEL)
    case.read(RECORD_DROPS)
    case.read(IRQ_STATUS, mask=WATCHED)
    assert len(model.host.fifo) == level and model.host.record_drops == drops, \
        "fifo holds %d words after %d drops" % (len(model.host.fifo), model.host.record_drops)


def pop(count):
    for _ in range(count):
        case.read(FIFO_DATA, expect_error=False)


# nine tics of sixteen records leave sixteen words free
for tic in range(9):
    tic_and_check(112 * (tic + 1), 0)

# two records fit and fourteen are dropped whole, leaving two words free
tic_and_check(1022, 14)

# no record fits the two words
tic_and_check(1022, 30)

# after five words are read one record fills the fifo exactly
pop(5)
case.read(FIFO_LEVEL)
tic_and_check(FIFO_WORDS, 45)
tic_and_check(FIFO_WORDS, 61)
assert not model.host.irq_status & IRQ_TIC_OVERRUN

# the fifo holds channels 0 and 1 of the tenth tic and channel 0 of the twelfth
headers = [word >> 16 for word in list(model.host.fifo)[2::RECORD_WORDS]]
assert len(model.host.fifo) == FIFO_WORDS
assert headers[-3:] == [OBSERVABLES << 12 | 0 << 7 | 6, OBSERVABLES << 12 | 1 << 7 | 6,
                        OBSERVABLES << 12 | 0 << 7 | 6]
pop(FIFO_WORDS)
case.read(FIFO_DATA, expect_error=True)
case.read(RECORD_DROPS)

# the records after the reader stopped were read above or dropped, so the scoreboard
# expects none of them, and the core reset restarts the sequence it checks
produced = case.expected_records(OBSERVABLES)
assert len(produced) == 13 * 16 and len(case.expected) == first + 13 * 16
del case.expected[first:]
case.core_reset()
case.idle(200)
case.read(RECORD_DROPS)
case.read(FIFO_LEVEL)
case.finish()

from common import (CHANNEL_STATUS, IRQ_STATUS, IRQ_TIC_LATCHED, IRQ_TIC_OVERRUN, OBSERVABLES,
                    STOP, Case, command, config_value, hand_off, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
WATCHED = IRQ_TIC_LATCHED | IRQ_TIC_OVERRUN
GAP = 2000

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = [random_signal(rng, LENGTH) for _ in range(16)]
for channel, satellite in enumerate(satellites):
    hand_off(case, channel, satellite, SAMPLES + 120 * channel, config_value(records=0))
case.idle(400)
case.signal(3 * SAMPLES - case.signal_time, satellites, CN0)


def held_pulses(count, lead=0, spacing=4, quiet=10):
    """TIC pulses while no sample is presented, all waiting for the first sample after
    the pause. With a lead, the first pulse rises that many lines before the last sample,
    too late for that sample to take it."""
    case.write(IRQ_STATUS, WATCHED, expect_error=False)
    case.signal(GAP - lead, satellites, CN0)
    first = len(case.expected)
    case.tic()
    case.signal(lead, satellites, CN0)
    case.idle(quiet)
    for _ in range(count - 1):
        case.tic(ignored=True)
        case.idle(spacing)
    case.idle(quiet)
    case.signal(GAP, satellites, CN0)
    case.read(IRQ_STATUS, mask=WATCHED)
    return [record for record in case.expected[first:] if record[0] == OBSERVABLES]


# two and three pulses in one pause give one TIC
taken = held_pulses(2)
assert [record[1] for record in taken] == list(range(16))
assert held_pulses(3)[0][2][0] != taken[0][2][0]

# a pulse that rises two lines before the last sample, and one in the pause
taken = held_pulses(2, lead=2)
assert len(taken) == 16

# pulses further apart than a readout, in a long pause
assert len(held_pulses(2, spacing=200, quiet=100)) == 16

# with no channel active the merged TIC still sets TIC_LATCHED
case.idle(20)
for channel in range(16):
    command(case, channel, STOP, outcome=True)
case.idle(16 * 120)
assert held_pulses(3) == []
case.read_channel(0, CHANNEL_STATUS)
case.finish()

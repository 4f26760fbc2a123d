from common import (CHANNEL_STATUS, IRQ_STATUS, IRQ_TIC_LATCHED, IRQ_TIC_OVERRUN, OBSERVABLES,
                    STOP, Case, command, config_value, hand_off, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
COMMAND_LINES = 120
GAP = 2500
SPACINGS = list(range(4, 40)) + list(range(40, 160, 6))

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = [random_signal(rng, LENGTH) for _ in range(16)]
for channel, satellite in enumerate(satellites):
    hand_off(case, channel, satellite, SAMPLES + 120 * channel, config_value(records=0))
case.idle(400)
case.signal(3 * SAMPLES - case.signal_time, satellites, CN0)

group = 0


def pair(spacing, channels):
    """Two TICs `spacing` lines apart. The second is taken whole or ignored whole, as the
    readout of the first has ended or not, so the two outcomes form one group."""
    global group
    case.sync()
    first = len(case.expected)
    case.tic()
    case.signal(spacing, satellites, CN0)
    case.tic()
    case.signal(GAP, satellites, CN0)
    case.sync()

    taken = case.expected[first:]
    earlier = [record for record in taken if record[2][0] == taken[0][2][0]]
    assert all(record[0] == OBSERVABLES for record in taken)
    assert [record[1] for record in taken] == 2 * list(channels)
    assert [record[1] for record in earlier] == list(channels)
    case.expected[first:] = ([record[:4] + [False, "A:%d" % group] for record in taken]
                             + [record[:4] + [False, "B:%d" % group] for record in earlier])
    group += 1


def active_set(channels):
    case.idle(20)
    for channel in range(16):
        if channel not in channels and case.state(channel) == 4:
            command(case, channel, STOP, outcome=True)
    case.idle(16 * COMMAND_LINES)


# every channel, then the last channel of each lane, then channel 15 alone
for channels in (range(16), [7, 15], [15]):
    active_set(channels)
    case.signal(GAP, satellites, CN0)
    case.write(IRQ_STATUS, IRQ_TIC_LATCHED | IRQ_TIC_OVERRUN, expect_error=False)
    for spacing in SPACINGS:
        pair(spacing, channels)
    case.read(IRQ_STATUS, mask=IRQ_TIC_LATCHED)

# a single TIC afterwards is taken, whatever came before
case.write(IRQ_STATUS, IRQ_TIC_LATCHED | IRQ_TIC_OVERRUN, expect_error=False)
case.tic()
case.signal(GAP, satellites, CN0)
case.read(IRQ_STATUS, mask=IRQ_TIC_LATCHED | IRQ_TIC_OVERRUN)
case.read_channel(15, CHANNEL_STATUS)
case.finish()

from common import (CHANNEL_STATUS, IRQ_STATUS, IRQ_TIC_LATCHED, IRQ_TIC_OVERRUN, OBSERVABLES,
                    Case, config_value, hand_off, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH

case = Case()
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = [random_signal(rng, LENGTH) for _ in range(16)]
for channel, satellite in enumerate(satellites):
    hand_off(case, channel, satellite, SAMPLES + 100 * channel, config_value(records=0))
case.idle(400)
case.signal(2 * SAMPLES + 2000 - case.signal_time, satellites, 45.0)

# the second pulse comes three samples after the first, while sixteen channels are read out
case.tic(high=1)
case.signal(3, satellites, 45.0)
case.tic(high=1, ignored=True)
case.signal(600, satellites, 45.0)
case.read(IRQ_STATUS, mask=IRQ_TIC_OVERRUN | IRQ_TIC_LATCHED, set_bits=IRQ_TIC_OVERRUN)
case.write(IRQ_STATUS, IRQ_TIC_OVERRUN | IRQ_TIC_LATCHED)
case.read(IRQ_STATUS, mask=IRQ_TIC_OVERRUN | IRQ_TIC_LATCHED)

# a later tic is taken again
case.signal(1500, satellites, 45.0)
case.tic()
case.signal(1000, satellites, 45.0)
case.read(IRQ_STATUS, mask=IRQ_TIC_OVERRUN | IRQ_TIC_LATCHED)
case.read_channel(0, CHANNEL_STATUS)

assert case.expected_count(OBSERVABLES) == 32
case.finish()

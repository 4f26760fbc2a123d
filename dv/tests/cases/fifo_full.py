from common import (IRQ_FIFO_LEVEL, IRQ_FIFO_OVERFLOW, IRQ_STATUS, Case,
                    config_value, hand_off, random_signal)

LENGTH = 1023
SAMPLES = 4 * LENGTH

case = Case(allow_drops=1)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = [random_signal(rng, LENGTH) for _ in range(16)]
for channel, satellite in enumerate(satellites):
    hand_off(case, channel, satellite, SAMPLES + 150 * channel, config_value(tp=1, records=1))
case.idle(400)
case.signal(2 * SAMPLES - case.signal_time, satellites, 45.0)

# sixteen channels write 240 words a period, so the fifo fills within five periods
case.reader(False)
case.signal(8 * SAMPLES, satellites, 45.0)
both = IRQ_FIFO_OVERFLOW | IRQ_FIFO_LEVEL
case.read(IRQ_STATUS, mask=both, set_bits=both)

case.reader(True)
case.signal(SAMPLES // 2, satellites, 45.0)
case.write(IRQ_STATUS, both)
case.signal(SAMPLES, satellites, 45.0)
case.read(IRQ_STATUS, mask=IRQ_FIFO_OVERFLOW, clear_bits=IRQ_FIFO_OVERFLOW)
case.signal(2 * SAMPLES, satellites, 45.0)
case.finish()

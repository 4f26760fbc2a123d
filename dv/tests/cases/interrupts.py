from common import (ARM_TIME, CHANNEL_STATUS, COMMAND, Case, FIFO_THRESHOLD, HANDOFF, IRQ_ENABLE,
                    IRQ_FIFO_LEVEL, IRQ_MISSED_ARM, IRQ_SAMPLE_GAP, IRQ_STATE_CHANGE, IRQ_STATUS,
                    IRQ_TIC_LATCHED, IRQ_TIC_OVERRUN, OBSERVABLES, STOP, command, config_value,
                    exercise_interrupt, hand_off, irq_bits, random_signal, read_irq_status)

LENGTH = 1023
SAMPLES = 4 * LENGTH
ALL = 0x3FFF

# nothing in this case sets these: the sample rate is locked to the core clock, so the
# sample FIFO cannot overflow, and no search job runs (the search cases cover bits 2, 12, 13)
IRQ_SEARCH_DONE = 1 << 2
IRQ_SAMPLE_OVERFLOW = 1 << 6
IRQ_SEARCH_SKIP = 1 << 12
IRQ_JOB_REFUSED = 1 << 13
UNRAISABLE = IRQ_SEARCH_DONE | IRQ_SAMPLE_OVERFLOW | IRQ_SEARCH_SKIP | IRQ_JOB_REFUSED

case = Case()
rng = case.rng
model = case.model


def status():
    read_irq_status(case)


def status_bits():
    return irq_bits(case)


def exercise(bit):
    exercise_interrupt(case, bit)


case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
satellites = [random_signal(rng, LENGTH) for _ in range(16)]

# nothing set: every source enabled, the pin low, and ones written change nothing
case.write(IRQ_ENABLE, 0xFFFFFFFF, expect_error=False)
case.read(IRQ_ENABLE)
status()
case.wait(24)
status()
case.write(IRQ_STATUS, 0xFFFFFFFF, expect_error=False)
status()
case.write(IRQ_ENABLE, 0, expect_error=False)
case.idle(20)

# handoff: the Armed record is a state change
hand_off(case, 0, satellites[0], SAMPLES + 100, config_value(records=0))
case.idle(20)
exercise(IRQ_STATE_CHANGE)

# handoff whose arm time lies a period behind sample 0
case.write_channel(15, ARM_TIME, 0xFFFF_0000, expect_error=False)
command(case, 15, HANDOFF, outcome=True)
case.read_channel(15, CHANNEL_STATUS)
case.idle(20)
exercise(IRQ_MISSED_ARM)

# output fifo level against its threshold with the reader held off
case.reader(False)
case.write(FIFO_THRESHOLD, 10, expect_error=False)
for _ in range(2):
    case.write_channel(15, COMMAND, HANDOFF, expect_error=False)
case.read(FIFO_THRESHOLD)
case.idle(20)
if len(model.host.fifo) != 20:
    raise AssertionError("two missed arms should leave 20 words")

# the level stays at the threshold, so the clearing write finds the event again
exercise(IRQ_FIFO_LEVEL)
status()
if not status_bits() & IRQ_FIFO_LEVEL:
    raise AssertionError("FIFO_LEVEL cleared while the level stays at the threshold")

# below the threshold the bit stays until written, and a lower threshold sets it again
case.write(FIFO_THRESHOLD, 21, expect_error=False)
status()
case.write(IRQ_STATUS, IRQ_FIFO_LEVEL, expect_error=False)
status()
# the level bit follows a new threshold a clock or two after the write, which the
# specification leaves open, so the read waits a few clocks
case.write(FIFO_THRESHOLD, 20, expect_error=False)
case.wait(4)
status()
case.write(IRQ_STATUS, IRQ_FIFO_LEVEL | IRQ_STATE_CHANGE | IRQ_MISSED_ARM, expect_error=False)
status()
case.write(IRQ_ENABLE, IRQ_FIFO_LEVEL, expect_error=False)
status()
case.wait(24)
status()
case.idle(20)

# an emptied fifo leaves the bit set until it is written
case.reader(True)
case.idle(80)
status()
case.write(IRQ_STATUS, IRQ_FIFO_LEVEL, expect_error=False)
status()
case.wait(24)
status()

# a threshold of zero is always reached, even by an empty fifo
case.write(FIFO_THRESHOLD, 0, expect_error=False)
case.wait(4)
status()
case.write(IRQ_STATUS, ALL, expect_error=False)
status()
case.wait(24)
status()
case.write(FIFO_THRESHOLD, 512, expect_error=False)
case.write(IRQ_STATUS, ALL, expect_error=False)
status()
case.write(IRQ_ENABLE, 0, expect_error=False)
case.idle(40)
if status_bits():
    raise AssertionError("status not clear after the fifo steps")

# the other channels start in the second period, channel 15 after its missed arms
for channel in range(1, 16):
    hand_off(case, channel, satellites[channel], SAMPLES + 100 + 150 * channel,
             config_value(records=0))
case.idle(400)
case.write(IRQ_STATUS, ALL, expect_error=False)
case.signal(2 * SAMPLES + 2000 - case.signal_time, satellites, 45.0)
case.idle(40)
status()
case.write(IRQ_STATUS, IRQ_STATE_CHANGE, expect_error=False)
status()

# observables of sixteen channels on one tic
case.signal(300, satellites, 45.0)
case.tic()
case.signal(300, satellites, 45.0)
case.idle(40)
exercise(IRQ_TIC_LATCHED)

# a second tic three samples after the first meets the readout of sixteen records (over a
# hundred words), so it is ignored; the model does not time the readout, so its bit is set here
case.signal(500, satellites, 45.0)
case.tic(high=1)
case.signal(3, satellites, 45.0)
case.tic(high=1, ignored=True)
case.signal(600, satellites, 45.0)
case.idle(40)
model.host.irq_status |= IRQ_TIC_OVERRUN
exercise(IRQ_TIC_OVERRUN)
status()
case.write(IRQ_STATUS, IRQ_TIC_LATCHED, expect_error=False)
status()

# front-end reset with the port quiet on both sides
case.signal(1000, satellites, 45.0)
case.fe_reset(12, quiet_before=30, quiet_after=30)
exercise(IRQ_SAMPLE_GAP)

# the channels carry on, and a stop writes an Idle record
case.signal(SAMPLES, satellites, 45.0)
case.idle(40)
case.write_channel(3, COMMAND, STOP, expect_error=False)
case.idle(40)
status()
case.write(IRQ_STATUS, IRQ_STATE_CHANGE, expect_error=False)
case.signal(SAMPLES, satellites, 45.0)
case.idle(40)

# none of the sources without an event in this build was ever set
case.write(IRQ_ENABLE, ALL, expect_error=False)
case.read(IRQ_STATUS, mask=UNRAISABLE)
case.write(IRQ_STATUS, ALL, expect_error=False)
status()
case.wait(24)
status()
if status_bits():
    raise AssertionError("status not clear at the end")

assert case.expected_count(OBSERVABLES) == 32
case.finish()

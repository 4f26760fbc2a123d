from common import (ARM_TIME, Case, FIFO_LEVEL, FIFO_THRESHOLD, HANDOFF, IRQ_ENABLE,
                    IRQ_FIFO_LEVEL, IRQ_FIFO_OVERFLOW, IRQ_MISSED_ARM, IRQ_STATE_CHANGE,
                    IRQ_STATUS, RECORD_DROPS, STATUS, commands, exercise_interrupt, irq_bits,
                    read_irq_status)

ALL = 0x3FFF
CHANNEL = 9

case = Case(allow_drops=1)
model = case.model


def status():
    read_irq_status(case)


def status_bits():
    return irq_bits(case)


def exercise(bit):
    exercise_interrupt(case, bit)


def missed_arms(count):
    """Each missed arm writes an Armed and an Idle status record, ten words."""
    commands(case, CHANNEL, HANDOFF, count)
    case.idle(count * 8 + 40)


case.idle(30)
case.write_channel(CHANNEL, ARM_TIME, 0xFFFF_0000, expect_error=False)

# with the reader off, 102 missed arms leave 1,020 words and the 103rd finds no room
case.reader(False)
missed_arms(103)
case.read(FIFO_LEVEL)
case.read(RECORD_DROPS)
status()
if len(model.host.fifo) != 1020 or model.host.record_drops != 2:
    raise AssertionError("the fill leaves %d words and %d drops"
                         % (len(model.host.fifo), model.host.record_drops))

# an unreachable threshold leaves the overflow alone in the status
case.write(FIFO_THRESHOLD, 0xFFF, expect_error=False)
case.write(IRQ_STATUS, IRQ_FIFO_LEVEL | IRQ_STATE_CHANGE | IRQ_MISSED_ARM, expect_error=False)
status()
exercise(IRQ_FIFO_OVERFLOW)

# the fifo stays full, so a clearing write of the level bit meets its event
case.write(FIFO_THRESHOLD, 1020, expect_error=False)
exercise(IRQ_FIFO_LEVEL)
case.write(IRQ_STATUS, ALL, expect_error=False)
status()
case.write(IRQ_ENABLE, IRQ_FIFO_LEVEL, expect_error=False)
status()
case.wait(24)
status()
if status_bits() != IRQ_FIFO_LEVEL:
    raise AssertionError("the full fifo should keep only FIFO_LEVEL")

# one more drop sets the overflow again
missed_arms(1)
status()
case.read(RECORD_DROPS)
case.write(IRQ_STATUS, IRQ_FIFO_OVERFLOW | IRQ_STATE_CHANGE | IRQ_MISSED_ARM,
           expect_error=False)
status()
case.idle(20)

# the drained fifo leaves FIFO_LEVEL set until it is written
case.reader(True)
case.idle(400)
case.read(FIFO_LEVEL)
status()
case.write(IRQ_STATUS, IRQ_FIFO_LEVEL, expect_error=False)
status()
case.wait(24)
status()
case.write(FIFO_THRESHOLD, 512, expect_error=False)
case.write(IRQ_ENABLE, 0, expect_error=False)

# with room again, records are written and nothing overflows
missed_arms(2)
status()
case.write(IRQ_STATUS, ALL, expect_error=False)
status()
if status_bits():
    raise AssertionError("status not clear at the end")

assert case.expected_count(STATUS) == 2 * 106
case.finish()

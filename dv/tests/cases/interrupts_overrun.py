from common import (ARM_TIME, CHANNEL_STATUS, COMMAND, CONFIG, CORRELATION, Case, DUMP_LOSSES,
                    HANDOFF, INIT_CODE_RATE, IRQ_DUMP_OVERRUN, IRQ_ENABLE, IRQ_LOOP_LATE,
                    IRQ_STATE_CHANGE, IRQ_STATUS, PULLIN_CONFIG, STATUS, STOP, config_value,
                    exercise_interrupt, irq_bits, pullin_value, read_irq_status)

LENGTH = 16
SAMPLES = 4 * LENGTH
ALL = 0x3FFF
QUARTER_CHIP = 0x4000_0000

case = Case()
model = case.model


def status():
    read_irq_status(case)


def status_bits():
    return irq_bits(case)


def exercise(bit, open_bits):
    """The sixteen channels keep running, so the other overload bit can rise again at any
    time while one bit is exercised."""
    exercise_interrupt(case, bit, open_bits=open_bits)


def start(channel, records, pullin=0):
    """Loops closed with every gain zero, so the rates stay at their start values whether a
    result is late or lost. A pull-in of 510 periods outlasts the load."""
    config = config_value(tp=1, records=records, loop=1, pullin=pullin)
    case.write_channel(channel, CONFIG, config, expect_error=False)
    case.write_channel(channel, PULLIN_CONFIG, pullin_value(255, 255), expect_error=False)
    case.write_channel(channel, INIT_CODE_RATE, QUARTER_CHIP, expect_error=False)
    case.sync()
    arm_period = (model.last_period + 2) & 0xFFFF if model.processed else 2
    case.write_channel(channel, ARM_TIME, arm_period << 16 | 3 * channel, expect_error=False)
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)


def periods(count):
    for _ in range(count):
        case.noise(SAMPLES)
        case.sync()


def overload(count):
    """Sixteen channels in pull-in, each with a half dump every 32 samples and a loop job
    every 64, are more than the block delivers in time, so dumps are lost and results arrive
    late. The model has no delivery timing, so both bits are set in it by hand after the
    load."""
    periods(count)
    case.idle(500)
    model.host.irq_status |= IRQ_DUMP_OVERRUN | IRQ_LOOP_LATE
    status()
    case.write(DUMP_LOSSES, 0, expect_error=False)
    case.read(DUMP_LOSSES)


case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=LENGTH)

# sixteen channels in pull-in on a 16-chip code, without records. The half dumps double the
# load, because sixteen channels in Track are served in time even on this code.
for channel in range(16):
    start(channel, records=0, pullin=1)
case.idle(300)
case.write(IRQ_STATUS, IRQ_STATE_CHANGE, expect_error=False)
overload(40)
exercise(IRQ_DUMP_OVERRUN, IRQ_LOOP_LATE)
case.read(DUMP_LOSSES)

overload(20)
exercise(IRQ_LOOP_LATE, IRQ_DUMP_OVERRUN)

# the stopped channels write Idle records, whose loop late bit the model cannot know
for channel in range(16):
    case.write_channel(channel, COMMAND, STOP, expect_error=False)
case.idle(200)
for record in case.expected_records(STATUS)[-16:]:
    record[3][0] &= ~(1 << 10)
for channel in (0, 15):
    case.read_channel(channel, CHANNEL_STATUS, mask=0xFFFF_FBFF)
case.write(IRQ_STATUS, ALL, expect_error=False)
status()

# two channels are well within the budget: every dump is delivered in time
for channel in (4, 11):
    start(channel, records=1)
case.idle(200)
periods(40)
case.idle(100)
status()
case.read(DUMP_LOSSES)
case.write(IRQ_ENABLE, ALL, expect_error=False)
case.write(IRQ_STATUS, IRQ_STATE_CHANGE, expect_error=False)
status()
case.wait(24)
status()

assert case.expected_count(CORRELATION) >= 70
case.finish()

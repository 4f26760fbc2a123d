from common import (ARM_TIME, BLANK_CONFIG, CAPABILITY, CARRIER_COEF0, CARRIER_COEF2,
                    CHANNEL_STATUS, CODE_LENGTH, CODE_NOMINAL, COMMAND, CONFIG, DATA_TAPS,
                    DUMP_LOSSES, FIFO_DATA, FIFO_LEVEL, FIFO_THRESHOLD, HANDOFF,
                    INIT_CARRIER_RATE, ID, IRQ_ENABLE, IRQ_STATUS, LOCK_CONFIG, MASK32,
                    PERIOD_COUNT, RATE_CODE, RECORD_DROPS, SAMPLE_DROPS, SAMPLE_POS, SEC_DATA,
                    SEC_PILOT, STATUS_INTERVAL, STOP, AIDING_COMMIT, INIT_SECONDARY, Case,
                    FALLBACK_REACQUIRE, PULLIN_CONFIG, REACQ_CONFIG, REACQ_THRESHOLD,
                    channel_register, commands, config_value, pullin_value, reacq_value)

case = Case(reader="always", allow_drops=1)


def write_strobe(address, data, strobe):
    """A write with PSTRB other than 4'b1111 must error and change nothing."""
    case.sync()
    before = case.model.read(address)
    if not case.model.write(address, data & MASK32, strobe):
        raise AssertionError("model accepts write %03x with strobe %x" % (address, strobe))
    if case.model.read(address) != before:
        raise AssertionError("model changed %03x on a write with strobe %x" % (address, strobe))
    case._op("WE %03x %08x %x" % (address, data & MASK32, strobe))
    case._collect()


case.idle(30)
case.reader(False)

# reset values
for address in (ID, CAPABILITY, DATA_TAPS, CODE_LENGTH, SEC_DATA, SEC_PILOT, CODE_NOMINAL,
                SAMPLE_POS, PERIOD_COUNT, IRQ_STATUS, IRQ_ENABLE, FIFO_THRESHOLD, FIFO_LEVEL,
                RECORD_DROPS, SAMPLE_DROPS, DUMP_LOSSES):
    case.read(address, expect_error=False)
for channel in (0, 7, 8, 15):
    for offset in (CONFIG, STATUS_INTERVAL, ARM_TIME, CHANNEL_STATUS, CARRIER_COEF2, LOCK_CONFIG):
        case.read_channel(channel, offset)

# read and write, reserved bits read as zero
for address in (DATA_TAPS, SEC_DATA, SEC_PILOT, CODE_NOMINAL, FIFO_THRESHOLD, IRQ_ENABLE):
    case.write(address, 0xFFFFFFFF, expect_error=None)
    case.read(address)
    case.write(address, 0x5A5A5A5A & 0x1FFFFFFF | 0x01000000)
    case.read(address)
for channel in (1, 10):
    for offset in range(0x04, 0x30, 4):
        if offset in (RATE_CODE,):
            continue
        value = case.rng.getrandbits(32)
        if offset == CONFIG:
            value = config_value(spacing=12, tp=20, records=1)
        case.write_channel(channel, offset, value)
        case.read_channel(channel, offset)
    for offset in range(0x40, 0x70, 4):
        if offset == AIDING_COMMIT:
            continue
        case.write_channel(channel, offset, case.rng.getrandbits(32))
        case.read_channel(channel, offset)

# counters clear on any write
for address in (RECORD_DROPS, SAMPLE_DROPS, DUMP_LOSSES):
    case.write(address, 0x1234, expect_error=False)
    case.read(address)

# errors: unmapped, read-only, write-only and illegal values
for address in (0x008, 0x02C, 0x064, 0x0FC, 0x1FC, 0x300, 0x400, 0x7FC):
    case.read(address, expect_error=True)
    case.write(address, 0, expect_error=True)
for address in (ID, CAPABILITY, SAMPLE_POS, PERIOD_COUNT, FIFO_DATA, FIFO_LEVEL):
    case.write(address, 0xFFFFFFFF, expect_error=True)
case.write(channel_register(3, CHANNEL_STATUS), 0, expect_error=True)
for offset in (COMMAND, RATE_CODE, AIDING_COMMIT):
    case.read(channel_register(3, offset), expect_error=True)
for length, short_cycle in ((15, 1), (10231, 1), (1023, 0), (0, 0), (16383, 5)):
    case.write(CODE_LENGTH, length | short_cycle << 16, expect_error=True)
case.write(CODE_LENGTH, 16 | 1 << 16, expect_error=False)
case.write(CODE_LENGTH, 10230 | 8190 << 16, expect_error=False)
case.read(CODE_LENGTH)
for length in (0, 21, 31):
    case.write(SEC_DATA, 0x2B0 | length << 24, expect_error=True)
    case.write(SEC_PILOT, 0x72B20 | length << 24, expect_error=True)
case.read(SEC_DATA)
for spacing, tp, mode in ((3, 1, 0), (17, 1, 0), (8, 0, 0), (8, 3, 0), (8, 15, 0),
                          (8, 110, 0), (8, 1, 3)):
    case.write_channel(4, CONFIG, config_value(spacing=spacing, tp=tp, track_mode=mode),
                       expect_error=True)
case.read_channel(4, CONFIG)
for command in (0,):
    case.write_channel(4, COMMAND, command, expect_error=True)
case.read_channel(4, CHANNEL_STATUS)
case.write_channel(4, INIT_SECONDARY, 0xFFFFFFFF)
case.read_channel(4, INIT_SECONDARY)

# aided reacquisition: built, its registers, and fallback 2 taken
assert case.model.read(CAPABILITY) == (0x0003_0210, False)
case.read(REACQ_CONFIG, expect_error=False)
case.read(REACQ_THRESHOLD, expect_error=False)
for blocks, terms, coherent in ((0, 1, 1), (10, 1, 1), (15, 1, 1), (2, 0, 1), (2, 1, 0),
                                (2, 1, 101), (2, 1, 127), (0, 0, 0)):
    case.write(REACQ_CONFIG, reacq_value(blocks, terms, coherent, scale=3), expect_error=True)
    case.read(REACQ_CONFIG)
for blocks, terms, coherent, scale in ((1, 1, 1, 0), (9, 255, 100, 15), (5, 17, 33, 6)):
    case.write(REACQ_CONFIG, reacq_value(blocks, terms, coherent, scale) | 0xF080_00F0,
               expect_error=False)
    case.read(REACQ_CONFIG)
for value in (0xFFFF_FFFF, case.rng.getrandbits(32)):
    case.write(REACQ_THRESHOLD, value, expect_error=False)
    case.read(REACQ_THRESHOLD)
case.write_channel(5, PULLIN_CONFIG, pullin_value(3, 4, fallback=FALLBACK_REACQUIRE, tries=2)
                   | 0xFF0C_0000, expect_error=False)
case.read_channel(5, PULLIN_CONFIG)

# empty output fifo
case.read(FIFO_DATA, expect_error=True)
case.read(FIFO_LEVEL)

# write one to clear: nothing set yet, enable mask kept
case.write(IRQ_STATUS, 0xFFFFFFFF, expect_error=False)
case.read(IRQ_STATUS)
case.read(IRQ_ENABLE)

# partial strobes: error and no effect
STROBES = (0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x7, 0xE)
for address, value in ((DATA_TAPS, 0x1C21_0B35), (CODE_NOMINAL, 0x3FFF_0123),
                       (FIFO_THRESHOLD, 0x0000_0155), (IRQ_ENABLE, 0x0000_2A5A),
                       (CODE_LENGTH, 1023 | 1000 << 16), (BLANK_CONFIG, 0x0012_3405)):
    case.write(address, value, expect_error=False)
    for strobe in STROBES:
        write_strobe(address, ~value, strobe)
    case.read(address)
for offset, value in ((CONFIG, config_value(spacing=6, tp=10, records=1)),
                      (ARM_TIME, 0x0003_0100), (INIT_CARRIER_RATE, 0x8000_7FFF),
                      (CARRIER_COEF0, 0x0123_4567), (LOCK_CONFIG, 0x0A05_1000)):
    case.write_channel(6, offset, value, expect_error=False)
    for strobe in STROBES:
        write_strobe(channel_register(6, offset), ~value, strobe)
    case.read_channel(6, offset)

# missed arms fill the output fifo with status records until records are dropped, so
# RECORD_DROPS and several status bits are set
case.write_channel(6, ARM_TIME, 0xFFFF_0000, expect_error=False)
commands(case, 6, HANDOFF, 110)
case.wait(500)
case.sync()
if not case.model.host.record_drops:
    raise AssertionError("the missed arms drop no record")

# counters and status bits keep their values
for address in (RECORD_DROPS, SAMPLE_DROPS, DUMP_LOSSES, IRQ_STATUS):
    for strobe in (0x0, 0x1, 0xE):
        write_strobe(address, MASK32, strobe)
    case.read(address)

# commands with partial strobes are not carried out, so the generation stays
for command in (HANDOFF, STOP):
    for strobe in (0x0, 0x1, 0xE):
        write_strobe(channel_register(6, COMMAND), command, strobe)
    case.read_channel(6, CHANNEL_STATUS)
for offset in (RATE_CODE, AIDING_COMMIT):
    write_strobe(channel_register(6, offset), 0x4000_0000, 0x7)

# errors for other reasons stay errors under a partial strobe
for address in (ID, FIFO_LEVEL, 0x008, 0x7FC, channel_register(6, CHANNEL_STATUS)):
    write_strobe(address, 0, 0x3)
write_strobe(CODE_LENGTH, 15 | 1 << 16, 0x1)
case.read(CODE_LENGTH)

case.reader(True)
case.idle(2000)
case.finish(minimum_records=0)

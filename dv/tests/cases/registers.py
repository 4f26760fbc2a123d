from common import (ARM_TIME, CAPABILITY, CARRIER_COEF2, CHANNEL_STATUS, CODE_LENGTH,
                    CODE_NOMINAL, COMMAND, CONFIG, DATA_TAPS, DUMP_LOSSES, FIFO_DATA,
                    FIFO_LEVEL, FIFO_THRESHOLD, ID, IRQ_ENABLE, IRQ_STATUS, LOCK_CONFIG,
                    PERIOD_COUNT, RATE_CODE, RECORD_DROPS, SAMPLE_DROPS, SAMPLE_POS, SEC_DATA,
                    SEC_PILOT, STATUS_INTERVAL, AIDING_COMMIT, INIT_SECONDARY, Case,
                    channel_register, config_value)

case = Case(reader="always")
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
for command in (0, 3):
    case.write_channel(4, COMMAND, command, expect_error=True)
case.read_channel(4, CHANNEL_STATUS)
case.write_channel(4, INIT_SECONDARY, 0xFFFFFFFF)
case.read_channel(4, INIT_SECONDARY)

# empty output fifo
case.read(FIFO_DATA, expect_error=True)
case.read(FIFO_LEVEL)

# write one to clear: nothing set yet, enable mask kept
case.write(IRQ_STATUS, 0xFFFFFFFF, expect_error=False)
case.read(IRQ_STATUS)
case.read(IRQ_ENABLE)

case.reader(True)
case.idle(2000)
case.finish(minimum_records=0)

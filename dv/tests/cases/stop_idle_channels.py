from common import (CHANNEL_STATUS, DUMP_LOSSES, FIFO_LEVEL, IRQ_STATUS, STOP, Case,
                    command)

LENGTH = 1023

case = Case()
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
case.noise(500)

# no channel has been handed off since power-up, so every stop finds it idle
for channel in range(2, 16):
    command(case, channel, STOP, outcome=True)
    case.noise(300)
    case.read_channel(channel, CHANNEL_STATUS)
    case.read(IRQ_STATUS)

case.noise(4 * LENGTH)
for channel in range(16):
    case.read_channel(channel, CHANNEL_STATUS)
for address in (IRQ_STATUS, DUMP_LOSSES, FIFO_LEVEL):
    case.read(address)
case.finish(minimum_records=0)

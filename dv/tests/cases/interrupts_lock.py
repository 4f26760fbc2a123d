from common import (CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CODE_COEF0, COMMAND, CONFIG,
                    Case, HANDOFF, IRQ_ENABLE, IRQ_STATE_CHANGE, IRQ_STATUS, LOCK_CONFIG, STATUS,
                    STATUS_INTERVAL, config_value, exercise_interrupt, irq_bits, read_irq_status)
from dgnmodel.signal import Signal, handoff

LENGTH = 1023
SAMPLES = 4 * LENGTH
TP = 2
CHANNEL = 6
ALL = 0x3FFF
IRQ_LOCK_CHANGE = 1 << 4
PULLIN_CONFIG = 0x34
FALLBACK_STOP = 3

# loop gains for a 0.2 ms interval, as in one_channel_track
CARRIER_C0 = 1_600_000
CARRIER_C1 = 9_000
CODE_K0 = 50_000_000

case = Case()
rng = case.rng
model = case.model


def lock_config(threshold, hits, misses, cn0_minimum=0):
    return threshold | hits << 12 | misses << 18 | cn0_minimum << 24


def status():
    read_irq_status(case)


def status_bits():
    return irq_bits(case)


def exercise(bit):
    exercise_interrupt(case, bit, settle=0)


def mid_interval():
    """Runs the signal to 2,000 samples past the channel's next epoch, far from any loop job."""
    epoch = case.next_epoch(CHANNEL)
    case.run_to(case.line_of(epoch) + 2000, [satellite], 45.0)


def locked():
    case.sync()
    return model.channels[CHANNEL].lock.locked


case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                   length=LENGTH, short_cycle=1000, code_phase=rng.uniform(0, LENGTH),
                   doppler=rng.uniform(-4000, 4000), carrier_phase=rng.random(),
                   data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                   symbols=[rng.choice((-1, 1)) for _ in range(8)])

# closed loops in track, locking after two hits in a row with the pilot prompt nearer I than Q and
# never losing lock until the configuration changes
start = handoff(satellite, SAMPLES + 500)
for address, data in start.writes(CHANNEL):
    case.write(address, data, expect_error=False)
case.write_channel(CHANNEL, CONFIG, config_value(spacing=8, tp=TP, records=1, loop=1,
                                                 carrier_aided=1), expect_error=False)
case.write_channel(CHANNEL, STATUS_INTERVAL, 0, expect_error=False)
case.write_channel(CHANNEL, CARRIER_COEF0, CARRIER_C0, expect_error=False)
case.write_channel(CHANNEL, CARRIER_COEF1, CARRIER_C1, expect_error=False)
case.write_channel(CHANNEL, CODE_COEF0, CODE_K0, expect_error=False)
case.write_channel(CHANNEL, PULLIN_CONFIG, FALLBACK_STOP << 16, expect_error=False)
case.write_channel(CHANNEL, LOCK_CONFIG, lock_config(0, 2, 0), expect_error=False)
case.idle(400)
case.write_channel(CHANNEL, COMMAND, HANDOFF, expect_error=False)
case.idle(100)
case.write(IRQ_STATUS, ALL, expect_error=False)

# the channel starts in the second period and locks once the loops settle
case.run_to(case.line_of(start.arm_sample) + 2000, [satellite], 45.0)
if locked():
    raise AssertionError("locked before the first loop job")
status()
case.write(IRQ_STATUS, IRQ_STATE_CHANGE, expect_error=False)
for _ in range(100):
    mid_interval()
    if locked():
        break
if not locked():
    raise AssertionError("the channel never locks")
case.read_channel(CHANNEL, CHANNEL_STATUS)
exercise(IRQ_LOCK_CHANGE)
case.read_channel(CHANNEL, CHANNEL_STATUS)

# no further change while the lock holds
for _ in range(4):
    mid_interval()
status()

# a C/N0 minimum that no estimate reaches turns every job into a miss, and the first miss
# loses lock and takes the fallback, a stop
case.write_channel(CHANNEL, LOCK_CONFIG, lock_config(0, 2, 1, 255), expect_error=False)
for _ in range(3):
    mid_interval()
    if not locked():
        break
if locked() or model.channels[CHANNEL].state != 0:
    raise AssertionError("the channel did not lose lock and stop")
case.read_channel(CHANNEL, CHANNEL_STATUS)
exercise(IRQ_LOCK_CHANGE)
status()
case.write(IRQ_STATUS, ALL, expect_error=False)
status()
case.signal(SAMPLES, [satellite], 45.0)

lock_records = [record for record in case.expected_records(STATUS) if record[2][0] & 1 << 8]
assert len(lock_records) == 1, len(lock_records)
case.finish()

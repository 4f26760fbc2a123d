from common import (CARRIER_COEF0, CARRIER_COEF1, CHANNEL_STATUS, CODE_COEF0, DUMP_LOSSES,
                    FLL_COEF, HANDOFF, IRQ_FIFO_LEVEL, IRQ_FIFO_OVERFLOW, IRQ_STATUS, NH_SYNC,
                    PULLIN, PULLIN_COEF0, PULLIN_COEF1, PULLIN_CONFIG, RECORD_DROPS, STATUS,
                    SYNC_CONFIG, SYNC_THRESHOLD, Case, config_value, prepare_handoff,
                    pullin_value, sync_value)
from dgnmodel.signal import Signal

# the shortest code at which the specification serves sixteen channels without a lost dump
LENGTH = 128
SHORT_CYCLE = 120
SAMPLES = 4 * LENGTH
CN0 = 50.0
DUMP_OVERRUN = 1 << 8
LOOP_LATE = 1 << 9
# loop results may reach the lanes late below 403 chips, so LOOP_LATE is left open
STATUS_MASK = 0x3FF7 & ~(1 << 10)

case = Case(seed=43, allow_drops=1)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)

# one code phase for all, so every channel dumps on the same sample, halves included
phase = rng.uniform(0, LENGTH)
satellites = [Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                     length=LENGTH, short_cycle=SHORT_CYCLE, code_phase=phase,
                     doppler=rng.uniform(-500, 500), carrier_phase=rng.random(),
                     data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                     symbols=[rng.choice((-1, 1)) for _ in range(8)])
              for _ in range(16)]

# Every filter coefficient is zero, so every job writes the rates the channel started
# with, and a late result changes no sample. NH sync never accepts, so its jobs and
# window closes go on for the whole run.
CONFIG = config_value(tp=1, pullin=1, records=1, loop=1, carrier_aided=1)
for channel in range(16):
    fll, costas = (2, 2) if channel % 2 == 0 else (200, 250)
    setup = ((FLL_COEF, 0), (PULLIN_COEF0, 0), (PULLIN_COEF1, 0), (CARRIER_COEF0, 0),
             (CARRIER_COEF1, 0), (CODE_COEF0, 0),
             (PULLIN_CONFIG, pullin_value(fll, costas)),
             (SYNC_CONFIG, sync_value(1, margin=16, shift=0)),
             (SYNC_THRESHOLD, 0xFFFF_FFFF))
    prepare_handoff(case, channel, satellites[channel], SAMPLES + 100, CONFIG,
                    status_interval=1, coefficients=setup)
for channel in range(16):
    case.write_channel(channel, 0, HANDOFF, expect_error=False)
case.idle(300)
case.run_periods(8, satellites, CN0)
assert sorted(case.state(c) for c in range(16)) == [PULLIN] * 8 + [NH_SYNC] * 8

# a status record from every job fills the output FIFO within about 13 periods
case.reader(False)
case.run_periods(24, satellites, CN0)
both = IRQ_FIFO_OVERFLOW | IRQ_FIFO_LEVEL
case.read(IRQ_STATUS, mask=both | DUMP_OVERRUN, set_bits=both)
case.read(DUMP_LOSSES)
case.reader(True)
case.run_periods(16, satellites, CN0)
case.quiet_point(0, satellites, CN0)
case.read(IRQ_STATUS, mask=DUMP_OVERRUN)
case.read(DUMP_LOSSES)
for channel in range(16):
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.run_periods(2, satellites, CN0)

case.sync()
assert case.model.host.record_drops > 0
for record in case.expected_records(STATUS):
    record[3][0] &= ~(1 << 10)
assert sorted(case.state(c) for c in range(16)) == [PULLIN] * 8 + [NH_SYNC] * 8
case.finish()

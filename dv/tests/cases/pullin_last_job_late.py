from common import (CHANNEL_STATUS, COMMAND, HANDOFF, IRQ_DUMP_OVERRUN, IRQ_LOOP_LATE,
                    IRQ_STATUS, NH_SYNC, PULLIN, PULLIN_CONFIG, STATUS, SYNC_CONFIG,
                    SYNC_THRESHOLD, Case, config_value, loop_gains, prepare_handoff,
                    pullin_value, sync_value)
from dgnmodel.signal import Signal

LENGTH = 32
SAMPLES = 4 * LENGTH
CN0 = 70.0
CHANNELS = range(4)
FLL_PERIODS = 3
COSTAS_PERIODS = 4
STATUS_MASK = 0x3FF7

case = Case(seed=37)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=30)

# one code phase for all four, so they arm on one sample and their jobs queue together
code_phase = rng.uniform(0, LENGTH)
satellites = [Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                     length=LENGTH, short_cycle=30, code_phase=code_phase,
                     doppler=200.0 * channel - 300.0, carrier_phase=rng.random(),
                     data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                     symbols=[rng.choice((-1, 1)) for _ in range(200)])
              for channel in CHANNELS]
config = config_value(tp=1, pullin=1, records=0, loop=1, carrier_aided=1)
setup = loop_gains(SAMPLES, tp=1, costas_hz=50.0) + (
    (PULLIN_CONFIG, pullin_value(FLL_PERIODS, COSTAS_PERIODS)),
    (SYNC_CONFIG, sync_value(2, margin=24, shift=0)),
    (SYNC_THRESHOLD, 1 << 12),
)
arms = set()
for channel in CHANNELS:
    start = prepare_handoff(case, channel, satellites[channel], 20 * SAMPLES, config,
                            status_interval=1, coefficients=setup)
    arms.add(start.arm_sample)
assert len(arms) == 1
for channel in CHANNELS:
    case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
case.idle(300)

# seven pull-in periods, then the first periods of NH sync
case.run_to(case.line + arms.pop() + 3 * SAMPLES, satellites, CN0)
assert all(case.state(channel) == PULLIN for channel in CHANNELS)
case.run_periods(FLL_PERIODS + COSTAS_PERIODS + 3, satellites, CN0)
assert all(case.state(channel) == NH_SYNC for channel in CHANNELS)
case.quiet_point(0, satellites, CN0)
for channel in CHANNELS:
    case.read_channel(channel, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=IRQ_DUMP_OVERRUN | IRQ_LOOP_LATE)
case.sync()

# every channel gives a periodic record for each pull-in job, then the NH sync record and
# one for each Costas job of NH sync, the first of which is on the whole period
for channel in CHANNELS:
    words = [record[2][0] for record in case.expected_records(STATUS, channel)]
    states = [word & 7 for word in words]
    entry = states.index(NH_SYNC)
    assert states[:entry] == [1] + [PULLIN] * (1 + FLL_PERIODS + COSTAS_PERIODS)
    assert words[entry] >> 16 == words[entry - 1] >> 16
    assert words[entry + 1] >> 16 == (words[entry] >> 16) + 1
case.finish()

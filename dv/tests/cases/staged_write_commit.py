from common import (AIDING_COMMIT, CARRIER_AIDING, CHANNEL_STATUS, CODE_AIDING, IRQ_STATUS,
                    STATUS, TRACK, Case, config_value, hand_off, loop_gains, signed32)
from dgnmodel.signal import Signal

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 60.0
CHANNEL = 5
ROUNDS = 24
SETTLE_CLOCKS = 1500
STATUS_MASK = 0x3FF7

case = Case(seed=33)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=290)
satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                   length=LENGTH, short_cycle=290, code_phase=rng.uniform(0, LENGTH),
                   doppler=rng.uniform(-600, 600), carrier_phase=rng.random(),
                   data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                   symbols=[rng.choice((-1, 1)) for _ in range(80)])
signals = [satellite]
model = case.model.channels[CHANNEL]

config = config_value(spacing=8, tp=1, records=1, loop=1, carrier_aided=1)
hand_off(case, CHANNEL, satellite, SAMPLES + 200, config, status_interval=1,
         coefficients=loop_gains(SAMPLES, tp=1, pll_hz=20.0))
case.run_periods(4, signals, CN0)
assert case.state(CHANNEL) == TRACK

# Each round commits one pair of aiding values and writes the next pair 0 to 46 clocks after
# the commit completes, while the commit is carried out. The next commit, well before the
# channel's next loop job, must apply the later pair.
for index in range(ROUNDS):
    case.quiet_point(CHANNEL, signals, CN0)
    first = (rng.randrange(-4000, 4000), rng.randrange(-4000, 4000))
    second = (rng.randrange(-4000, 4000), rng.randrange(-4000, 4000))
    case.write_channel(CHANNEL, CARRIER_AIDING, first[0], expect_error=False)
    case.write_channel(CHANNEL, CODE_AIDING, first[1], expect_error=False)
    case.write_channel(CHANNEL, AIDING_COMMIT, 0, expect_error=False)
    if index:
        case.wait(2 * index)
    case.write_channel(CHANNEL, CARRIER_AIDING, second[0], expect_error=False)
    case.write_channel(CHANNEL, CODE_AIDING, second[1], expect_error=False)
    case.wait(SETTLE_CLOCKS)
    case.read_channel(CHANNEL, CARRIER_AIDING)
    case.write_channel(CHANNEL, AIDING_COMMIT, 0, expect_error=False)
    assert (model.loop.carrier_aiding, model.loop.code_aiding) == second
    case.run_periods(1, signals, CN0)

case.quiet_point(CHANNEL, signals, CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.read(IRQ_STATUS, mask=1 << 8 | 1 << 9)

# the periodic records follow the aiding, so a lost write would change them
rates = [signed32(record[2][1]) for record in case.expected_records(STATUS, CHANNEL)]
assert len(rates) > ROUNDS and len(set(rates)) > ROUNDS
case.finish()

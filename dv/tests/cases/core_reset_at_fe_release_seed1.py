from common import ID, PERIOD_COUNT, SAMPLE_POS, Case

# Seed 1 puts fe_clk in another phase of core_clk than seed 13. Short core
# resets are included, since the rule holds for a core reset of any length.
case = Case(seed=1)
rng = case.rng
case.idle(30)

# no reader, so the bus is free and the core reset falls on a known clock
case.reader(False)
case.idle(20)

for clocks in (29, 31, 33, 2, 12):
    case.fe_reset(10, quiet_before=20, quiet_after=1)
    case.wait(4)
    case.core_reset(clocks)
    case.read(ID, expect_error=False)

    # samples from the fifth line after the core reset ends must be taken
    case.idle(7)
    case.noise(300 + rng.randint(0, 50))
    case.idle(40)
    case.read(SAMPLE_POS)
    case.read(PERIOD_COUNT)

case.finish(minimum_records=0)

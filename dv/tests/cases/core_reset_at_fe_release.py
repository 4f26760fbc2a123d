from common import ID, PERIOD_COUNT, SAMPLE_POS, Case

# Seed 13 starts fe_clk 551 ps after a falling core_clk edge. A core reset
# driven four core clocks into the first line after a front-end reset then
# falls just before that line's fe_clk edge, so the front end sees the raw
# core reset one edge ahead of the flush request, while it waits to leave its
# own reset.
case = Case(seed=13)
rng = case.rng
case.idle(30)

# no reader, so the bus is free and the core reset falls on a known clock
case.reader(False)
case.idle(20)

for clocks in (29, 31, 33):
    case.fe_reset(10, quiet_before=20, quiet_after=1)
    case.wait(4)
    case.core_reset(clocks)
    case.read(ID, expect_error=False)

    # the port stays quiet up to the fifth fe_clk edge after the core reset
    # ends, so every later sample must be taken
    case.idle(7)
    case.noise(300 + rng.randint(0, 50))
    case.idle(40)
    case.read(SAMPLE_POS)
    case.read(PERIOD_COUNT)

case.finish(minimum_records=0)

from common import (ID, IRQ_SAMPLE_GAP, IRQ_STATUS, PERIOD_COUNT, SAMPLE_DROPS, SAMPLE_POS, Case,
                    both_resets)

case = Case(seed=1)
rng = case.rng
case.idle(30)

# no reader, so the bus is free and the core reset falls on a known clock
case.reader(False)
case.idle(20)


def overlap(fe_start, fe_lines, clocks):
    both_resets(case, fe_start, fe_lines, clocks)
    case.read(ID, expect_error=False)
    case.noise(200 + rng.randint(0, 40))
    case.idle(40)
    case.read(SAMPLE_POS)
    case.read(PERIOD_COUNT)
    case.read(SAMPLE_DROPS)
    case.read(IRQ_STATUS, mask=IRQ_SAMPLE_GAP)


# Core lengths in steps of three clocks move the core release over every phase of the
# fe_clk line, from just after the front end's release to several lines later.

# front end first, core released last
for clocks in range(41, 131, 3):
    if clocks % 10 != 4:
        overlap(-6, 10, clocks)

# core first, front end inside it
for clocks in range(101, 141, 3):
    if clocks % 10 != 4:
        overlap(2, 8, clocks)

case.finish(minimum_records=0)

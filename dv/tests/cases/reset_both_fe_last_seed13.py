from common import (ID, IRQ_SAMPLE_GAP, IRQ_STATUS, PERIOD_COUNT, SAMPLE_DROPS, SAMPLE_POS, Case,
                    both_resets)

case = Case(seed=13)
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
# fe_clk line, from about twelve lines before the front end's release to just before it.

# core first, front end released last
for clocks in range(20, 140, 3):
    if clocks % 10 != 4:
        overlap(1, 13, clocks)

# front end first and last, core inside it
for clocks in range(10, 120, 3):
    if clocks % 10 != 4:
        overlap(-4, 16, clocks)

case.finish(minimum_records=0)

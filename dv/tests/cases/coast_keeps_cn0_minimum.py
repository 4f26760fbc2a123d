from common import Case, coast_then_track

# the lock after the mode change needs the kept estimate to meet the C/N0 minimum
case = Case(seed=62)
coast_then_track(case, coasts=12, cn0_minimum=True)
case.finish()

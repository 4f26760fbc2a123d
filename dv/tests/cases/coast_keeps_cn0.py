from common import Case, coast_then_track

# three estimates' worth of coast jobs, and the lock record first after the mode change
case = Case(seed=61)
coast_then_track(case, coasts=12)
case.finish()

from common import Case, coast_then_track

# a periodic record from every TRACK job, after coast jobs that are not a whole number
# of estimates
case = Case(seed=63)
coast_then_track(case, coasts=6, status_interval=1)
case.finish()

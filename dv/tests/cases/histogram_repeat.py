from common import HIST_I0, HIST_Q0, HIST_WINDOW, Case

WINDOW = 1000
EARLIEST = 100
LATEST = WINDOW - 300

case = Case()
rng = case.rng
case.idle(30)
case.write(HIST_WINDOW, WINDOW, expect_error=False)


def constant(count, i, q):
    case.samples([i] * count, [q] * count)


def runs(count, longest=6):
    """Runs of one value per component, so that bins repeat on consecutive samples."""
    components = ([], [])
    for values in components:
        while len(values) < count:
            values += [rng.randint(-8, 7)] * rng.randint(1, longest)
    case.samples(components[0][:count], components[1][:count])


def read_while_counting(feed, spacing=3):
    """Reads every bin with samples still flowing, each read well inside one window."""
    case.sync()
    while not EARLIEST <= case.model.front.window_fill <= LATEST:
        feed(50)
        case.sync()
    for base in (HIST_I0, HIST_Q0):
        for index in range(9):
            case.read(base + 4 * index, expect_error=False)
            feed(spacing)


# one bin hit by every sample, I and Q in different bins
constant(2 * WINDOW + 200, 3, -5)
read_while_counting(lambda count: constant(count, 3, -5))

# I and Q in the same bin, then the extreme bins
constant(WINDOW + 400, -2, 2)
read_while_counting(lambda count: constant(count, -2, 2))
constant(WINDOW, -8, 0)
read_while_counting(lambda count: constant(count, -8, 0))

# runs of repeated bins across several windows, with back-to-back reads
runs(3 * WINDOW)
read_while_counting(runs, spacing=0)
runs(2 * WINDOW)
read_while_counting(runs, spacing=1)

# a new window length keeps the last complete window readable; the port is
# paused around the write so that the block and the model restart on one sample
case.sync()
while not EARLIEST <= case.model.front.window_fill <= LATEST:
    runs(50)
    case.sync()
case.idle(30)
case.write(HIST_WINDOW, WINDOW // 2, expect_error=False)
case.idle(10)
runs(20)
for base in (HIST_I0, HIST_Q0):
    for index in range(9):
        case.read(base + 4 * index, expect_error=False)
        runs(2)
runs(WINDOW)
case.idle(40)
for base in (HIST_I0, HIST_Q0):
    for index in range(9):
        case.read(base + 4 * index, expect_error=False)

case.finish(minimum_records=0)

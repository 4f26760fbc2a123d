from common import IRQ_STATUS, Case
from dgnmodel import Dgn, engine

LENGTH = 64
SAMPLES = 4 * LENGTH
JOB_REFUSED = 1 << 13
SEARCH_BITS = 1 << 2 | 1 << 12 | JOB_REFUSED
STATES = dict(data_states=(0x1FFF, 0x0123), pilot_states=(0x1FFF, 0x1ABC))

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=60)


def noise(count):
    case.samples([rng.randrange(-8, 8) for _ in range(count)],
                 [rng.randrange(-8, 8) for _ in range(count)])


def stage(**fields):
    settings = dict(first_bin=-20000, bin_count=5, bin_step=10000, block_count=2, replays=6,
                    terms=2, threshold=0, **STATES)
    settings.update(fields)
    for address, data in engine.job_writes(**settings):
        case.write(address, data, expect_error=False)


def push():
    case.write(engine.JOB_PUSH, 0, expect_error=False)
    return 1


noise(SAMPLES + SAMPLES // 2)
pushes = 0

# R over the budget of L = 64 (R (max(2L, 264) + 127) > 40 L from R = 7), then every
# other rule; each refusal shows on the next read
refusals = [dict(replays=7), dict(replays=0), dict(replays=20), dict(terms=0),
            dict(bin_count=0), dict(block_count=0), dict(mode=2), dict(mode=3),
            dict(coherent=0), dict(coherent=0, mode=1), dict(coherent=2),
            dict(coherent=101, replays=1, mode=1), dict(coherent=2, replays=10, mode=1)]
for fields in refusals:
    stage(**fields)
    pushes += push()
    case.read(engine.JOB_STATUS)
    case.read(IRQ_STATUS, mask=SEARCH_BITS)
    case.write(IRQ_STATUS, JOB_REFUSED)
    noise(SAMPLES // 4)

# the pilot alone drains as long, so seven replays are refused in that mode too
stage(replays=7, mode=1, first_bin=0, bin_count=1)
pushes += push()
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)
case.write(IRQ_STATUS, JOB_REFUSED)

# a pilot search over two periods and one over 100 at six replays, the most that the
# drain rule admits at this code, are legal jobs; a refused push while they run and wait
# is not queued
stage(first_bin=0, bin_count=1, block_count=1, replays=1, terms=4, coherent=2, mode=1)
pushes += push()
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)
stage(first_bin=0, bin_count=1, block_count=6, replays=6, terms=1, coherent=100, mode=1)
pushes += push()
case.read(engine.JOB_STATUS)
noise(SAMPLES // 4)
stage(replays=0)
pushes += push()
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)
noise(2 * SAMPLES)
case.write(engine.JOB_CANCEL, 0)
noise(SAMPLES)
case.read(engine.JOB_STATUS)

# six replays a period, at the budget, in one group
stage(bin_count=3)
noise(SAMPLES // 2)
pushes += push()
case.read(engine.JOB_STATUS)
noise(5 * SAMPLES)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

(record,) = case.expected_records(5, 31)
# the job number counts every push, refused ones included
assert pushes == 18 and record[2][0] & 0xF == (pushes - 1) & 0xF and record[2][3] == 2
assert case.model.engine.ties == 0
case.finish()

from common import CODE_LENGTH, IRQ_STATUS, Case
from dgnmodel import Dgn, engine

LENGTH = 10230
SHORT_CYCLE = 8190
JOB_REFUSED = 1 << 13
SEARCH_BITS = 1 << 2 | 1 << 12 | JOB_REFUSED
STATES = dict(data_states=(0x1FFF, 0x0456), pilot_states=(0x1FFF, 0x1DEF))

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)


def noise(count):
    case.samples([rng.randrange(-8, 8) for _ in range(count)],
                 [rng.randrange(-8, 8) for _ in range(count)])


def push(replays):
    for address, data in engine.job_writes(first_bin=-1000, bin_count=2, bin_step=1000,
                                           block_count=2, replays=replays, terms=1,
                                           threshold=0, **STATES):
        case.write(address, data, expect_error=False)
    case.write(engine.JOB_PUSH, 0, expect_error=False)
    case.read(engine.JOB_STATUS)
    case.read(IRQ_STATUS, mask=SEARCH_BITS)


# a capture bank holds 2,560 words of eight pairs, and CODE_LENGTH takes no length that
# would not fit, so a longer code never reaches a job
noise(3000)
for length in (LENGTH + 1, 10240, 10241, 0x3FFF):
    case.write(CODE_LENGTH, length | SHORT_CYCLE << 16, expect_error=True)
    case.read(CODE_LENGTH)
    noise(200)

# R = 19 fits the budget of the longest code and is queued, R = 20 is refused
assert engine.budget_fits(19, LENGTH) and not engine.budget_fits(20, LENGTH)
push(19)
case.write(engine.JOB_CANCEL, 0, expect_error=False)
noise(2000)
case.read(engine.JOB_STATUS)
push(20)
case.write(IRQ_STATUS, JOB_REFUSED, expect_error=False)
case.read(IRQ_STATUS, mask=SEARCH_BITS)
noise(2000)
case.read(engine.JOB_STATUS)

assert case.model.engine.ties == 0
assert not case.expected_records(5, 31)
case.finish(minimum_records=0)

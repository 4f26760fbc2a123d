from common import IRQ_STATUS, Case
from dgnmodel import Dgn, engine

LENGTH = 64
SAMPLES = 4 * LENGTH
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13
STATES = dict(data_states=(0x1FFF, 0x0321), pilot_states=(0x1FFF, 0x0BCD))

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=60)


def noise(count):
    case.samples([rng.randrange(-8, 8) for _ in range(count)],
                 [rng.randrange(-8, 8) for _ in range(count)])


# a job of eight groups of eight captures runs while fifteen more wait
noise(SAMPLES + SAMPLES // 2)
for address, data in engine.job_writes(first_bin=0, bin_count=1, first_block=0, block_count=8,
                                       replays=1, terms=8, threshold=0, **STATES):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
for waiting in range(1, 16):
    for address, data in engine.job_writes(first_bin=-1000 * waiting, bin_count=1,
                                           bin_step=0, first_block=waiting % 2, block_count=1,
                                           replays=1, terms=1, threshold=0, **STATES):
        case.write(address, data, expect_error=False)
    case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)

# the sixteenth waiting job is refused and leaves the queue and the staging as they are
case.write(engine.JOB_PUSH, 0, expect_error=True)
case.read(engine.JOB_STATUS)
case.read(engine.JOB_BINS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

# the first job takes periods 2 to 65, then each queued job two periods
noise(100 * SAMPLES - case.signal_time)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

found = case.expected_records(5, 31)
assert [record[2][0] & 0xF for record in found] == [n & 0xF for n in range(16)]
assert [record[2][1] for record in found] == [58] + [67 + 2 * n for n in range(15)]
assert case.model.engine.ties == 0
case.finish()

from common import CHANNEL_STATUS, IRQ_STATUS, Case
from dgnmodel import engine

LENGTH = 64
SAMPLES = 4 * LENGTH
JOB_REFUSED = 1 << 13
SEARCH_BITS = 1 << 2 | 1 << 12 | JOB_REFUSED
STAGING = range(engine.JOB_BINS, engine.JOB_REFERENCE + 4, 4)

case = Case()
rng = case.rng


def noise(count):
    case.samples([rng.randrange(-8, 8) for _ in range(count)],
                 [rng.randrange(-8, 8) for _ in range(count)])


def check_staging():
    for address in STAGING:
        case.read(address, expect_error=False)


# A job pushed on the reset values has R = 0 and is refused, so a push shows staging
# registers left at power-up or pre-reset values even where the reads are not reached.
def push_reset_values():
    case.write(engine.JOB_PUSH, 0, expect_error=False)
    case.read(engine.JOB_STATUS)
    case.read(IRQ_STATUS, mask=SEARCH_BITS)
    case.write(IRQ_STATUS, JOB_REFUSED)


def check_after_reset():
    check_staging()
    case.setup_codes(length=LENGTH, short_cycle=60)
    noise(2 * SAMPLES)
    push_reset_values()
    noise(4 * SAMPLES)
    case.read(engine.JOB_STATUS)


# power-up
case.idle(30)
check_after_reset()

# a core reset after every staging register was written
for address, data in engine.job_writes(first_bin=-300, bin_count=3, bin_step=500,
                                       first_block=1, block_count=2, replays=2, terms=3,
                                       threshold=0x1234, mode=1, stop=True, nh_phase=7,
                                       scale=5, reference=0x89AB, data_states=(0x1FFF, 0x0123),
                                       pilot_states=(0x1FFF, 0x1ABC), auto_handoff=True,
                                       channel=6):
    case.write(address, data, expect_error=False)
check_staging()
case.idle(100)
case.core_reset(40)
check_after_reset()
case.read_channel(6, CHANNEL_STATUS)
case.finish(minimum_records=0)

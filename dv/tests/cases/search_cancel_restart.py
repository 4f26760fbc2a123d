from common import IRQ_STATUS, Case
from dgnmodel import Dgn, engine
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 62.0
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13
BUSY = 1 << 8

REFERENCE = 2
TERMS = 4
# the cancel falls early in period 7, the second term of the old job's second group, while
# its replays run; the new job is pushed at once and starts in the same period
CANCEL = 7 * SAMPLES + 400


def scenario(case, cancelled):
    case.model = Dgn(engine=True)
    rng = case.rng
    case.idle(30)
    case.setup_codes(length=LENGTH, short_cycle=1000)

    start = rng.uniform(0, 8 * 64)
    data_states = (0x1FFF, rng.randrange(1, 0x2000))
    pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
    satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                       code_phase=engine.code_phase_for(start, 0.0, LENGTH,
                                                        REFERENCE * SAMPLES),
                       carrier_phase=rng.random(), data_index=rng.randrange(10),
                       pilot_index=rng.randrange(20),
                       symbols=[rng.choice((-1, 1)) for _ in range(8)])
    job = dict(first_bin=-20000, bin_count=3, bin_step=20000, first_block=0, block_count=8,
               replays=8, threshold=0, data_states=data_states, pilot_states=pilot_states)

    # the old job: three bins over the signal's blocks, the same pair slots as the new one
    case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
    if cancelled:
        for address, data in engine.job_writes(terms=TERMS, reference=REFERENCE, **job):
            case.write(address, data, expect_error=False)
        case.write(engine.JOB_PUSH, 0, expect_error=False)
        case.read(engine.JOB_STATUS)
    case.signal(CANCEL - case.signal_time, [satellite], CN0)
    if cancelled:
        case.write(engine.JOB_CANCEL, 0, expect_error=False)

    # the new job starts in period 7 and takes periods 8 to 13
    for address, data in engine.job_writes(terms=2, reference=8, **job):
        case.write(address, data, expect_error=False)
    case.write(engine.JOB_PUSH, 0, expect_error=False)
    case.signal(SAMPLES // 2, [satellite], CN0)
    case.read(engine.JOB_STATUS, mask=BUSY)
    case.signal(16 * SAMPLES - case.signal_time, [satellite], CN0)
    case.read(engine.JOB_STATUS)
    case.read(IRQ_STATUS, mask=SEARCH_BITS)
    return case.expected_records(5, 31)


case = Case()
(record,) = scenario(case, cancelled=True)
words = record[2]
assert words[0] & 0xF == 1 and words[1] == 8 + 4 and words[3] == 6
assert case.model.engine.ties == 0

# the same stream with no old job: every word after the job number agrees, so nothing of
# the cancelled job reaches the new record
fresh = Case()
(alone,) = scenario(fresh, cancelled=False)
assert alone[2][0] & 0xF == 0 and alone[2][1:] == words[1:]
case.finish()

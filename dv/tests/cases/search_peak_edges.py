from common import IRQ_STATUS, Case
from dgnmodel import Dgn, engine
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 60.0
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13
HOST = 31
PEAKS = 5

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
case.noise(SAMPLES + SAMPLES // 2)

# (first block, block count, pairs a group, signal start in half chips)
JOBS = (
    (5, 2, 2, 320),
    (5, 2, 2, 447),
    (0, 32, 16, 2 * LENGTH - 1),
    (0, 32, 16, 0),
    (30, 3, 3, 10),
)

for number, (first_block, block_count, replays, start) in enumerate(JOBS):
    reference = case.signal_time // SAMPLES + 1
    satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                       code_phase=engine.code_phase_for(start, 0.0, LENGTH, reference * SAMPLES),
                       carrier_phase=rng.random(), data_index=rng.randrange(10),
                       pilot_index=rng.randrange(20),
                       symbols=[rng.choice((-1, 1)) for _ in range(8)])
    for address, data in engine.job_writes(first_bin=0, bin_count=1, bin_step=0,
                                           first_block=first_block, block_count=block_count,
                                           replays=replays, terms=2, threshold=2_000_000,
                                           reference=reference, data_states=data_states,
                                           pilot_states=pilot_states):
        case.write(address, data, expect_error=False)
    case.write(engine.JOB_PUSH, 0, expect_error=False)
    groups = -(-block_count // replays)
    case.signal((2 * groups + 2) * SAMPLES, [satellite], CN0)
    case.read(engine.JOB_STATUS)
    case.read(IRQ_STATUS, mask=SEARCH_BITS)
    case.write(IRQ_STATUS, SEARCH_BITS, expect_error=False)

    # the best cell is the signal's, at the job's first or last cell or, for the job
    # past the code end, at its own offset less 2L
    words = case.expected_records(PEAKS, HOST)[-1][2]
    assert words[0] == 0x10 | number and words[3] == 2 * groups
    assert words[4] == start
    assert case.model.engine.ties == 0
case.finish()

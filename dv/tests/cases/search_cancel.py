from common import IRQ_STATUS, Case
from dgnmodel import Dgn, engine
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 62.0
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

REFERENCE = 2
start = rng.uniform(0, 8 * 64)
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=engine.code_phase_for(start, 0.0, LENGTH, REFERENCE * SAMPLES),
                   carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(8)])
job = dict(first_bin=-20000, bin_count=3, bin_step=20000, first_block=0, block_count=8,
           replays=8, threshold=3_000_000, reference=REFERENCE, data_states=data_states,
           pilot_states=pilot_states)

# a long job on the signal, and a second one queued behind it
case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
for address, data in engine.job_writes(terms=4, **job):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
for address, data in engine.job_writes(terms=1, **dict(job, first_block=3)):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)

# cancel in the second group, early in a period while its replays run
case.signal(7 * SAMPLES + 400 - case.signal_time, [satellite], CN0)
case.write(engine.JOB_CANCEL, 0, expect_error=False)
case.signal(SAMPLES // 2, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

# a new job on the same slots sees none of the old sums
case.signal(9 * SAMPLES + SAMPLES // 2 - case.signal_time, [satellite], CN0)
for address, data in engine.job_writes(terms=2, **dict(job, reference=10)):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.signal(18 * SAMPLES - case.signal_time, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

(record,) = case.expected_records(5, 31)
assert record[2][0] == 0x12 and record[2][1] == 10 + 4 and record[2][3] == 6
assert case.model.engine.ties == 0
case.finish()

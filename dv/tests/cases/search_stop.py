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

# a 0 Hz signal in blocks 2 to 5
REFERENCE = 2
start = rng.uniform(2 * 64, 6 * 64)
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=engine.code_phase_for(start, 0.0, LENGTH, REFERENCE * SAMPLES),
                   carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(8)])

# one bin a group: -20, 0 and +20 kHz; the first job stops at the 0 Hz group, and the
# second, queued behind it, runs all three groups
job = dict(first_bin=-20000, bin_count=3, bin_step=20000, first_block=2, block_count=4,
           replays=4, threshold=3_000_000, reference=REFERENCE, data_states=data_states,
           pilot_states=pilot_states)
case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
for address, data in engine.job_writes(terms=2, stop=True, **job):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
for address, data in engine.job_writes(terms=1, **job):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)

case.signal(11 * SAMPLES - case.signal_time + SAMPLES // 2, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)
case.signal(2 * SAMPLES, [satellite], CN0)

first, second = case.expected_records(5, 31)
assert first[2][0] == 0x10 and first[2][1] == REFERENCE + 2 and first[2][3] == 4
assert first[2][4] >> 16 == 1
# the stopped job ends while period 6 is captured, so the next one starts with period 7
assert second[2][0] == 0x11 and second[2][1] == 7 + 2 and second[2][3] == 3
assert case.model.engine.ties == 0
case.finish()

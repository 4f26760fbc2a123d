from common import IRQ_STATUS, NH20, Case
from dgnmodel import Dgn, engine
from dgnmodel.signal import Signal

LENGTH = 1023
DOUBLE = 2 * LENGTH
SAMPLES = 4 * LENGTH
CN0 = 62.0
JOB_REFUSED = 1 << 13
SEARCH_BITS = 1 << 2 | 1 << 12 | JOB_REFUSED
PILOT_LENGTH = 20

# chip 0 of the signal on half chip 2045.5, so a code period and its pilot secondary chip
# end half a pair before the capture wrap; the cells next to it are offset 2045 (block 31)
# and offset 0 (block 0)
START = DOUBLE - 0.5
DOPPLER = 2000
# a period is 0.1 ms, so bins 10 kHz from the signal sit on its nulls
BINS = dict(first_bin=-8000, bin_count=3, bin_step=10000)
BLOCKS = dict(first_block=0, block_count=32)
REFERENCE = 2
TERMS = 2
# 19 replays need L of 1,207 or more, since 19 (2L + 127) > 40 L at 1,023 chips; 18 fit
REPLAYS = 18
GROUPS = 6

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
code_phase = engine.code_phase_for(START, DOPPLER, LENGTH, REFERENCE * SAMPLES)
probe = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
               code_phase=code_phase, doppler=DOPPLER)

# the NH phase is the index of the period that starts on half chip 2045.5 at the reference;
# it is chosen so that the pilot secondary chip changes at the wrap in most periods
period_number = round(float(probe.code_phase(REFERENCE * SAMPLES + 2 * START)) / LENGTH)
chips = [(NH20 >> k) & 1 for k in range(PILOT_LENGTH)]
periods = range(GROUPS * TERMS)


def transitions(nh_phase):
    return sum(chips[(nh_phase + t) % PILOT_LENGTH] != chips[(nh_phase + t - 1) % PILOT_LENGTH]
               for t in periods)


nh_phase = max(range(PILOT_LENGTH), key=lambda n: (transitions(n), rng.random()))
assert transitions(nh_phase) > len(periods) // 2
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=code_phase, doppler=DOPPLER, carrier_phase=rng.random(),
                   data_index=rng.randrange(10),
                   pilot_index=(nh_phase - period_number) % PILOT_LENGTH,
                   symbols=[rng.choice((-1, 1)) for _ in range(8)])
job = dict(BINS, **BLOCKS, terms=TERMS, threshold=0, mode=engine.MODE_PILOT, nh_phase=nh_phase,
           reference=REFERENCE, data_states=data_states, pilot_states=pilot_states)

case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
for address, data in engine.job_writes(replays=REPLAYS + 1, **job):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)
case.write(IRQ_STATUS, JOB_REFUSED)
for address, data in engine.job_writes(replays=REPLAYS, **job):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)
case.signal((REFERENCE + GROUPS * TERMS + 2) * SAMPLES - case.signal_time, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

(record,) = case.expected_records(5, 31)
words = record[2]
assert not engine.budget_fits(REPLAYS + 1, LENGTH) and engine.budget_fits(REPLAYS, LENGTH)
assert words[0] == 0x11 and words[3] == GROUPS * TERMS
assert words[1] == REFERENCE + (GROUPS - 1) * TERMS
assert case.model.engine.ties == 0
assert not case.model.engine.skip_seen

# the two cells beside the wrap lead the list, in the signal's bin
assert {word for word in words[4:8:2]} == {1 << 16 | (DOUBLE - 1), 1 << 16}
case.finish()

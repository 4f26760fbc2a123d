from common import IRQ_STATUS, Case
from dgnmodel import Dgn, engine
from dgnmodel.signal import Signal

# 1,023 chips, so 100 captures take 10 ms and the job 200 periods
LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13
PILOT_LENGTH = 20

# at +4.6 kHz the code start moves down by 0.008 half chip a period; from half chip 0.8 at
# the first capture it crosses the capture start at the second term, and the start of
# block 0 rounds to -1 from the 63rd capture and to -2 from the 188th
DOPPLER = 4600
START = 0.8
COHERENT = 100
TERMS = 2
FIRST = 2
# the bins beside the signal's sit on the nulls of a 10 ms coherent sum
BINS = dict(first_bin=4500, bin_count=3, bin_step=100)
SCALE = 2

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_index = rng.randrange(PILOT_LENGTH)
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=engine.code_phase_for(START, DOPPLER, LENGTH, FIRST * SAMPLES),
                   doppler=DOPPLER, carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=pilot_index, symbols=[rng.choice((-1, 1)) for _ in range(8)])

# the NH phase is the index of the period that starts on half chip 0.8 at the reference
period_number = round(float(satellite.code_phase(FIRST * SAMPLES + 2 * START)) / LENGTH)
nh_phase = (period_number + pilot_index) % PILOT_LENGTH

case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
for address, data in engine.job_writes(**BINS, first_block=0, block_count=2, replays=6,
                                       terms=TERMS, coherent=COHERENT, threshold=0,
                                       mode=engine.MODE_PILOT, nh_phase=nh_phase,
                                       scale=SCALE, reference=FIRST, data_states=data_states,
                                       pilot_states=pilot_states):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)
case.signal((FIRST + COHERENT * TERMS // 2) * SAMPLES + SAMPLES // 2 - case.signal_time,
            [satellite], CN0)
case.read(engine.JOB_STATUS)
case.signal((FIRST + COHERENT * TERMS + 2) * SAMPLES - case.signal_time, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

(record,) = case.expected_records(5, 31)
words = record[2]
assert case.model.engine.ties == 0
assert not case.model.engine.skip_seen

# one group; the schedule counter counts every capture
assert words[0] == 0x10 and words[1] == FIRST and words[3] == COHERENT * TERMS

# block 0 of the signal's bin starts at 0, then at -1 (address 2L - 1) and -2
starts = [engine.Request(DOPPLER, t, LENGTH, 0, nh_phase, PILOT_LENGTH).start
          for t in range(COHERENT * TERMS)]
assert [starts.index(start) for start in (0, -1, -2)] == [0, 63, 188]
assert sorted(set(starts)) == [-2, -1, 0]

# the peak is the signal's bin beside half chip 0, well clear of the floor
assert words[4] in (1 << 16, 1 << 16 | 1)
assert words[5] > 30 * words[2]
print("peak %x energy %d, floor %d" % (words[4], words[5], words[2]))
case.finish()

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

# the code starts in the first quarter of the capture at the reference period, so a
# secondary or symbol change splits the window unevenly
REFERENCE = 2
doppler = rng.choice((-5000, 0, 5000))
start = rng.uniform(0, LENGTH / 2)
chips = (10.23e6 + doppler / 115) * REFERENCE * SAMPLES / 40.92e6
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=(-start / 2 - chips) % LENGTH, doppler=doppler,
                   carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(8)])

# five bins of 5 kHz and the whole code, sixteen pairs a group
BINS = dict(first_bin=-10000, bin_count=5, bin_step=5000)
BLOCKS = dict(first_block=0, block_count=32)
TERMS = 2
GROUPS = 10

# mid-period, clear of the capture boundary
case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
for address, data in engine.job_writes(**BINS, **BLOCKS, replays=16, terms=TERMS,
                                       threshold=3_000_000, reference=REFERENCE,
                                       data_states=data_states, pilot_states=pilot_states):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)

case.signal((REFERENCE + GROUPS * TERMS + 2) * SAMPLES - case.signal_time, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

(record,) = case.expected_records(5, 31)
words = record[2]
assert words[0] == 0x10 and words[3] == GROUPS * TERMS
assert words[1] == REFERENCE + (GROUPS - 1) * TERMS
assert case.model.engine.ties == 0

# the best cell is the signal's bin and code start; the start of a bin above 0 Hz is
# rounded down, so its cells read up to one half chip early
best_bin = words[4] >> 16
best_offset = words[4] & 0xFFFF
assert BINS["first_bin"] + BINS["bin_step"] * best_bin == satellite.doppler
assert min(abs(best_offset - start), 2 * LENGTH - abs(best_offset - start)) < 2
case.finish()

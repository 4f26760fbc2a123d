from common import IRQ_STATUS, Case
from dgnmodel import Dgn, engine
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 62.0
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13
HOST = 31
PEAKS = 5

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

# a 0 Hz signal between two half chips of block 9
REFERENCE = 2
FIRST_BLOCK = 9
start = 64 * FIRST_BLOCK + rng.uniform(10, 50)
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=engine.code_phase_for(start, 0.0, LENGTH, REFERENCE * SAMPLES),
                   carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(8)])

# A bin step of zero gives bins of one frequency, so in a group every cell of one bin
# has the energy of the same cell of the others. The first job is one group of two bins
# and two blocks, the second two groups of two bins and one block, and the third the first
# again in the pilot-only mode with every cell above the threshold.
common = dict(first_bin=0, bin_step=0, first_block=FIRST_BLOCK, reference=REFERENCE,
              data_states=data_states, pilot_states=pilot_states)
jobs = (dict(bin_count=2, block_count=2, replays=4, terms=2, threshold=1_000_000),
        dict(bin_count=4, block_count=1, replays=2, terms=1, threshold=1_000_000),
        dict(bin_count=2, block_count=2, replays=4, terms=1, threshold=0,
             mode=engine.MODE_PILOT))
case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
for job in jobs:
    for address, data in engine.job_writes(**common, **job):
        case.write(address, data, expect_error=False)
    case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)

case.signal((REFERENCE + 14) * SAMPLES - case.signal_time, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)
assert case.model.engine.ties == 0

# equal energies sit side by side, the lower bin first, at the same offset
records = case.expected_records(PEAKS, HOST)
assert len(records) == len(jobs)
for number, record in enumerate(records):
    words = record[2]
    assert words[0] == 0x10 | number
    peaks = list(zip(words[4::2], words[5::2]))
    energies = [energy for _, energy in peaks]
    assert energies == sorted(energies, reverse=True) and energies[-1] > jobs[number]["threshold"]
    ties = 0
    for (first, first_energy), (second, second_energy) in zip(peaks, peaks[1:]):
        if first_energy == second_energy:
            assert first >> 16 < second >> 16 and first & 0xFFFF == second & 0xFFFF
            ties += 1
    assert ties >= 2 and abs((peaks[0][0] & 0xFFFF) - start) < 1.5
case.finish()

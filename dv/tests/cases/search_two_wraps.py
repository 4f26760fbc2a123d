import numpy as np

from common import IRQ_STATUS, MASK32, NH20, Case
from dgnmodel import Dgn, engine
from dgnmodel.code import chip_values
from dgnmodel.signal import Signal

LENGTH = 1023
DOUBLE = 2 * LENGTH
SAMPLES = 4 * LENGTH
CN0 = 60.0
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13
PILOT_LENGTH = 20

# at 10 kHz the start of a block moves down by 0.0174 half chip a period; the reference
# lies 60 periods back, so block 0 starts on half chip -1, address 2L - 1, and its replays
# wrap once after the first read and again 2L reads later
DOPPLER = 10000
FIRST = 2
REFERENCE = FIRST - 60
TERMS = 4

# chip 0 of the signal on half chip 56.5 at the reference, so near 55.4 during the job,
# where cells 56 and 57 of block 0 read 55 and 56 pairs past the second wrap
START = 56.5

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)

kept = {}
capture_done = case.model.engine._capture_done


def keep(period, pair_i, pair_q, code, events):
    kept[period] = (pair_i.copy(), pair_q.copy())
    capture_done(period, pair_i, pair_q, code, events)


case.model.engine._capture_done = keep

data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
code_phase = engine.code_phase_for(START, DOPPLER, LENGTH, REFERENCE * SAMPLES)
probe = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
               code_phase=code_phase, doppler=DOPPLER)

# the NH phase is the index of the period that starts on half chip 56.5 at the reference;
# it is chosen so that the chips before and after the second wrap differ in most terms
period_number = round(float(probe.code_phase(REFERENCE * SAMPLES + 2 * START)) / LENGTH)
chips = [(NH20 >> k) & 1 for k in range(PILOT_LENGTH)]


def transitions(nh_phase):
    # the second wrap falls between chips n - 1 and n - 2, with n = NH + t + 1
    return sum(chips[(nh_phase + t) % PILOT_LENGTH] != chips[(nh_phase + t - 1) % PILOT_LENGTH]
               for t in range(FIRST - REFERENCE, FIRST - REFERENCE + TERMS))


nh_phase = max(range(PILOT_LENGTH), key=lambda n: (transitions(n), rng.random()))
assert transitions(nh_phase) >= TERMS // 2
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=code_phase, doppler=DOPPLER, carrier_phase=rng.random(),
                   data_index=rng.randrange(10),
                   pilot_index=(nh_phase - period_number) % PILOT_LENGTH,
                   symbols=[rng.choice((-1, 1)) for _ in range(8)])

case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
for address, data in engine.job_writes(first_bin=DOPPLER, bin_count=1, first_block=0,
                                       block_count=2, replays=2, terms=TERMS, threshold=0,
                                       mode=engine.MODE_PILOT, nh_phase=nh_phase,
                                       reference=REFERENCE & MASK32, data_states=data_states,
                                       pilot_states=pilot_states):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)
case.signal((FIRST + TERMS + 2) * SAMPLES - case.signal_time, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

(record,) = case.expected_records(5, 31)
words = record[2]
assert words[0] == 0x10 and words[1] == FIRST and words[3] == TERMS
assert case.model.engine.ties == 0

# every replay of block 0 starts at 2L - 62 or later and so wraps twice
requests = [engine.Request(DOPPLER, (period - REFERENCE) & MASK32, LENGTH, 0, nh_phase,
                           PILOT_LENGTH) for period in range(FIRST, FIRST + TERMS)]
assert all(r.address >= DOUBLE - 62 and r.start == -1 for r in requests)

# the signal is found in block 0 on a cell that reads past the second wrap
assert words[4] >> 16 == 0 and (words[4] & 0xFFFF) in (56, 57)

# the third chip changes the true cell's energy: with the chip after the first wrap used
# after the second as well, the model would give another figure
best = words[4] & 0xFFFF
pilot = chip_values(0x1B00, 0x18ED, *pilot_states, LENGTH, 1000)
data = chip_values(0x1B00, 0x18ED, *data_states, LENGTH, 1000)
energies = []
for crossings_limit in (2, 1):
    total = 0
    for period, request in zip(range(FIRST, FIRST + TERMS), requests):
        pair_i, pair_q = kept[period]
        steps = request.address + np.arange(DOUBLE + 63)
        index = (request.nh_index - np.minimum(steps // DOUBLE, crossings_limit)) % PILOT_LENGTH
        signs = 1 - 2 * ((NH20 >> index) & 1)
        correlations = engine.replay(pair_i, pair_q, request.address, request.rate,
                                     request.phase, data, pilot, signs)
        total += int(engine.term_energy(np.array(correlations), 0, True)[best])
    energies.append(total)
assert energies[0] == words[5]
assert energies[1] != energies[0]
print("true cell %d: energy %d, with two chips %d" % (best, energies[0], energies[1]))
case.finish()

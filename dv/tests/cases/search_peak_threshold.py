import copy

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

REFERENCE = 2
start = 64 * 3 + rng.uniform(10, 50)
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=engine.code_phase_for(start, 0.0, LENGTH, REFERENCE * SAMPLES),
                   carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(8)])
common = dict(first_bin=-2000, bin_count=3, bin_step=2000, first_block=3, block_count=2,
              terms=2, reference=REFERENCE, data_states=data_states, pilot_states=pilot_states)
case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)


def run_job(target, threshold, replays, stop, periods):
    for address, data in engine.job_writes(**common, replays=replays, stop=stop,
                                           threshold=threshold):
        target.write(address, data, expect_error=False)
    target.write(engine.JOB_PUSH, 0, expect_error=False)
    target.signal(periods * SAMPLES, [satellite], CN0)
    target.read(engine.JOB_STATUS)
    target.read(IRQ_STATUS, mask=SEARCH_BITS)
    target.write(IRQ_STATUS, SEARCH_BITS, expect_error=False)
    return target.expected_records(PEAKS, HOST)[-1][2]


def energies(replays, periods):
    """Peak energies of the same job on the same samples, run on a copy with no threshold
    and without stop on detection."""
    probe = copy.deepcopy(case)
    words = run_job(probe, 0, replays, False, periods)
    assert words[0] & 0x10 and all(words[5::2])
    return words[5::2]


# a threshold at the second energy keeps the best cell alone
best, second, third, fourth = energies(6, 6)
assert best > second
words = run_job(case, second, 6, False, 6)
assert words[0] == 0x10 and words[5] == best and words[6:] == [0] * 6

# at the fourth energy three cells stay
best, second, third, fourth = energies(6, 6)
assert third > fourth
words = run_job(case, fourth, 6, False, 6)
assert words[0] == 0x11 and words[5::2] == [best, second, third, 0] and words[10] == 0

# at the best energy of all three groups nothing is detected, so stop on detection never
# ends the job early and the record has the floor alone
best = energies(2, 10)[0]
words = run_job(case, best, 2, True, 10)
assert words[0] == 0x02 and words[2] and words[3] == 6 and words[4:] == [0] * 8
assert case.model.engine.ties == 0
case.finish()

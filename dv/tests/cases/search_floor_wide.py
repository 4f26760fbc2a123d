import copy

from common import IRQ_STATUS, MASK32, Case
from dgnmodel import Dgn, engine
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13
HOST = 31
PEAKS = 5
LEVEL = dict(cn0=None, amplitude=4.0, noise_sigma=0.5)

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))


def uniform(target, count):
    values = [rng.randrange(-8, 8) for _ in range(2 * count)]
    target.samples(values[0::2], values[1::2])
    target.signal_time += count


def run_job(target, feed, periods, **job):
    reference = target.signal_time // SAMPLES + 1
    for address, data in engine.job_writes(reference=reference, data_states=data_states,
                                           pilot_states=pilot_states, **job):
        target.write(address, data, expect_error=False)
    target.write(engine.JOB_PUSH, 0, expect_error=False)
    feed(target, periods * SAMPLES)
    target.read(engine.JOB_STATUS)
    target.read(IRQ_STATUS, mask=SEARCH_BITS)
    target.write(IRQ_STATUS, SEARCH_BITS, expect_error=False)
    return target.expected_records(PEAKS, HOST)[-1][2]


# Uniform samples over the whole range with every pair requantized to +-3 give every cell
# about 2^23 over forty terms, so the floor sums 2,046 cells past 34 bits.
uniform(case, SAMPLES + SAMPLES // 2)
case.write(engine.CAPTURE_THRESHOLD, 1, expect_error=False)
words = run_job(case, uniform, 84, first_block=0, block_count=32, replays=16, terms=40,
                threshold=MASK32)
assert words[0] == 0x00 and words[3] == 80 and words[4:] == [0] * 8
assert words[2] * (2 * LENGTH) >= 1 << 34

# a strong signal on half chip 0 of the capture, whose own cell saturates at 2^32 - 1 in
# terms that leave its neighbours below half of that
case.write(engine.CAPTURE_THRESHOLD, 4, expect_error=False)
reference = case.signal_time // SAMPLES + 1
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=1000,
                   code_phase=engine.code_phase_for(0, 0.0, LENGTH, reference * SAMPLES),
                   carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(40)])


def strong(target, count):
    target.signal(count, [satellite], **LEVEL)


probe = copy.deepcopy(case)
single = run_job(probe, strong, 5, first_block=0, block_count=2, replays=2, terms=1,
                 threshold=0)
term = single[5]
terms = (1 << 32) // term + 2
assert single[4] == 0 and terms * single[7] < 1 << 31 and terms < 64, (term, single[7])

group = dict(first_block=0, block_count=2, replays=2, terms=terms)
words = run_job(case, strong, terms + 3, threshold=MASK32 - 1, **group)
assert words[0] == 0x11 and words[4:6] == [0, MASK32] and words[6:] == [0] * 6
words = run_job(case, strong, terms + 3, threshold=MASK32, **group)
assert words[0] == 0x02 and words[4:] == [0] * 8 and words[2] > MASK32 // 128
assert case.model.engine.ties == 0
case.finish()

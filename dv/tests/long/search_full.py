import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "cases"))

from common import IRQ_STATUS, Case  # noqa: E402
from dgnmodel import Dgn, engine  # noqa: E402
from dgnmodel.signal import Signal  # noqa: E402

# the L5 code length; 19 replays a period fit, since 19 (2L + 127) <= 40 L
LENGTH = 10230
SAMPLES = 4 * LENGTH
CN0 = 50.0
SKIP = 1 << 12
SEARCH_BITS = 1 << 2 | SKIP | 1 << 13

# 20 bins by 38 blocks is 760 pairs, 40 groups of 19; at M = 10 that is 400 periods,
# every one with 19 replays of 64 cells
BINS = dict(first_bin=-30000, bin_count=20, bin_step=3000)
BLOCKS = dict(first_block=0, block_count=38)
REPLAYS = 19
TERMS = 10
GROUPS = 40
REFERENCE = 2

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=8190)
assert engine.budget_fits(REPLAYS, LENGTH)

doppler = 3000 * rng.randrange(-3, 3)
start = rng.uniform(64, 37 * 64)
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=8190,
                   code_phase=engine.code_phase_for(start, doppler, LENGTH, REFERENCE * SAMPLES),
                   doppler=doppler, carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(8)])

case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
for address, data in engine.job_writes(**BINS, **BLOCKS, replays=REPLAYS, terms=TERMS,
                                       threshold=6_000_000, scale=1, reference=REFERENCE,
                                       data_states=data_states, pilot_states=pilot_states):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)

# every fourth group, no replay has been skipped
for group in range(4, GROUPS, 4):
    case.signal((REFERENCE + group * TERMS) * SAMPLES + SAMPLES // 2 - case.signal_time,
                [satellite], CN0)
    case.read(engine.JOB_STATUS)
    case.read(IRQ_STATUS, mask=SEARCH_BITS)

case.signal((REFERENCE + GROUPS * TERMS + 2) * SAMPLES - case.signal_time, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

# the schedule counter: 400 captures with no skip, the last group from period 392
(record,) = case.expected_records(5, 31)
words = record[2]
assert words[0] & 0xF == 0
assert words[3] == GROUPS * TERMS == 400
assert words[1] == REFERENCE + (GROUPS - 1) * TERMS
assert not case.model.engine.skip_seen and case.model.engine.ties == 0
run = case.model.engine.finished_runs[0]
assert len(run.groups) == GROUPS and all(len(group) == REPLAYS for group in run.groups)
assert words[0] >> 4 & 1 and BINS["first_bin"] + BINS["bin_step"] * (words[4] >> 16) == doppler
case.finish()

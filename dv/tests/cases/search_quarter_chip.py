from common import IRQ_STATUS, Case
from dgnmodel import Dgn, engine
from dgnmodel.signal import Signal

# L5 code length, 1 ms periods
LENGTH = 10230
SAMPLES = 4 * LENGTH
CN0 = 52.0
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13

case = Case()
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=8190)

# bins at 0 and 500 Hz, blocks 4 and 5; the signal is at 250 Hz with chip 0 on half chip
# 319.5, a quarter chip from offset 319 (block 4) and offset 320 (block 5)
REFERENCE = 2
START = 319.5
DOPPLER = 250.0
data_states = (0x1FFF, rng.randrange(1, 0x2000))
pilot_states = (0x1FFF, rng.randrange(1, 0x2000))
satellite = Signal(data_states, pilot_states, length=LENGTH, short_cycle=8190,
                   code_phase=engine.code_phase_for(START, DOPPLER, LENGTH, REFERENCE * SAMPLES),
                   doppler=DOPPLER, carrier_phase=rng.random(), data_index=rng.randrange(10),
                   pilot_index=rng.randrange(20), symbols=[rng.choice((-1, 1)) for _ in range(8)])

case.signal(SAMPLES + SAMPLES // 2, [satellite], CN0)
for address, data in engine.job_writes(first_bin=0, bin_count=2, bin_step=500, first_block=4,
                                       block_count=2, replays=4, terms=2, threshold=10_000_000,
                                       scale=1, reference=REFERENCE, data_states=data_states,
                                       pilot_states=pilot_states):
    case.write(address, data, expect_error=False)
case.write(engine.JOB_PUSH, 0, expect_error=False)
case.signal((REFERENCE + 4) * SAMPLES - case.signal_time, [satellite], CN0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

(record,) = case.expected_records(5, 31)
words = record[2]
assert words[0] == 0x10 and words[1] == REFERENCE and words[3] == 2
assert case.model.engine.ties == 0

# the 0 Hz bin has no code Doppler, so both straddling cells are in its list
cells = {(word >> 16, word & 0xFFFF): energy for word, energy in zip(words[4::2], words[5::2])}
assert (0, 319) in cells and (0, 320) in cells
case.finish()

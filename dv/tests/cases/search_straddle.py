import math
import random

from common import IRQ_STATUS, Case
from dgnmodel import Dgn, engine
from dgnmodel.signal import Signal

# L5 code length, 1 ms periods
LENGTH = 10230
SAMPLES = 4 * LENGTH
CN0 = 52.0
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13

# chip 0 on half chip 319.5 at the job's reference, a quarter chip from offset 319 (block
# 4) and offset 320 (block 5), and the signal 250 Hz from both bins; twelve terms of one
# period each. search_straddle_4khz runs the same at 4 kHz, split off so that each case
# fits the time of a coverage run.
START = 319.5
TERMS = 12
REFERENCES = (2,)
STRADDLE = (319, 320)


def scenario(case, dopplers, draws):
    """Both jobs on one stream: the signal of each job from its reference onwards."""
    case.model = Dgn(engine=True)
    case.idle(30)
    case.setup_codes(length=LENGTH, short_cycle=8190)
    for (doppler, first_bin), reference in zip(dopplers, REFERENCES):
        satellite = Signal(draws["data_states"], draws["pilot_states"], length=LENGTH,
                           short_cycle=8190,
                           code_phase=engine.code_phase_for(START, doppler, LENGTH,
                                                            reference * SAMPLES),
                           doppler=doppler, carrier_phase=draws["carrier_phase"],
                           data_index=draws["data_index"], pilot_index=draws["pilot_index"],
                           symbols=draws["symbols"])
        case.signal((reference - 1) * SAMPLES + SAMPLES // 2 - case.signal_time, [satellite],
                    CN0)
        for address, data in engine.job_writes(first_bin=first_bin, bin_count=2,
                                               bin_step=500, first_block=4, block_count=2,
                                               replays=4, terms=TERMS, threshold=10_000_000,
                                               scale=1, reference=reference,
                                               data_states=draws["data_states"],
                                               pilot_states=draws["pilot_states"]):
            case.write(address, data, expect_error=False)
        case.write(engine.JOB_PUSH, 0, expect_error=False)
        case.signal((reference + TERMS + 2) * SAMPLES - case.signal_time, [satellite], CN0)
        case.read(engine.JOB_STATUS)
        case.read(IRQ_STATUS, mask=SEARCH_BITS)
    return case.expected_records(5, 31)


def straddling_cells(record):
    words = record[2]
    cells = {(word >> 16, word & 0xFFFF): energy for word, energy in zip(words[4::2], words[5::2])}
    assert sorted(cells) == [(b, offset) for b in (0, 1) for offset in STRADDLE], cells
    return cells


def main(job):
    jobs = (job,)
    case = Case()
    choices = random.Random(case.seed)
    draws = dict(data_states=(0x1FFF, choices.randrange(1, 0x2000)),
                 pilot_states=(0x1FFF, choices.randrange(1, 0x2000)),
                 carrier_phase=choices.random(), data_index=choices.randrange(10),
                 pilot_index=choices.randrange(20),
                 symbols=[choices.choice((-1, 1)) for _ in range(8)])
    records = scenario(case, jobs, draws)

    # the same stream and noise with the signal at 0 Hz and bins at -250 and +250 Hz, run on
    # the model alone; it is the zero-Doppler value of the same quarter chip and 250 Hz offset
    still = Case()
    still_records = scenario(still, [(0.0, -250)], draws)

    assert case.model.engine.ties == 0
    for (doppler, first_bin), reference, record, reference_record in zip(jobs, REFERENCES, records,
                                                                        still_records):
        words = record[2]
        assert words[1] == reference and words[3] == TERMS
        assert not case.model.engine.skip_seen

        # the code Doppler of 4 kHz moves the start by 0.7 half chip over the job, so the
        # rounded start of both bins steps back by one half chip within the terms
        starts = {engine.Request(first_bin + 500 * b, t, LENGTH, 5, 0, 20).start
                  for b in (0, 1) for t in range(TERMS)}
        assert starts == ({320, 319} if doppler > 1000 else {320})

        # the true cell, the better of the two straddling cells, within 1 dB of the same cell
        # at zero Doppler
        true_cell = max(straddling_cells(record).values())
        still_cell = max(straddling_cells(reference_record).values())
        loss = 10 * math.log10(true_cell / still_cell)
        print("%.0f Hz: true cell %d, zero Doppler %d, %.2f dB" % (doppler, true_cell, still_cell,
                                                                   loss))
        assert abs(loss) < 1.0
    case.finish()


if __name__ == "__main__":
    main((250.0, 0))

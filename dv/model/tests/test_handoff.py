from fractions import Fraction
from math import ceil, floor

import numpy as np
import pytest

from dgnmodel import Dgn, regs
from dgnmodel import engine as eng
from dgnmodel.lane import CodeSetup

TWO32 = 1 << 32


def signed(value):
    value %= TWO32
    return value - TWO32 if value >= 1 << 31 else value


def exact_rate(frequency):
    return signed(floor(Fraction(frequency * 53740, 256)))


def exact_doppler(rate, length):
    return signed(floor(Fraction(rate * 2 * length * 37347542, 1 << 31)))


def exact_position(offset, t, doppler, length):
    return floor(Fraction(offset) + Fraction(1, 2) - Fraction(t * doppler, TWO32)) % (2 * length)


def request(position, period, length=1023, pilot_index=0, pilot_length=20, carrier_rate=0):
    return eng.Reacquisition(3, 7, position, period, pilot_index, pilot_length, length,
                             carrier_rate, (1, 2), (3, 4))


# reacquisition request

def test_next_period_begins_after_the_dump():
    length = 1023
    samples = 4 * length
    mid = request(1000, 41, length, pilot_index=19)
    assert (mid.reference, mid.offset, mid.nh_phase) == (41, 500, 0)
    odd = request(samples - 2, 41, length, pilot_index=4)
    assert (odd.reference, odd.offset, odd.nh_phase) == (41, 2 * length - 1, 5)


def test_dump_on_the_last_sample_refers_to_the_next_period():
    length = 1023
    last = request(4 * length - 1, 41, length, pilot_index=9, pilot_length=10)
    assert (last.reference, last.offset, last.nh_phase) == (42, 0, 0)
    wrapped = request(4 * length - 1, TWO32 - 1, length)
    assert (wrapped.reference, wrapped.offset) == (0, 0)


def test_window_is_centred_on_the_offset():
    # L = 1,023: 2,046 half chips in B = 32 blocks; blocks are signed and not wrapped
    length = 1023
    assert eng.code_blocks(length) == 32 == ceil(Fraction(2 * length, 64))
    assert eng.code_blocks(40) == 2 and eng.code_blocks(16) == 1 and eng.code_blocks(10230) == 320
    cases = [
        # (L, offset, c, first block, R)
        (1023, 0, 1, 0, 1), (1023, 40, 1, 0, 1), (1023, 63, 1, 0, 1), (1023, 64, 1, 1, 1),
        (1023, 1, 2, -1, 2), (1023, 31, 2, -1, 2), (1023, 32, 2, 0, 2), (1023, 95, 2, 0, 2),
        (1023, 100, 3, 0, 3), (1023, 2045, 3, 30, 3), (1023, 2045, 2, 31, 2),
        (1023, 0, 9, -4, 9), (1023, 2045, 9, 27, 9),
        (16, 0, 2, 0, 1), (16, 31, 9, 0, 1), (40, 10, 9, -1, 2), (40, 79, 2, 0, 2),
    ]
    for length, offset, blocks, first, count in cases:
        made = request(2 * offset, 5, length).window(blocks, length)
        assert made.offset == offset
        assert (made.first_block, made.block_count) == (first, count), (length, offset, blocks)


@pytest.mark.parametrize("length", [16, 40, 100, 1023])
def test_window_middle_is_within_half_a_block_of_the_offset(length):
    blocks_in_code = ceil(Fraction(2 * length, 64))
    for blocks in range(1, 10):
        for offset in range(2 * length):
            made = request(2 * offset, 5, length).window(blocks, length)
            job = eng.Job.reacquisition(made, eng.reacq_config(blocks=blocks), 0)
            walk = [block for _, block in job.pairs()]
            count = min(blocks, blocks_in_code)
            assert walk == list(range(walk[0], walk[0] + count))
            middle = 32 * (walk[0] + walk[-1] + 1)
            assert middle - 32 <= offset < middle + 32
            assert job.replays == count and not job.refused(length)


def test_start_of_a_block_before_the_code_keeps_its_wrap():
    # block -1 starts 64 half chips before pair 0, in the code period before the reference,
    # so its NH index is one more than the job's NH phase
    length = 1023
    made = eng.Request(None, 0, length, -1, 19, 20, rate=0)
    assert (made.start, made.address, made.wraps, made.nh_index) == (-64, 1982, -1, 0)
    late = eng.Request(None, 3, length, 32, 5, 20, rate=0)
    assert (late.start, late.address, late.wraps, late.nh_index) == (2048, 2, 1, 7)


def test_reacquisition_job_fields():
    made = request(5000, 99, 1023, pilot_index=7, carrier_rate=-123457).window(5, 1023)
    config = eng.reacq_config(blocks=1, terms=3, coherent=20, scale=6)
    job = eng.Job.reacquisition(made, config, 0x1234_5678)
    # c at the request, K, M, scale and threshold at the take
    assert (job.replays, job.block_count, job.bin_count, job.first_block) == (5, 5, 1, 37)
    assert (job.terms, job.coherent, job.scale, job.threshold) == (3, 20, 6, 0x1234_5678)
    assert job.mode == eng.MODE_PILOT and job.stop_on_detection
    assert (job.reference, job.nh_phase, job.source, job.generation) == (99, 8, 3, 7)
    assert job.rate(0) == -246914
    assert (job.data_states, job.pilot_states) == ((1, 2), (3, 4))
    assert not job.refused(1023)
    # five blocks fit the budget at L = 1,023 but not once L is 16
    assert job.refused(16)


def test_job_refused_at_the_take_stops_its_channel():
    engine = eng.Engine()
    short = CodeSetup(0, 0, 16, 16, 0, 1, 0, 1)
    waiting = request(5000, 99, 1023).window(5, 1023)
    waiting.advances = 4
    engine.requests.append(waiting)
    events = []
    engine._start_next(100, short, events)
    assert events == [(None, 1 << regs.IRQ_JOB_REFUSED)]
    assert engine.run is None and engine.status() == 0
    (stop,) = engine.take_actions()
    assert isinstance(stop, eng.ChannelStop)
    assert (stop.channel, stop.generation, stop.advances) == (3, 7, 4)


# host bins and handoff values

def test_rate_of_a_host_bin():
    staged = dict.fromkeys(eng.STAGING, 0)
    for address, data in eng.job_writes(first_bin=-8000, bin_count=33, bin_step=500):
        staged[address] = data
    job = eng.Job(staged, 0)
    for bin_index, frequency in ((0, -8000), (3, -6500), (16, 0), (17, 500), (32, 8000)):
        rate = exact_rate(frequency)
        assert job.rate(bin_index) == rate
        assert eng.handoff_carrier_rate(rate) == floor(Fraction(rate, 2))
    assert job.rate(3) == -1364493
    assert eng.handoff_carrier_rate(job.rate(3)) == -682247
    # a channel's rate doubled and halved again is its own
    for carrier in (-682247, -1, 0, 1, 682246):
        assert eng.handoff_carrier_rate(2 * carrier) == carrier


def test_code_doppler_against_the_chip_rate():
    # at L = 10,230 a period is 1 ms, and the code moves by F / 115 chips a second
    for frequency in (-8000, -500, 250, 4600):
        rate = exact_rate(frequency)
        doppler = eng.code_doppler(rate, 10230)
        assert doppler == exact_doppler(rate, 10230)
        half_chips = doppler / TWO32
        assert abs(half_chips / (2 * frequency / 115 / 1000) - 1) < 1e-4


def test_code_rate_is_clamped():
    for carrier, nominal in ((-1000, 0), (-(1 << 31), 0x1000_0000), (1000, 0xFFFF_FFFF),
                             ((1 << 31) - 1, 0xF000_0000), (682246, 0x4000_0000),
                             (-682247, 0x4000_0000)):
        exact = nominal + floor(Fraction(carrier * 37347542, TWO32))
        assert eng.handoff_code_rate(carrier, nominal) == min(max(exact, 0), TWO32 - 1)
    assert eng.handoff_code_rate(-1000, 0) == 0
    assert eng.handoff_code_rate(1000, 0xFFFF_FFFF) == 0xFFFF_FFFF
    assert eng.handoff_code_rate(-682247, 0x4000_0000) == 0x4000_0000 - 5933


@pytest.mark.parametrize("frequency,offset", [(5000, 0), (5000, 3), (-5000, 2045),
                                              (-5000, 2040), (0, 1022)])
def test_arm_position_across_the_capture_boundary(frequency, offset):
    # 2,000 periods of 0.1 ms at +-5 kHz move the code by about 17 half chips, so the
    # projected offset crosses the capture start downward and the capture end upward
    length = 1023
    rate = exact_rate(frequency)
    doppler = exact_doppler(rate, length)
    reference = TWO32 - 1824
    last = 168
    arm_period = last + 8
    t = (arm_period - reference) % TWO32
    assert t == 2000
    position = exact_position(offset, t, doppler, length)
    arm = eng.handoff_arm_time(offset, doppler, last, reference, length)
    assert arm == arm_period << 16 | 2 * position
    unwrapped = floor(Fraction(offset) + Fraction(1, 2) - Fraction(t * doppler, TWO32))
    if frequency > 0 and offset < 5:
        assert unwrapped < 0 and position > 2 * length - 20
    if frequency < 0 and offset > 2030:
        assert unwrapped >= 2 * length and position < 20


def test_arm_period_keeps_its_low_sixteen_bits():
    arm = eng.handoff_arm_time(10, 0, 0x0003_FFFE, 0x0003_FFF0, 100)
    assert arm == 0x0006_0000 | 20
    arm = eng.handoff_arm_time(10, 0, TWO32 - 2, TWO32 - 3, 100)
    assert arm == 6 << 16 | 20


def test_handoff_registers_from_a_peak():
    length = 1023
    rate = exact_rate(-6500)
    doppler = exact_doppler(rate, length)
    handoff = eng.Handoff(5, 9, rate, 1500, 60, 40, length, (0x1FFF, 0x0123), (0x1FFF, 0x0456))
    carrier = floor(Fraction(rate, 2))
    writes = dict(handoff.registers(0x4000_0000))
    assert writes == {
        regs.INIT_CARRIER_RATE: carrier % TWO32,
        regs.INIT_CODE_RATE: 0x4000_0000 + floor(Fraction(carrier * 37347542, TWO32)),
        regs.INIT_CODE_PHASE: 0,
        regs.ARM_TIME: 68 << 16 | 2 * exact_position(1500, 28, doppler, length),
        regs.INIT_DATA_STATES: 0x0123_1FFF,
        regs.INIT_PILOT_STATES: 0x0456_1FFF,
    }


# registers and host jobs

def test_reacq_registers():
    dgn = Dgn()
    assert dgn.read(eng.REACQ_CONFIG) == (0x000A_0102, False)
    assert dgn.read(eng.REACQ_THRESHOLD) == (0, False)
    # reserved bits read as zero
    assert not dgn.write(eng.REACQ_CONFIG, 0xF0E4_01F1)
    assert dgn.read(eng.REACQ_CONFIG) == (0x0064_0101, False)
    legal = eng.reacq_config(blocks=9, terms=255, coherent=100, scale=15)
    assert not dgn.write(eng.REACQ_CONFIG, legal)
    assert dgn.read(eng.REACQ_CONFIG) == (0x0F64_FF09, False)
    for bad in (eng.reacq_config(blocks=0), eng.reacq_config(blocks=10),
                eng.reacq_config(terms=0), eng.reacq_config(coherent=0),
                eng.reacq_config(coherent=101), 0xFFFF_FFFF):
        assert dgn.write(eng.REACQ_CONFIG, bad)
        assert dgn.read(eng.REACQ_CONFIG) == (0x0F64_FF09, False)
    assert not dgn.write(eng.REACQ_THRESHOLD, 0xDEAD_BEEF)
    assert dgn.read(eng.REACQ_THRESHOLD) == (0xDEAD_BEEF, False)
    dgn.core_reset()
    assert dgn.read(eng.REACQ_CONFIG) == (0x000A_0102, False)


def test_cells_count_from_the_first_cell():
    # L = 40: 80 half chips; a job from block 1 keeps cells 64 to 143 and reports them
    # modulo 80, and one from block 0 keeps cells 0 to 79 as before
    rng = np.random.default_rng(5)
    for first_block, kept in ((1, list(range(64, 80)) + list(range(64))), (0, range(80))):
        dgn = Dgn()
        assert not dgn.write(regs.CODE_LENGTH, 40 | 40 << 16)
        for address, data in eng.job_writes(first_block=first_block, block_count=3,
                                            replays=3, threshold=0):
            assert not dgn.write(address, data)
        assert not dgn.write(eng.JOB_PUSH, 0)
        dgn.samples(rng.integers(-8, 8, 4 * 160), rng.integers(-8, 8, 4 * 160))
        (run,) = dgn.engine.finished_runs
        assert run.floor_count == 80
        # in the order cells leave the accumulator, so the earliest of equal energies wins
        energies = {}
        for slot, (_, block) in enumerate(run.groups[0]):
            for offset in reversed(range(64)):
                cell = 64 * block + offset
                if cell < 64 * first_block + 80:
                    energies[cell % 80] = int(run.energy[slot][offset])
        assert sorted(energies) == sorted(kept)
        (record,) = [r for r in dgn.records() if r.type == regs.RECORD_PEAKS]
        best = max(energies.items(), key=lambda item: item[1])
        assert record.words[4] & 0xFFFF == best[0]
        assert record.words[5] == best[1]
        assert record.words[2] == sum(energies.values()) // 80

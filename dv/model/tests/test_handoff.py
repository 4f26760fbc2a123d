from fractions import Fraction
from math import ceil, floor

import pytest

from dgnmodel import Dgn, regs
from dgnmodel import engine as eng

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


def test_first_block_is_centred_and_wraps():
    # L = 1,023: 2,046 half chips in B = 32 blocks, the last one partly past the code end
    length = 1023
    assert eng.code_blocks(length) == 32 == ceil(Fraction(2 * length, 64))
    assert eng.code_blocks(40) == 2 and eng.code_blocks(16) == 1 and eng.code_blocks(10230) == 320
    cases = [
        # (offset, c, first block)
        (0, 1, 0), (31, 1, 0), (32, 1, 1), (95, 2, 0), (96, 2, 1),
        (0, 9, 28), (100, 3, 1), (2045, 3, 31), (2016, 2, 31), (1990, 4, 29),
    ]
    for offset, blocks, first in cases:
        made = request(2 * offset, 5, length)
        assert made.offset == offset
        assert made.first_block(blocks, length) == first, (offset, blocks)


@pytest.mark.parametrize("length", [16, 40, 100, 1023])
def test_block_walk_is_centred_on_the_nearest_block_start(length):
    # block c // 2 of the walk starts at the block start nearest the offset, ties upward
    blocks_in_code = ceil(Fraction(2 * length, 64))
    for blocks in range(1, 10):
        for offset in range(2 * length):
            made = request(2 * offset, 5, length)
            job = eng.Job.reacquisition(made, eng.reacq_config(blocks=blocks), 0, length)
            walk = [block for _, block in job.pairs(length)]
            nearest = floor(Fraction(offset, 64) + Fraction(1, 2))
            assert len(walk) == blocks
            assert walk[blocks // 2] == nearest % blocks_in_code
            assert all((b - a) % blocks_in_code == 1 % blocks_in_code
                       for a, b in zip(walk, walk[1:]))


def test_reacquisition_job_fields():
    made = request(5000, 99, 1023, pilot_index=7, carrier_rate=-123457)
    config = eng.reacq_config(blocks=5, terms=3, coherent=20, scale=6)
    job = eng.Job.reacquisition(made, config, 0x1234_5678, 1023)
    assert (job.replays, job.block_count, job.bin_count) == (5, 5, 1)
    assert (job.terms, job.coherent, job.scale, job.threshold) == (3, 20, 6, 0x1234_5678)
    assert job.mode == eng.MODE_PILOT and job.stop_on_detection
    assert (job.reference, job.nh_phase, job.source, job.generation) == (99, 8, 3, 7)
    assert job.rate(0) == -246914
    assert (job.data_states, job.pilot_states) == ((1, 2), (3, 4))
    assert not job.refused(1023)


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
    last = 172
    arm_period = last + 4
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
    assert arm == 0x0002_0000 | 20
    arm = eng.handoff_arm_time(10, 0, TWO32 - 2, TWO32 - 3, 100)
    assert arm == 2 << 16 | 20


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
        regs.ARM_TIME: 64 << 16 | 2 * exact_position(1500, 24, doppler, length),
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


def test_host_block_walk_wraps_modulo_b():
    # L = 40: 80 half chips in two blocks, so blocks 1, 0, 1 follow block 0
    staged = dict.fromkeys(eng.STAGING, 0)
    for address, data in eng.job_writes(bin_count=2, first_block=1, block_count=3):
        staged[address] = data
    job = eng.Job(staged, 0)
    assert job.pairs(40) == [(0, 1), (0, 0), (0, 1), (1, 1), (1, 0), (1, 1)]
    # a first block past the code end is taken modulo B too
    staged[eng.JOB_BLOCKS] = 5 | 2 << 16
    assert eng.Job(staged, 0).pairs(40) == [(0, 1), (0, 0), (1, 1), (1, 0)]

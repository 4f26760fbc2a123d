import math

import pytest

from dgnmodel import loop
from dgnmodel.regs import Config, make_config

HALF = 1 << 23
QUARTER = 1 << 22
CORDIC_ERROR = 300


def cycles(angle):
    return angle / 2 ** 24


def test_fll_cross_and_dot_hand_worked():
    # the second half is the first turned by atan(4/3), on both components
    ef, cross, dot = loop.fll_discriminator((10000, 0, 8000, 0), (6000, 8000, 4800, 6400))
    assert cross == 10000 * 8000 + 8000 * 6400
    assert dot == 10000 * 6000 + 8000 * 4800
    assert abs(ef - 2476042) < CORDIC_ERROR


def test_fll_shift_applies_to_all_eight_sums():
    # 40000 needs a shift of 2 to fit 15 bits, and the data sums lose their low bits too
    _, cross, dot = loop.fll_discriminator((40000, 0, 8003, 0), (24000, 32000, 4803, 6403))
    assert cross == 10000 * 8000 + 2000 * 1600
    assert dot == 10000 * 6000 + 2000 * 1200
    _, cross, _ = loop.fll_discriminator((16383, -16384, 0, 0), (0, 0, 0, 0))
    assert cross == 0


@pytest.mark.parametrize("offset_hz", [200.0, -250.0, 260.0, 900.0])
def test_fll_sees_a_known_frequency_offset(offset_hz):
    # L5 half period of 0.5 ms: the phase gained is offset x 0.5 ms
    gained = offset_hz * 0.5e-3
    amplitude = 12000
    first = (amplitude, 0, -amplitude // 2, 0)
    turn = complex(math.cos(2 * math.pi * gained), math.sin(2 * math.pi * gained))
    pilot = amplitude * turn
    data = -amplitude // 2 * turn
    second = (round(pilot.real), round(pilot.imag), round(data.real), round(data.imag))
    ef, _, _ = loop.fll_discriminator(first, second)
    expected = (gained + 0.5) % 1.0 - 0.5
    assert abs(cycles(ef) - expected) < 2e-4


def test_fll_job_updates_the_integrator_only():
    config = Config(make_config(loop=True))
    state = loop.LoopState()
    state.w1c = 1000
    state.w2c = 77
    state.carrier_aiding = -300
    first = [0] * 12
    second = [0] * 12
    first[loop.PPI], first[loop.DPI] = 10000, 8000
    second[loop.PPI], second[loop.PPQ], second[loop.DPI], second[loop.DPQ] = 6000, 8000, 4800, 6400
    ef = loop.fll_discriminator((10000, 0, 8000, 0), (6000, 8000, 4800, 6400))[0]
    carrier, code, got_ef, _ = state.fll_job(first, second, 1 << 30, [0] * 6, 0x4000_0000, config)
    assert got_ef == ef
    assert state.w1c == 1000 + (ef >> 2)
    assert carrier == -300 + 1000 + (ef >> 2)
    assert state.w2c == 77
    assert code == 0x4000_0000


def test_costas_folds_the_pilot_prompt():
    config = Config(make_config(loop=True))
    for i, q in ((5000, 1000), (-5000, -1000)):
        state = loop.LoopState()
        state.w1c = 10
        sums = [0] * 12
        sums[loop.PPI], sums[loop.PPQ] = i, q
        ec = loop.atan2_cordic(1000, 5000)
        carrier, _, got, _ = state.costas_job(sums, 1 << 31, 1 << 28, [0] * 6, 0, config)
        assert got == ec
        assert state.w1c == 10 + (ec >> 4)
        assert carrier == 10 + (ec >> 4) + ((ec << 31) >> 32)


def test_costas_negative_gain_rounds_toward_minus_infinity():
    config = Config(make_config(loop=True))
    state = loop.LoopState()
    sums = [0] * 12
    sums[loop.PPI], sums[loop.PPQ] = 5000, 1000
    ec = loop.atan2_cordic(1000, 5000)
    carrier, _, _, _ = state.costas_job(sums, -1, -1, [0] * 6, 0, config)
    assert state.w1c == -1
    assert carrier == -2
    assert ec > 0


def test_costas_and_fll_run_the_code_loop_on_full_sums():
    config = Config(make_config(loop=True, carrier_aided=True))
    first = [0] * 12
    second = [0] * 12
    first[loop.PEI], first[loop.PPI], first[loop.PLI] = 1500, 2000, 500
    second[loop.PEI], second[loop.PPI], second[loop.PLI] = 1500, 2000, 500
    full = [a + b for a, b in zip(first, second)]
    coefficients = [0, 0, 0, 1 << 30, 0, 0]
    state = loop.LoopState()
    carrier, code, _, ed = state.fll_job(first, second, 0, coefficients, 0x4000_0000, config)
    assert ed == loop.code_discriminator(full)
    assert abs(ed - 32768) <= 4
    assert code == 0x4000_0000 + loop.carrier_aid(carrier) + (ed >> 2)


# CUSUM

def angle_sums(pilot_cycles, data_cycles, amplitude=1 << 20):
    sums = [0] * 12
    sums[loop.PPI] = round(amplitude * math.cos(2 * math.pi * pilot_cycles))
    sums[loop.PPQ] = round(amplitude * math.sin(2 * math.pi * pilot_cycles))
    sums[loop.DPI] = round(amplitude * math.cos(2 * math.pi * data_cycles))
    sums[loop.DPQ] = round(amplitude * math.sin(2 * math.pi * data_cycles))
    return sums


def test_wrap_angle():
    assert loop.wrap_angle(HALF) == -HALF
    assert loop.wrap_angle(-HALF) == -HALF
    assert loop.wrap_angle(HALF - 1) == HALF - 1
    assert loop.wrap_angle(3 * HALF + 5) == -HALF + 5


def test_cusum_toggles_after_a_steady_half_cycle_step():
    # pilot and data both at 0.3 cycle: the folded data reads -0.2, half a cycle off
    sums = angle_sums(0.3, 0.3)
    ep = loop.atan2_cordic(sums[loop.PPQ], sums[loop.PPI])
    ea = loop.atan2_cordic(-sums[loop.DPQ], -sums[loop.DPI])
    assert abs(cycles(ep) - 0.3) < 1e-4 and abs(cycles(ea) + 0.2) < 1e-4
    dd = loop.wrap_angle(ea - ep)
    assert abs(dd + HALF) < 2 * CORDIC_ERROR

    drift = 1 << 20
    threshold = 1 << 24
    cusum = loop.Cusum()
    expected_gn = 0
    for job in range(3):
        ec, ed, got_dd, toggled = cusum.step(ep, sums[loop.DPI], sums[loop.DPQ], drift, threshold)
        expected_gn = expected_gn - dd - drift
        # gn is 7/8, 14/8 and 21/8 of a half cycle past the drift; the third reaches H
        if job < 2:
            assert not toggled
            assert (cusum.gp, cusum.gn, cusum.h) == (0, expected_gn, 0)
            assert (ed, got_dd) == (ea, dd)
            assert ec == ep
        else:
            assert toggled
            assert (cusum.gp, cusum.gn, cusum.h) == (0, 0, HALF)
            assert ed == loop.wrap_angle(ea + HALF)
            assert got_dd == loop.wrap_angle(ea + HALF - ep)
            assert abs(got_dd) < 2 * CORDIC_ERROR
            assert ec == (ep + ed) >> 1

    # agreeing data keeps h, and a slip back to the first half plane toggles again
    ec, _, _, toggled = cusum.step(ep, sums[loop.DPI], sums[loop.DPQ], drift, threshold)
    dd = loop.wrap_angle(loop.wrap_angle(ea + HALF) - ep)
    assert not toggled and cusum.h == HALF and ec == ep + (dd >> 1)
    assert cusum.gp + cusum.gn < drift


def test_cusum_drift_absorbs_small_differences():
    cusum = loop.Cusum()
    sums = angle_sums(0.01, 0.02)
    ep = loop.atan2_cordic(sums[loop.PPQ], sums[loop.PPI])
    for _ in range(50):
        ec, ed, dd, toggled = cusum.step(ep, sums[loop.DPI], sums[loop.DPQ], 1 << 18, 1 << 20)
        assert not toggled
        assert 0 < dd < 1 << 18
        assert ec == (ep + ed) >> 1
    assert cusum.gp == 0 and cusum.gn == 0


def test_cusum_disagreeing_data_leaves_the_pilot_alone():
    # the data a fifth of a cycle off: no fold, no toggle yet, and ec is the pilot's
    cusum = loop.Cusum()
    sums = angle_sums(0.0, 0.2)
    ep = loop.atan2_cordic(sums[loop.PPQ], sums[loop.PPI])
    ec, _, dd, toggled = cusum.step(ep, sums[loop.DPI], sums[loop.DPQ], 0, 1 << 30)
    assert not toggled and dd >= 1 << 21 and ec == ep
    assert cusum.gp == dd and cusum.gn == 0


def test_cusum_sums_clamp():
    cusum = loop.Cusum()
    cusum.gp = (1 << 31) - 10
    sums = angle_sums(0.0, 0.2)
    ep = loop.atan2_cordic(sums[loop.PPQ], sums[loop.PPI])
    cusum.step(ep, sums[loop.DPI], sums[loop.DPQ], 0, (1 << 31) - 1)
    assert cusum.h == HALF and cusum.gp == 0
    cusum = loop.Cusum()
    cusum.gp = (1 << 31) - 10
    # no register value of H lies above the clamp, so 2^31 never toggles
    cusum.step(ep, sums[loop.DPI], sums[loop.DPQ], 0, 1 << 31)
    assert cusum.gp == (1 << 31) - 1


def test_dual_mode_job_uses_the_average_when_data_agrees():
    config = Config(make_config(loop=True, track_mode=1))
    sums = angle_sums(0.05, 0.06)
    state = loop.LoopState()
    cusum = loop.Cusum()
    _, _, ec, _ = state.job(sums, [1 << 30, 0, 0, 0, 0, 0], 0, config, cusum=cusum,
                            cusum_drift=0, cusum_threshold=1 << 30)
    ep = loop.atan2_cordic(sums[loop.PPQ], sums[loop.PPI])
    ea = loop.atan2_cordic(sums[loop.DPQ], sums[loop.DPI])
    assert ec == (ep + ea) >> 1
    assert state.w1c == 0
    assert cusum.gp == ea - ep


# lock and C/N0

def test_log_table():
    assert loop.LOG_TABLE[0] == 0
    assert loop.LOG_TABLE[32] == 150
    assert loop.LOG_TABLE[63] == 253
    assert all(b > a for a, b in zip(loop.LOG_TABLE, loop.LOG_TABLE[1:]))


@pytest.mark.parametrize("value, expected", [
    (1, 0), (2, 256), (3, 256 + 150), (54, 5 * 256 + 193), (100, 6 * 256 + 165),
    (127, 6 * 256 + 253), (128, 7 * 256), (346, 8 * 256 + 109), (1000, 9 * 256 + 247),
    (1001, 9 * 256 + 247), ((1 << 40) + (1 << 39), 40 * 256 + 150)])
def test_lg(value, expected):
    assert loop.lg(value) == expected


def test_cn0_estimate_hand_worked():
    # P = 50, 150, 50, 150: S2 = 400, S4 = 50000, D = 120000, r = 346, e = 54
    # lg(346) - lg(54) = 2157 - 1473 = 684, and 684 x 49321 >> 18 = 128
    assert loop.cn0_estimate(400, 50000, 4, 0) == 128
    assert loop.cn0_estimate(400, 50000, 4, -128) == 0
    assert loop.cn0_estimate(400, 50000, 4, -129) == 0
    assert loop.cn0_estimate(400, 50000, 4, 600) == 728
    assert loop.cn0_estimate(400, 50000, 4, 65535) == 65535


def test_cn0_estimate_d_and_e_at_the_limits():
    # D < 0 and D = 0 give 0
    assert loop.cn0_estimate(200, 40000, 4, 500) == 0
    assert loop.cn0_estimate(100, 10000, 2, 500) == 0
    # D > 0 with e = 0 (constant power) and e < 0 give 65535
    assert loop.cn0_estimate(400, 40000, 4, -500) == 65535
    assert loop.cn0_estimate(3, 5, 1, 0) == 65535


def test_cn0_moments_over_jobs():
    estimator = loop.Cn0()
    powers = []
    for i, q in ((5, 5), (-5, -5), (7, 1), (1, 7)):
        sums = [0] * 12
        sums[loop.PPI], sums[loop.PPQ] = i << 3, q << 3
        powers.append(i * i + q * q)
        done = estimator.job(sums, 4, 3, 16)
        assert done == (len(powers) == 4)
    s2 = sum(powers)
    s4 = sum(p * p for p in powers)
    assert (s2, s4) == (200, 10000)
    # D = 2 x 40000 - 4 x 10000 = 40000, r = 200, e = 0
    assert estimator.estimate == 65535
    assert (estimator.s2, estimator.s4, estimator.count) == (0, 0, 0)


def test_cn0_power_clamps_after_the_shift():
    sums = [0] * 12
    sums[loop.PPI], sums[loop.PPQ] = 5000 << 1, -5000 << 1
    assert loop.cn0_power(sums, 1) == 2047 ** 2 + 2048 ** 2
    assert loop.cn0_power(sums, 3) == 1250 ** 2 * 2


def test_cn0_off_keeps_the_last_estimate():
    estimator = loop.Cn0()
    estimator.estimate = 333
    sums = [0] * 12
    sums[loop.PPI] = 100
    assert not estimator.job(sums, 0, 0, 0)
    assert estimator.estimate == 333 and estimator.count == 0


@pytest.mark.parametrize("i, q, threshold, hit", [
    (100, 0, 4095, True), (0, 0, 0, True), (0, 0, 1, True), (100, 100, 0, True),
    (100, 100, 1, False), (30, 10, 3276, True), (30, 10, 3277, False), (-100, 0, 4095, True),
    (1 << 20, 1 << 19, 2457, True), (1 << 20, 1 << 19, 2458, False)])
def test_lock_hit_threshold(i, q, threshold, hit):
    # (a - b) 2^12 >= T (a + b): 30, 10 gives 800 x 4096 against 1000 T
    sums = [0] * 12
    sums[loop.PPI], sums[loop.PPQ] = i, q
    assert loop.lock_hit(sums, threshold) == hit


def test_lock_runs():
    detector = loop.LockDetector()
    pattern = [True, True, False, True, True, True, False, False, True, False, False, False]
    changes = [detector.job(hit, 3, 3) for hit in pattern]
    assert changes == [False] * 5 + [True] + [False] * 5 + [True]
    assert not detector.locked
    # a count of 0 turns that change off
    detector = loop.LockDetector()
    assert not any(detector.job(True, 0, 1) for _ in range(100))
    detector.locked = True
    assert not any(detector.job(False, 1, 0) for _ in range(100))


def test_cusum_mean_holds_across_the_half_cycle_wrap():
    # pilot just short of half a cycle, corrected data just past it on the other side
    cusum = loop.Cusum()
    cusum.h = HALF
    ep = loop.atan2_cordic(300, -100000)
    ea = loop.atan2_cordic(500, 100000)
    assert HALF - ep < 1 << 16 and 0 < ea < 1 << 16
    ec, ed, dd, toggled = cusum.step(ep, 100000, 500, 0, 1 << 30)
    assert not toggled
    assert ed == ea - HALF
    assert dd == ea + HALF - ep
    assert ec == ep + (dd >> 1)
    # the mean lies between the two errors, near plus half a cycle, not near zero
    assert ep < ec < HALF + ea

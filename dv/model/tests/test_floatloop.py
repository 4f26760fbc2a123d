import math

import numpy as np

from dgnmodel import floatloop, loop
from dgnmodel.regs import Config, make_config

CORDIC_ERROR = 300


def random_sums(rng, scale=1 << 18):
    return [int(v) for v in rng.integers(-scale, scale, 12)]


def test_discriminators_agree_with_the_fixed_point_ones():
    rng = np.random.default_rng(1)
    for _ in range(200):
        sums = random_sums(rng)
        sums[loop.PPI] += 1 << 19
        assert abs(floatloop.carrier_discriminator(sums)
                   - loop.atan2_cordic(sums[loop.PPQ], sums[loop.PPI])) < CORDIC_ERROR
        fixed = loop.code_discriminator(sums)
        assert abs(floatloop.code_discriminator(sums) - fixed) < 16 + abs(fixed) / 256
        first, second = random_sums(rng, 1 << 13)[:4], random_sums(rng, 1 << 13)[:4]
        angle = floatloop.fll_discriminator(first, second)
        assert abs(loop.wrap_angle(round(angle) - loop.fll_discriminator(first, second)[0])) \
            < 2 * CORDIC_ERROR


def test_track_jobs_follow_the_fixed_point_loop():
    rng = np.random.default_rng(2)
    config = Config(make_config(loop=True, code_order2=True, carrier_aided=True))
    coefficients = list(floatloop.carrier_coefficients(10.0, 0.02)) + list(
        floatloop.code_coefficients(1.0, 0.02, order=2)) + [0]
    fixed = loop.LoopState()
    real = floatloop.FloatLoop()
    for state in (fixed, real):
        state.init(123456, 0x4000_8000, 0x4000_0000, True)
    for job in range(100):
        sums = random_sums(rng)
        sums[loop.PPI] += 1 << 19
        a = fixed.job(sums, coefficients, 0x4000_0000, config)
        b = real.job(sums, coefficients, 0x4000_0000, config)
        # floor rounding of t1 drifts the integrator by up to a unit a job
        assert abs(a[0] - b[0]) < job + 2
        assert abs(a[1] - b[1]) < 2 * job + 4


def test_coefficients_of_the_usual_loops():
    c0, c1, c2 = floatloop.carrier_coefficients(10.0, 0.02)
    w0 = 10.0 / 0.53
    # a phase error of 0.01 cycle moves the rate by a2 w0 x 0.01 Hz through c0
    assert abs(c0 * (0.01 * 2 ** 24) / 2 ** 32 - 1.414 * w0 * 0.01 / 40.92e6 * 2 ** 32) < 1
    assert c2 == 0 and 0 < c1 < c0
    k0, k1 = floatloop.code_coefficients(1.0, 0.02)
    # a tenth of a chip gives ed = 0.2 x 2^16 and a correction of 0.4 chip/s
    assert abs(k0 * 0.2 * 2 ** 16 / 2 ** 32 - 0.4 / 40.92e6 * 2 ** 32) < 1e-3
    assert k1 == 0


def test_float_cusum_toggles_with_the_fixed_one():
    turn = 2 * math.pi * 0.3
    sums = [0] * 12
    sums[loop.PPI] = sums[loop.DPI] = round((1 << 20) * math.cos(turn))
    sums[loop.PPQ] = sums[loop.DPQ] = round((1 << 20) * math.sin(turn))
    fixed = loop.Cusum()
    real = floatloop.FloatCusum()
    ep = loop.atan2_cordic(sums[loop.PPQ], sums[loop.PPI])
    for _ in range(6):
        fixed.step(ep, sums[loop.DPI], sums[loop.DPQ], 1 << 20, 1 << 24)
        real.step(floatloop.carrier_discriminator(sums), sums[loop.DPI], sums[loop.DPQ],
                  1 << 20, 1 << 24)
        assert fixed.h == real.h
    assert fixed.h == 1 << 23

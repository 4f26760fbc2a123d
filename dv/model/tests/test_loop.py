import math

from dgnmodel import loop
from dgnmodel.regs import Config, make_config

ATAN_SUM = sum(loop.ATAN_TABLE)


def test_atan_table_is_atan_of_powers_of_two():
    for i, value in enumerate(loop.ATAN_TABLE):
        assert value == round(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 24)


def test_atan2_unit_x_rounds_toward_minus_infinity():
    # y stays -1 after the first step because -1 >>> i is -1
    assert loop.atan2_cordic(0, 1) == 2097152 - (ATAN_SUM - 2097152)
    assert loop.atan2_cordic(0, 1) == -460497


def test_atan2_zero_input_sums_the_table():
    assert loop.atan2_cordic(0, 0) == 4654801


def test_atan2_negative_x_adds_half_cycle():
    assert loop.atan2_cordic(0, -1) == (1 << 23) - 460497
    assert loop.atan2_cordic(-1, -1) == -(1 << 23) + loop.atan2_cordic(1, 1)


def test_atan2_follows_the_angle():
    for angle in range(-179, 180, 7):
        radians = math.radians(angle)
        x = round(1e6 * math.cos(radians))
        y = round(1e6 * math.sin(radians))
        expected = radians / (2 * math.pi) * 2 ** 24
        assert abs(loop.atan2_cordic(y, x) - expected) < 300


def test_atan2_extreme_sums():
    top = (1 << 31) - 1
    bottom = -(1 << 31)
    assert abs(loop.atan2_cordic(top, top) - (1 << 21)) < 300
    assert abs(loop.atan2_cordic(bottom, bottom) + 3 * (1 << 21)) < 300
    assert abs(loop.atan2_cordic(0, bottom) - (1 << 23)) < 300


def test_divide_equal_terms():
    assert loop.divide_cordic(65536, 65536) == 65538


def test_divide_zero_numerator_and_denominator():
    assert loop.divide_cordic(0, 65536) == 2
    assert loop.divide_cordic(12345, 0) == 0


def test_divide_range():
    assert loop.divide_cordic(1 << 40, 1) == (1 << 17) - 2
    assert loop.divide_cordic(-(1 << 40), 1) == -(1 << 17) + 2
    assert abs(loop.divide_cordic(-3 * 4096, 4 * 4096) + 0.75 * 65536) < 4


def test_normalize_shift():
    assert loop.normalize_shift([32767, -32768]) == 0
    assert loop.normalize_shift([32768]) == 1
    assert loop.normalize_shift([-32769]) == 1
    assert loop.normalize_shift([0] * 11 + [-(1 << 31)]) == 16
    assert loop.normalize_shift([0] * 12) == 0


def test_code_discriminator_hand_worked():
    sums = [0] * 12
    sums[loop.PEI] = 3000
    sums[loop.PLI] = 1000
    sums[loop.PPI] = 4000
    # num = 2000 * 4000, den = 4000^2, so ed is 0.5 in 2^-16 units
    assert abs(loop.code_discriminator(sums) - 32768) <= 4
    # the shift applies to each sum before the products
    big = [s * 4 for s in sums]
    big[loop.PPI] = 16000 * 4 + 3
    assert loop.code_discriminator(big) == loop.divide_cordic(4000 * 32001, 32001 ** 2)


def test_sat32_and_clamp():
    assert loop.sat32(1 << 31) == (1 << 31) - 1
    assert loop.sat32(-(1 << 31) - 1) == -(1 << 31)
    assert loop.clamp_rate(-5) == 0
    assert loop.clamp_rate(1 << 33) == (1 << 32) - 1


def test_carrier_aid_is_rate_over_115():
    assert loop.carrier_aid(115 << 20) == (115 << 20) * 37347542 >> 32
    assert abs(loop.carrier_aid(115 * 1000) - 1000) <= 1
    assert loop.carrier_aid(-1) == -1


def test_init_keeps_start_rates_continuous():
    config = Config(make_config(carrier_aided=True, loop=True))
    state = loop.LoopState()
    state.carrier_aiding = -7000
    state.code_aiding = 123
    state.init(-50000, 0x4000_1000, 0x4000_0000, True)
    rates = state.job([0] * 12, [0] * 6, 0x4000_0000, config)
    assert rates[0] == -50000
    assert rates[1] == 0x4000_1000


def test_second_order_carrier_hand_worked():
    config = Config(make_config(loop=True))
    state = loop.LoopState()
    state.init(0, 0x4000_0000, 0x4000_0000, False)
    sums = [0] * 12
    sums[loop.PPI] = 1 << 20
    sums[loop.PPQ] = 1 << 20
    ec = loop.atan2_cordic(1 << 20, 1 << 20)
    coefficients = [1 << 30, 1 << 28, 0, 0, 0, 0]
    carrier, code, got_ec, _ = state.job(sums, coefficients, 0x4000_0000, config)
    assert got_ec == ec
    t0 = ec >> 2
    t1 = ec >> 4
    assert state.w1c == t1
    assert carrier == t1 + t0
    assert code == 0x4000_0000 + ((0 * 1) >> 32) + (loop.code_discriminator(sums) * 0 >> 32)


def test_third_order_uses_updated_left_values():
    config = Config(make_config(loop=True, carrier_order3=True))
    state = loop.LoopState()
    state.w1c = 100
    state.w2c = 10
    sums = [0] * 12
    sums[loop.PPI] = -(1 << 20)
    sums[loop.PPQ] = 1
    ec = loop.atan2_cordic(1, -(1 << 20))
    c2 = 1 << 31
    carrier, _, _, _ = state.job(sums, [0, 0, c2 - (1 << 32), 0, 0, 0], 0, config)
    t2 = ((c2 - (1 << 32)) * ec) >> 32
    assert state.w2c == 10 + t2
    assert state.w1c == 100 + 10 + t2
    assert carrier == state.w1c


def test_code_only_holds_carrier_at_aiding():
    config = Config(make_config(loop=True, track_mode=2, carrier_aided=True))
    state = loop.LoopState()
    state.carrier_aiding = 115 * 4096
    state.w1c = 999
    sums = [0] * 12
    sums[loop.PPI] = 1000
    sums[loop.PPQ] = 1000
    carrier, code, _, _ = state.job(sums, [1 << 30] * 6, 0x4000_0000, config)
    assert carrier == 115 * 4096
    assert state.w1c == 999
    assert code == 0x4000_0000 + loop.carrier_aid(115 * 4096) + (
        ((1 << 30) * loop.code_discriminator(sums)) >> 32)


def test_code_rate_clamps_at_zero_and_top():
    config = Config(make_config(loop=True, code_order2=True))
    state = loop.LoopState()
    state.w1d = -(1 << 31)
    state.code_aiding = -(1 << 31)
    _, code, _, _ = state.job([0] * 12, [0] * 6, 0, config)
    assert code == 0
    state.w1d = (1 << 31) - 1
    state.code_aiding = (1 << 31) - 1
    _, code, _, _ = state.job([0] * 12, [0] * 6, 0xFFFF_FFFF, config)
    assert code == 0xFFFF_FFFF

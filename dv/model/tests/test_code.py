from dgnmodel import code


def test_first_lfsr_from_all_ones():
    # all ones: feedback stays 0 until the first zero reaches stage 9 on step 10
    bits = code.chip_bits(code.L5_FIRST_TAPS, 0, 0x1FFF, 0, 30, 30)
    assert list(bits[:13]) == [1] * 13
    assert list(bits[13:22]) == [0] * 9
    assert bits[22] == 1


def test_step_shifts_feedback_into_stage_one():
    assert code.lfsr_step(0x1FFF, code.L5_FIRST_TAPS) == 0x1FFE
    assert code.lfsr_step(0x1000, code.L5_FIRST_TAPS) == 0x0001
    assert code.lfsr_step(0x0001, code.L5_SECOND_TAPS) == 0x0003


def test_short_cycle_restarts_first_register_only():
    taps = code.L5_FIRST_TAPS
    plain = code.chip_bits(taps, 0, 0x1FFF, 0, 20, 20)
    short = code.chip_bits(taps, 0, 0x1FFF, 0, 20, 5)
    assert list(short[:5]) == list(plain[:5])
    assert list(short[5:20]) == list(plain[:15])


def test_second_register_never_restarts_before_length():
    second = code.chip_bits(0, code.L5_SECOND_TAPS, 0, 0x0001, 40, 7)
    expected = []
    state = 1
    for _ in range(40):
        expected.append(state >> 12 & 1)
        state = code.lfsr_step(state, code.L5_SECOND_TAPS)
    assert list(second) == expected


def test_chip_is_xor_and_values_map_bit_zero_to_plus_one():
    first = code.chip_bits(code.L5_FIRST_TAPS, 0, 0x1FFF, 0, 64, 64)
    second = code.chip_bits(0, code.L5_SECOND_TAPS, 0, 0x0ACE, 64, 64)
    both = code.chip_bits(code.L5_FIRST_TAPS, code.L5_SECOND_TAPS, 0x1FFF, 0x0ACE, 64, 64)
    assert list(both) == list(first ^ second)
    values = code.chip_values(code.L5_FIRST_TAPS, code.L5_SECOND_TAPS, 0x1FFF, 0x0ACE, 64, 64)
    assert list(values) == [1 - 2 * int(b) for b in both]


def test_l5_secondary_codes():
    nh10 = [code.secondary_chip(code.NH10[0], k) for k in range(10)]
    nh20 = [code.secondary_chip(code.NH20[0], k) for k in range(20)]
    assert nh10 == [1 - 2 * int(c) for c in "0000110101"]
    assert nh20 == [1 - 2 * int(c) for c in "00000100110101001110"]


def test_full_length_code_is_balanced():
    values = code.chip_values(code.L5_FIRST_TAPS, code.L5_SECOND_TAPS, 0x1FFF, 0x0ACE,
                              code.L5_LENGTH, code.L5_SHORT_CYCLE)
    assert len(values) == 10230
    assert abs(int(values.sum())) < 200

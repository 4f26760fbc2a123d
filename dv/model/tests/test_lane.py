import numpy as np
import pytest

from dgnmodel import loop, regs
from dgnmodel.regs import make_config

from scenario import (by_type, channel_write, lead_in, new_block, push, setup_code, signed,
                      start_channel)

LOOK_AHEAD = 4


@pytest.mark.parametrize("slow", [False, True])
def test_constant_input_dump(slow):
    dgn = new_block(slow)
    setup_code(dgn, length=16)
    start_channel(dgn, 0, make_config(spacing=8, tp=1), arm_time=lead_in(dgn))
    push(dgn, 64 + LOOK_AHEAD)
    correlation = by_type(dgn.records(), regs.RECORD_CORRELATION)
    assert len(correlation) == 1
    words = correlation[0].words
    assert words[0] == 1 << 16 | 63
    assert words[1] == 1 | 1 << 8
    # iw = 2, qw = -1, ip = -1, qp = -2 on every sample
    assert [signed(w) for w in words[2:]] == [-64, -128] * 3 + [128, -64] * 3


@pytest.mark.parametrize("slow", [False, True])
def test_late_chip_before_first_boundary(slow):
    dgn = new_block(slow)
    setup_code(dgn, length=16)
    # data chip 0 is -1 and every other data chip +1
    start_channel(dgn, 0, make_config(spacing=16, tp=1), arm_time=lead_in(dgn),
                  data_states=0x1000)
    push(dgn, 128 + LOOK_AHEAD)
    first, second = by_type(dgn.records(), regs.RECORD_CORRELATION)
    dei, dpi, dli = (signed(first.words[2 + j]) for j in (6, 8, 10))
    assert (dei, dpi, dli) == (112, 112, 104)
    assert signed(second.words[2 + 10]) == 112


@pytest.mark.parametrize("slow", [False, True])
@pytest.mark.parametrize("rate, phase, cycles", [(0x2000_0000, 0x4000_0000, 1),
                                                 (-0x2000_0000, 0xC000_0000, 0xFFFF_FFFE)])
def test_tic_fields(slow, rate, phase, cycles):
    dgn = new_block(slow)
    setup_code(dgn, length=16)
    start_channel(dgn, 3, make_config(tp=1), arm_time=lead_in(dgn), carrier_rate=rate)
    push(dgn, 10)
    dgn.sample(5, 5, True)
    push(dgn, LOOK_AHEAD)
    observables = by_type(dgn.records(), regs.RECORD_OBSERVABLES)
    assert len(observables) == 1
    assert observables[0].source == 3
    assert observables[0].words == [1 << 16 | 10, 2, 0x8000_0000, phase, cycles, 1 << 16]


def test_tic_epoch_and_rate_change_on_one_sample():
    dgn = new_block()
    setup_code(dgn, length=16)
    start_channel(dgn, 0, make_config(tp=1), arm_time=lead_in(dgn))
    push(dgn, 40)
    assert not dgn.write(regs.channel_address(0, regs.RATE_CARRIER), 0x1000_0000)
    assert not dgn.write(regs.channel_address(0, regs.RATE_CODE), 0x8000_0000)
    push(dgn, 23)
    dgn.sample(1, 0, True)
    push(dgn, 2 + LOOK_AHEAD)
    records = dgn.records()
    tic = by_type(records, regs.RECORD_OBSERVABLES)[0]
    # sample 63 is the epoch: fields before its update, old rates
    assert tic.words == [1 << 16 | 63, 15, 0xC000_0000, 0, 0, 1 << 16]
    dgn.sample(1, 0, True)
    push(dgn, LOOK_AHEAD)
    tic = by_type(dgn.records(), regs.RECORD_OBSERVABLES)[0]
    # samples 64 to 69 ran on the new rates, and the epoch counted a symbol
    assert tic.words == [2 << 16 | 6, 3, 0, 0x6000_0000, 0, 1 << 16 | 1]


def test_loop_result_applies_one_epoch_later():
    dgn = new_block()
    setup_code(dgn, length=16)
    for offset, value in ((regs.CARRIER_COEF0, 1 << 30), (regs.CODE_COEF0, 0)):
        assert not channel_write(dgn, 0, offset, value)
    start_channel(dgn, 0, make_config(tp=1, loop=True, records=False), arm_time=lead_in(dgn))
    tics = {100, 130}
    push(dgn, 140, tics=tics)
    push(dgn, LOOK_AHEAD)
    rate = loop.atan2_cordic(-128, -64) >> 2
    first, second = by_type(dgn.records(), regs.RECORD_OBSERVABLES)
    assert first.words[3] == 0
    assert second.words[3] == (2 * rate) & regs.MASK32


def _random_scenario(seed, slow):
    rng = np.random.default_rng(seed)
    dgn = new_block(slow)
    length = int(rng.integers(16, 80))
    setup_code(dgn, length=length, short_cycle=int(rng.integers(1, length + 5)),
               data_taps=int(rng.integers(0, 1 << 29)) & 0x1FFF_1FFF,
               pilot_taps=int(rng.integers(0, 1 << 29)) & 0x1FFF_1FFF,
               sec_data=(int(rng.integers(0, 1 << 20)), int(rng.integers(1, 21))),
               sec_pilot=(int(rng.integers(0, 1 << 20)), int(rng.integers(1, 21))))
    n = 4 * length
    for channel in range(4):
        for offset in (regs.CARRIER_COEF0, regs.CARRIER_COEF1, regs.CARRIER_COEF2,
                       regs.CODE_COEF0, regs.CODE_COEF1):
            channel_write(dgn, channel, offset, int(rng.integers(0, 1 << 32)) >> 6)
        tp = int(rng.choice([1, 2, 5, 10, 20]))
        config = make_config(spacing=int(rng.integers(4, 17)), tp=tp,
                             track_mode=int(rng.choice([0, 2])), loop=bool(rng.integers(2)),
                             carrier_aided=bool(rng.integers(2)),
                             carrier_order3=bool(rng.integers(2)),
                             code_order2=bool(rng.integers(2)))
        channel_write(dgn, channel, regs.STATUS_INTERVAL, int(rng.integers(0, 3)))
        start_channel(dgn, channel, config,
                      arm_time=int(rng.integers(0, n)) | int(rng.integers(0, 2)) << 16,
                      carrier_rate=int(rng.integers(-(1 << 28), 1 << 28)),
                      code_rate=int(rng.integers(0x3000_0000, 0x5000_0000)),
                      code_phase=int(rng.integers(0, 1 << 32)),
                      data_states=int(rng.integers(0, 1 << 29)) & 0x1FFF_1FFF,
                      pilot_states=int(rng.integers(0, 1 << 29)) & 0x1FFF_1FFF,
                      secondary=int(rng.integers(0, 10)) | int(rng.integers(0, 10)) << 8)
    for chunk in range(6):
        count = int(rng.integers(1, 5 * n))
        i = rng.integers(-8, 8, count)
        q = rng.integers(-8, 8, count)
        tic = rng.random(count) < 0.01
        dgn.samples(i, q, tic)
        channel = int(rng.integers(0, 4))
        channel_write(dgn, channel, regs.RATE_CARRIER, int(rng.integers(0, 1 << 32)) >> 4)
        channel_write(dgn, channel, regs.RATE_CODE, int(rng.integers(0x3000_0000, 0x5000_0000)))
    return [r.expect_line() for r in dgn.records()]


@pytest.mark.parametrize("seed", range(12))
def test_fast_path_matches_per_sample_reference(seed):
    fast = _random_scenario(seed, False)
    slow = _random_scenario(seed, True)
    assert len(fast) > 4
    assert fast == slow

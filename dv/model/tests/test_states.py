import numpy as np
import pytest

from dgnmodel import regs
from dgnmodel.regs import (make_cn0_config, make_config, make_lock_config, make_pullin_config,
                           make_sync_config)

from scenario import (by_type, channel_read, channel_write, lead_in, new_block, push, setup_code,
                      signed, start_channel)

LOOK_AHEAD = 4
PERIOD = 64


def status_lines(dgn, channel):
    return [r for r in by_type(dgn.records(), regs.RECORD_STATUS) if r.source == channel]


def test_pull_in_states_and_half_dumps():
    dgn = new_block()
    setup_code(dgn, length=16, sec_data=(0, 2), sec_pilot=(0, 4))
    channel_write(dgn, 0, regs.PULLIN_CONFIG, make_pullin_config(2, 1))
    channel_write(dgn, 0, regs.SYNC_CONFIG, make_sync_config(windows=1))
    channel_write(dgn, 0, regs.STATUS_INTERVAL, 1)
    start_channel(dgn, 0, make_config(tp=1, start_pullin=True), arm_time=10)
    halves = []
    full = []
    original = dgn.channels[0].epoch

    def spy(dump, code_nominal):
        (halves if dump.half else full).append(dump)
        return original(dump, code_nominal)

    dgn.channels[0].epoch = spy
    push(dgn, 10 + 5 * PERIOD + LOOK_AHEAD)
    dgn.flush()
    # three pull-in periods with a half dump at chip 8, then none in NH sync
    assert len(halves) == 3 and len(full) == 5
    assert [(d.period, d.position) for d in halves] == [(k, 10 + 31) for k in range(3)]
    # constant input: iw = 2, qw = -1, so PPI is -32 on each half and -64 on a whole period
    assert [h.sums[2] for h in halves] == [-32] * 3
    assert [f.sums[2] for f in full] == [-32] * 3 + [-64] * 2
    assert (halves[1].data_index, halves[1].pilot_index) == (full[1].data_index,
                                                             full[1].pilot_index)
    records = status_lines(dgn, 0)
    states = [r.words[0] & 7 for r in records]
    # Armed, Pull-in, three periodic records of pull-in jobs, NH sync, periodic ones after
    assert states[:6] == [1, 2, 2, 2, 2, 3]
    assert records[1].words[0] >> 16 == 0
    # the channel ends its periods at samples 73, 137 and 201
    assert records[4].words[0] >> 16 == records[5].words[0] >> 16 == 3
    assert channel_read(dgn, 0, regs.CHANNEL_STATUS)[0] & 7 == regs.NH_SYNC


def test_pull_in_with_no_periods_goes_straight_to_nh_sync():
    dgn = new_block()
    setup_code(dgn, length=16)
    channel_write(dgn, 0, regs.SYNC_CONFIG, make_sync_config(windows=1))
    start_channel(dgn, 0, make_config(start_pullin=True), arm_time=3)
    push(dgn, 10)
    records = status_lines(dgn, 0)
    assert [r.words[0] & 0xFFFF for r in records] == [0x11, 0x12, 0x13]
    assert records[1].words[0] >> 16 == records[2].words[0] >> 16
    assert not dgn.channels[0].lane.half_dumps


def test_nh_sync_with_short_codes_reaches_track():
    dgn = new_block()
    # pilot secondary 0b0001 of length 4 (side lobes 0), data 0b001 of length 3
    setup_code(dgn, length=16, sec_data=(0b001, 3), sec_pilot=(0b0001, 4))
    channel_write(dgn, 0, regs.SYNC_CONFIG, make_sync_config(windows=2))
    stream = []
    # pilot indices run 3, 0, 1, 2 ... from the start: chip -1 for index 0
    pilot_truth = 3
    for k in range(40):
        chip = -1 if (pilot_truth + k) % 4 == 0 else 1
        stream += [chip] * PERIOD
    start_channel(dgn, 0, make_config(tp=2, start_pullin=True), arm_time=lead_in(dgn),
                  secondary=0 | 0 << 8)
    # q alone: iw = q sin, qw = q cos on state 0, so ip = 2q, qp = -q
    for value in stream[:30 * PERIOD]:
        dgn.sample(0, value)
    push(dgn, LOOK_AHEAD, i=0, q=0)
    status = channel_read(dgn, 0, regs.CHANNEL_STATUS)[0]
    assert status & 7 == regs.TRACK
    assert status >> 12 & 1 == 1
    # the pilot sum was positive for the winner, so the channel is not inverted
    assert status >> 11 & 1 == 0
    lane = dgn.channels[0].lane
    # periods 0 to 29 are processed, so the lane holds the index of period 30
    assert lane.pilot_index == (pilot_truth + 30) % 4
    correlation = [r for r in dgn.records() if r.type == regs.RECORD_CORRELATION]
    assert correlation
    for record in correlation:
        assert signed(record.words[4]) == 2 * 2 * PERIOD


def test_mode_change_of_a_tracking_channel():
    dgn = new_block()
    setup_code(dgn, length=16)
    start_channel(dgn, 1, make_config(tp=1, records=True), arm_time=lead_in(dgn), carrier_rate=5,
                  code_rate=0x4000_0003)
    push(dgn, 2 * PERIOD + 20 + LOOK_AHEAD)
    dgn.records()
    channel_write(dgn, 1, regs.CONFIG, make_config(tp=2, track_mode=2, spacing=4))
    assert not channel_write(dgn, 1, regs.COMMAND, regs.COMMAND_MODE)
    assert channel_read(dgn, 1, regs.CHANNEL_STATUS) == (0x24, False)
    push(dgn, 4 * PERIOD)
    records = [r for r in dgn.records() if r.source == 1]
    status = by_type(records, regs.RECORD_STATUS)
    assert [r.words[0] & 0xFFFF for r in status] == [0x24]
    assert status[0].masks[0] == 0xFFFF
    assert status[0].words[1:3] == [5, 0x4000_0003]
    # the period under way is dropped, and TP 2 intervals follow from data index 0
    correlation = by_type(records, regs.RECORD_CORRELATION)
    # the mode change lands in period 3, so periods 4 and 5 form the first interval
    assert [r.words[0] >> 16 for r in correlation] == [5]
    assert correlation[0].words[1] & 0xFFF == 2 | 2 << 8
    assert dgn.read(regs.IRQ_STATUS)[0] & 1 << regs.IRQ_STATE_CHANGE


def test_loss_of_lock_takes_the_fallback():
    for fallback, expected in ((regs.FALLBACK_STOP, [4, 4, 0]),
                               (regs.FALLBACK_CODE_ONLY, [4, 4, 4])):
        dgn = new_block()
        setup_code(dgn, length=16)
        channel_write(dgn, 0, regs.LOCK_CONFIG, make_lock_config(threshold=2048, hits=2,
                                                                  misses=1))
        channel_write(dgn, 0, regs.PULLIN_CONFIG, make_pullin_config(fallback=fallback))
        start_channel(dgn, 0, make_config(tp=1, loop=True, records=False),
                      arm_time=lead_in(dgn))
        # ip = 2q is on the pilot I axis: hits, then q on I gives a pilot on Q: a miss
        push(dgn, 3 * PERIOD, i=0, q=3)
        assert channel_read(dgn, 0, regs.CHANNEL_STATUS)[0] & 0x1FF == 0x114
        push(dgn, PERIOD, i=3, q=0)
        push(dgn, 2 * PERIOD, i=0, q=0)
        records = status_lines(dgn, 0)
        assert [r.words[0] & 7 for r in records[1:]] == expected
        # the first job locks (hits 1 and 2 are jobs 0 and 1), the job after the switch loses
        # it, and the loss writes only the fallback's record
        locked, after = records[2:4]
        assert locked.words[0] & 0x1FF == 0x114 and locked.words[0] >> 16 == 2
        assert after.words[0] & 0xF0 == 0x20
        if fallback == regs.FALLBACK_STOP:
            assert after.masks[0] == 0xFFFF
            assert after.words[1:3] == locked.words[1:3]
            assert channel_read(dgn, 0, regs.CHANNEL_STATUS) == (0x20, False)
        else:
            assert after.words[0] >> 16 == 4
            assert after.words[1:3] == [dgn.channels[0].lane.pending_carrier & regs.MASK32,
                                        dgn.channels[0].lane.pending_code]
            assert dgn.channels[0].mode == regs.TRACK_CODE_ONLY
            assert channel_read(dgn, 0, regs.CHANNEL_STATUS) == (0x24, False)
        assert dgn.read(regs.IRQ_STATUS)[0] & 1 << regs.IRQ_LOCK_CHANGE


def _random_scenario(seed, slow):
    rng = np.random.default_rng(seed)
    dgn = new_block(slow)
    length = int(rng.integers(16, 60))
    setup_code(dgn, length=length, short_cycle=int(rng.integers(1, length + 5)),
               data_taps=int(rng.integers(0, 1 << 29)) & 0x1FFF_1FFF,
               pilot_taps=int(rng.integers(0, 1 << 29)) & 0x1FFF_1FFF,
               sec_data=(int(rng.integers(0, 1 << 20)), int(rng.integers(1, 11))),
               sec_pilot=(int(rng.integers(0, 1 << 20)), int(rng.integers(1, 21))))
    n = 4 * length
    for channel in range(4):
        for offset in (regs.CARRIER_COEF0, regs.CARRIER_COEF1, regs.CODE_COEF0, regs.FLL_COEF,
                       regs.PULLIN_COEF0, regs.PULLIN_COEF1):
            channel_write(dgn, channel, offset, int(rng.integers(0, 1 << 32)) >> 8)
        for offset, value in (
                (regs.PULLIN_CONFIG, make_pullin_config(int(rng.integers(0, 3)),
                                                        int(rng.integers(0, 3)),
                                                        int(rng.choice([0, 1, 3])),
                                                        int(rng.integers(0, 3)))),
                (regs.SYNC_CONFIG, make_sync_config(int(rng.integers(1, 3)),
                                                    int(rng.integers(0, 40)),
                                                    int(rng.integers(0, 4)))),
                (regs.SYNC_THRESHOLD, int(rng.integers(0, 1 << 16))),
                (regs.LOCK_CONFIG, make_lock_config(int(rng.integers(0, 4096)),
                                                    int(rng.integers(0, 3)),
                                                    int(rng.integers(0, 3)),
                                                    int(rng.integers(0, 3)))),
                (regs.CN0_CONFIG, make_cn0_config(int(rng.integers(0, 4)),
                                                  int(rng.integers(0, 6)),
                                                  int(rng.integers(-300, 600)))),
                (regs.CUSUM_DRIFT, int(rng.integers(0, 1 << 20))),
                (regs.CUSUM_THRESHOLD, int(rng.integers(0, 1 << 23))),
                (regs.STATUS_INTERVAL, int(rng.integers(0, 3)))):
            assert not channel_write(dgn, channel, offset, value)
        config = make_config(spacing=int(rng.integers(4, 17)), tp=int(rng.choice([1, 2, 5])),
                             track_mode=int(rng.integers(0, 3)),
                             start_pullin=bool(rng.integers(2)), loop=bool(rng.integers(2)),
                             carrier_aided=bool(rng.integers(2)), symbols=True)
        start_channel(dgn, channel, config,
                      arm_time=int(rng.integers(0, n)),
                      carrier_rate=int(rng.integers(-(1 << 26), 1 << 26)),
                      code_rate=int(rng.integers(0x3800_0000, 0x4800_0000)),
                      code_phase=int(rng.integers(0, 1 << 32)),
                      data_states=int(rng.integers(0, 1 << 29)) & 0x1FFF_1FFF,
                      pilot_states=int(rng.integers(0, 1 << 29)) & 0x1FFF_1FFF,
                      secondary=int(rng.integers(0, 10)) | int(rng.integers(0, 20)) << 8)
    for _ in range(8):
        count = int(rng.integers(1, 12 * n))
        dgn.samples(rng.integers(-8, 8, count), rng.integers(-4, 8, count),
                    rng.random(count) < 0.005)
        channel = int(rng.integers(0, 4))
        config = make_config(spacing=int(rng.integers(4, 17)), tp=int(rng.choice([1, 2])),
                             track_mode=int(rng.integers(0, 3)),
                             start_pullin=bool(rng.integers(2)), loop=True, symbols=True)
        channel_write(dgn, channel, regs.CONFIG, config)
        channel_write(dgn, channel, regs.COMMAND, regs.COMMAND_MODE)
    return [r.expect_line() for r in dgn.records()]


@pytest.mark.parametrize("seed", range(8))
def test_fast_path_matches_reference_through_every_state(seed):
    fast = _random_scenario(seed, False)
    slow = _random_scenario(seed, True)
    assert len(fast) > 20
    states = {int(line.split()[3][-1], 16) & 7 for line in fast if line.startswith("4 ")}
    assert fast == slow
    assert {regs.PULLIN, regs.NH_SYNC, regs.TRACK} <= states or seed


def test_corrected_data_index_never_counts_a_symbol():
    dgn = new_block()
    setup_code(dgn, length=16, sec_data=(0, 4), sec_pilot=(0, 4))
    start_channel(dgn, 0, make_config(tp=1), arm_time=lead_in(dgn), secondary=1)
    # the channel's first epoch is its sample 63, its data index then 2
    push(dgn, 70)
    dgn.flush()
    dgn.channels[0].lane.set_index(data_index=0)
    # period 2 starts on the corrected index 0, period 6 on an advance from 3 to 0
    push(dgn, 70, tics={60})
    push(dgn, 260 + LOOK_AHEAD, tics={250})
    observables = by_type(dgn.records(), regs.RECORD_OBSERVABLES)
    assert [(r.words[1] >> 16 & 0x1F, r.words[5] & 0xFFFF) for r in observables] == [(0, 0),
                                                                                      (0, 1)]


def test_mode_change_clears_the_lock():
    dgn = new_block()
    setup_code(dgn, length=16)
    channel_write(dgn, 0, regs.LOCK_CONFIG, make_lock_config(threshold=2048, hits=2, misses=0))
    start_channel(dgn, 0, make_config(tp=1, loop=True, records=False), arm_time=lead_in(dgn))
    # ip = 2q is on the pilot I axis, so every job is a hit
    push(dgn, 3 * PERIOD, i=0, q=3)
    assert channel_read(dgn, 0, regs.CHANNEL_STATUS)[0] & 0x1FF == 0x114
    dgn.records()
    assert not dgn.write(regs.IRQ_STATUS, regs.IRQ_MASK)
    channel_write(dgn, 0, regs.CONFIG, make_config(tp=1, loop=True, records=False))
    assert not channel_write(dgn, 0, regs.COMMAND, regs.COMMAND_MODE)
    assert channel_read(dgn, 0, regs.CHANNEL_STATUS)[0] & 0x1FF == 0x024
    status = status_lines(dgn, 0)
    # one record for the mode change, with the lock bit clear
    assert [r.words[0] & 0x1FF for r in status] == [0x024]
    assert dgn.read(regs.IRQ_STATUS)[0] == (1 << regs.IRQ_LOCK_CHANGE
                                             | 1 << regs.IRQ_STATE_CHANGE)
    # the hit run starts again, so two more jobs lock it
    push(dgn, 4 * PERIOD, i=0, q=3)
    relocked = status_lines(dgn, 0)
    assert [r.words[0] & 0x1FF for r in relocked] == [0x124]


def test_mode_change_sends_the_new_spacing_to_the_lane():
    correlations = {}
    for before, after in ((4, 16), (16, 16), (4, 4)):
        dgn = new_block()
        setup_code(dgn, length=16, data_taps=0x0123_0456, pilot_taps=0x0AB1_0CD3)
        start_channel(dgn, 2, make_config(tp=1, records=True, spacing=before),
                      arm_time=lead_in(dgn), code_rate=0x4000_0000, code_phase=0x3000_0000,
                      data_states=0x0ACE_1357, pilot_states=0x1234_0765)
        rng = np.random.default_rng(11)
        dgn.samples(rng.integers(-8, 8, 2 * PERIOD + 20), rng.integers(-8, 8, 2 * PERIOD + 20))
        dgn.records()
        channel_write(dgn, 2, regs.CONFIG, make_config(tp=1, records=True, spacing=after))
        assert not channel_write(dgn, 2, regs.COMMAND, regs.COMMAND_MODE)
        dgn.samples(rng.integers(-8, 8, 4 * PERIOD), rng.integers(-8, 8, 4 * PERIOD))
        records = by_type(dgn.records(), regs.RECORD_CORRELATION)
        assert len(records) >= 3
        correlations[before, after] = [r.words for r in records]

    # from the first period after the change the lane correlates at the new spacing
    assert correlations[4, 16] == correlations[16, 16]
    assert correlations[4, 16] != correlations[4, 4]


def _channel_losing_lock():
    dgn = new_block()
    setup_code(dgn, length=16)
    channel_write(dgn, 0, regs.LOCK_CONFIG, make_lock_config(threshold=2048, hits=2, misses=1))
    channel_write(dgn, 0, regs.PULLIN_CONFIG,
                  make_pullin_config(fallback=regs.FALLBACK_CODE_ONLY))
    start_channel(dgn, 0, make_config(tp=1, loop=True, records=True), arm_time=lead_in(dgn))
    push(dgn, 3 * PERIOD, i=0, q=3)
    push(dgn, PERIOD, i=3, q=0)
    return dgn


def _generation_periods(dgn):
    records = [r for r in dgn.records() if r.source == 0]
    fallback = [r for r in by_type(records, regs.RECORD_STATUS) if r.words[0] >> 4 & 0xF == 2]
    periods = {}
    for record in by_type(records, regs.RECORD_CORRELATION):
        periods.setdefault(record.words[1] >> 8 & 0xF, []).append(record.words[0] >> 16)
    return fallback, periods


def test_fallback_drops_the_period_under_way():
    dgn = _channel_losing_lock()
    push(dgn, 3 * PERIOD, i=0, q=3)
    fallback, periods = _generation_periods(dgn)
    assert len(fallback) == 1
    decided = fallback[0].words[0] >> 16
    # the period ending at decided + 1 was under way and gives nothing
    assert periods[1][-1] == decided
    assert periods[2][0] == decided + 2


def _fallback_periods(extra, held):
    """Correlation periods by generation of a channel that loses lock at the epoch of
    period 4, with `extra` samples of period 5 processed before jobs_ended() when held."""
    dgn = _channel_losing_lock()
    push(dgn, LOOK_AHEAD + extra, i=0, q=3)
    if held:
        dgn.jobs_ended()
    push(dgn, 4 * PERIOD - LOOK_AHEAD - extra, i=0, q=3)
    fallback, periods = _generation_periods(dgn)
    assert [r.words[0] >> 16 for r in fallback[:1]] == [4]
    return periods


def test_fallback_before_the_next_period_keeps_it():
    # held behind the deciding epoch, the next period begins after the fallback
    periods = _fallback_periods(0, held=True)
    assert periods[1][-1] == 4
    assert periods[2][:3] == [5, 6, 7]

    # one processed sample of period 5 puts the fallback inside it, as without the hold
    for extra, held in ((1, True), (0, False)):
        periods = _fallback_periods(extra, held)
        assert periods[1][-1] == 4
        assert periods[2][:2] == [6, 7]


def test_mode_change_before_the_next_period_keeps_it():
    for extra, first in ((0, 3), (1, 4)):
        dgn = new_block()
        setup_code(dgn, length=16)
        start_channel(dgn, 0, make_config(tp=1, records=True), arm_time=lead_in(dgn))
        # the epoch of period 2 is the latest processed sample when extra is 0
        push(dgn, 2 * PERIOD + LOOK_AHEAD + extra)
        dgn.flush()
        assert dgn.channels[0].lane.since_epoch == extra
        assert not channel_write(dgn, 0, regs.COMMAND, regs.COMMAND_MODE)
        push(dgn, 3 * PERIOD)
        correlation = [r for r in by_type(dgn.records(), regs.RECORD_CORRELATION)
                       if r.source == 0]
        generations = [r.words[1] >> 8 & 0xF for r in correlation]
        periods = [r.words[0] >> 16 for r in correlation]
        assert periods[generations.index(2) - 1] == 2
        assert periods[generations.index(2)] == first


def _in_flight_scene(extra, job_samples):
    """A tracking channel whose epoch at sample 254 is processed, then `extra` samples more,
    then a mode change; returns the channel and its state before that epoch's job."""
    dgn = new_block()
    setup_code(dgn, length=16)
    channel_write(dgn, 0, regs.CN0_CONFIG, make_cn0_config(intervals=2, shift=0))
    channel_write(dgn, 0, regs.CODE_COEF0, 1 << 28)
    channel_write(dgn, 0, regs.CODE_COEF1, 1 << 26)
    channel_write(dgn, 0, regs.CARRIER_COEF1, 1 << 28)
    start_channel(dgn, 0, make_config(tp=1, loop=True, records=False, code_order2=True),
                  arm_time=lead_in(dgn), code_phase=0x6000_0000)
    channel = dgn.channels[0]
    channel.job_samples = job_samples
    # samples up to 250 are processed, the epochs at 126 and 190 behind
    push(dgn, 191, i=1, q=3)
    dgn.flush()
    before = (channel.loop.w1c, channel.loop.w1d, channel.cn0.s2, channel.cn0.count,
              channel.pending_rates())
    push(dgn, 4 + extra, i=1, q=3)
    channel_write(dgn, 0, regs.CONFIG, make_config(tp=1, loop=True, records=False,
                                                   code_order2=True))
    assert not channel_write(dgn, 0, regs.COMMAND, regs.COMMAND_MODE)
    after = (channel.loop.w1c, channel.loop.w1d, channel.cn0.s2, channel.cn0.count,
             channel.pending_rates())
    assert channel.lane.since_epoch == extra
    return dgn, before, after


def test_mode_change_discards_the_loop_job_in_flight():
    # a job the mode change meets leaves no trace, and the record has the earlier rates
    for extra in (0, 2):
        dgn, before, after = _in_flight_scene(extra, 2)
        assert after[:2] == before[:2] and after[4] == before[4]
        assert after[2:4] == (0, 0)
        (record,) = status_lines(dgn, 0)[-1:]
        assert record.words[0] & 0xFF == 0x24
        assert record.words[1:3] == [before[4][0] & regs.MASK32, before[4][1]]

    # a job that has ended is kept
    for extra, job_samples in ((3, 2), (0, None)):
        dgn, before, after = _in_flight_scene(extra, job_samples)
        assert after[:2] != before[:2] and after[4] != before[4]


def test_data_try_keeps_the_inversion_it_began_with():
    # pilot 0b001 of length 3 decides at k = 5, inside the data's first try (k = 0 to 9)
    data_code, data_length, pilot_code, pilot_length = 0b00011, 5, 0b001, 3
    data_truth, pilot_truth = 1, 1

    def chip(code, index):
        return -1 if code >> index & 1 else 1

    dgn = new_block()
    setup_code(dgn, length=16, sec_data=(data_code, data_length),
               sec_pilot=(pilot_code, pilot_length))
    channel_write(dgn, 0, regs.SYNC_CONFIG, make_sync_config(windows=1))
    start_channel(dgn, 0, make_config(tp=1, start_pullin=True), arm_time=lead_in(dgn))
    # with i = 2x - y and q = x + 2y on carrier state 0, iw = 5x and ip = 5y, and the pilot
    # arrives negated, so it is accepted inverted
    for k in range(60):
        x = chip(data_code, (data_truth + k) % data_length)
        y = -chip(pilot_code, (pilot_truth + k) % pilot_length)
        push(dgn, PERIOD, i=2 * x - y, q=x + 2 * y)
    dgn.flush()
    status = channel_read(dgn, 0, regs.CHANNEL_STATUS)[0]
    assert status & 0x3807 == 0x3800 | regs.TRACK
    # periods 0 to 58 are processed, so the lane holds the indices of period 59
    lane = dgn.channels[0].lane
    assert lane.data_index == (data_truth + 59) % data_length
    assert lane.pilot_index == (pilot_truth + 59) % pilot_length

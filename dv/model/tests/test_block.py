import numpy as np
import pytest

from dgnmodel import Dgn
from dgnmodel import ModelError, NotBuiltError, regs
from dgnmodel.regs import make_config

from scenario import (by_type, channel_read, channel_write, lead_in, new_block, push,
                      setup_code, start_channel)

LOOK_AHEAD = 4


RESET_VALUES = {
    regs.ID: 0x4447_4E01,
    regs.CAPABILITY: 0x0003_0210,
    regs.DATA_TAPS: 0x18ED_1B00,
    regs.PILOT_TAPS: 0x18ED_1B00,
    regs.CODE_LENGTH: 0x1FFE_27F6,
    regs.SEC_DATA: 0x0A00_02B0,
    regs.SEC_PILOT: 0x1407_2B20,
    regs.CODE_NOMINAL: 0x4000_0000,
    regs.FIFO_THRESHOLD: 0x0000_0200,
}


def test_reset_values():
    dgn = new_block()
    for address, value in RESET_VALUES.items():
        assert dgn.read(address) == (value, False), hex(address)
    for address in (regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.FIFO_LEVEL, regs.SAMPLE_POS,
                    regs.PERIOD_COUNT, regs.RECORD_DROPS, regs.SAMPLE_DROPS,
                    regs.DUMP_LOSSES, regs.BLANK_CONFIG, regs.BLANK_COUNT, regs.HIST_WINDOW,
                    regs.HIST_I0, regs.HIST_Q0 + 32):
        assert dgn.read(address) == (0, False), hex(address)
    for offset in regs.CHANNEL_STORAGE:
        value = 0x0000_0110 if offset == regs.CONFIG else 0
        assert channel_read(dgn, 15, offset) == (value, False), hex(offset)
    assert channel_read(dgn, 15, regs.CHANNEL_STATUS) == (0, False)


def test_reset_code_is_l5():
    dgn = new_block()
    code = dgn.code_setup()
    assert (code.data_taps, code.pilot_taps) == (0x18ED_1B00, 0x18ED_1B00)
    assert (code.length, code.short_cycle) == (10230, 8190)
    assert (code.sec_data, code.sec_data_length) == (0x2B0, 10)
    assert (code.sec_pilot, code.sec_pilot_length) == (0x72B20, 20)
    push(dgn, 40920 + 8 + LOOK_AHEAD)
    assert dgn.read(regs.SAMPLE_POS) == (7, False)
    assert dgn.read(regs.PERIOD_COUNT) == (1, False)


@pytest.mark.parametrize("address", [0x008, 0x00C, 0x028, 0x038, 0x04C, 0x064, 0x0FC, 0x10C,
                                     0x13C, 0x164, 0x194, 0x300, 0x400, 0x6FC, 0x7FC])
def test_unmapped_addresses(address):
    dgn = new_block()
    assert dgn.write(address, 1)
    assert dgn.read(address) == (0, True)


def test_access_errors():
    dgn = new_block()
    assert dgn.write(regs.ID, 0)
    assert dgn.write(regs.SAMPLE_POS, 0)
    assert dgn.write(regs.FIFO_DATA, 0)
    assert dgn.write(regs.HIST_I0, 0)
    assert channel_write(dgn, 2, regs.CHANNEL_STATUS, 0)
    for offset in (regs.COMMAND, regs.RATE_CODE, regs.AIDING_COMMIT):
        assert channel_read(dgn, 2, offset) == (0, True)
    assert dgn.read(regs.FIFO_DATA) == (0, True)
    assert dgn.write(regs.IRQ_ENABLE, 5, strobe=0x7)
    assert dgn.read(regs.IRQ_ENABLE) == (0, False)
    assert dgn.read(regs.ID + 3) == (0x4447_4E01, False)


def test_illegal_values_are_not_written():
    dgn = new_block()
    for value in (15 | 1 << 16, 10231 | 1 << 16, 16):
        assert dgn.write(regs.CODE_LENGTH, value)
    assert not dgn.write(regs.CODE_LENGTH, 16 | 1 << 16)
    assert not dgn.write(regs.CODE_LENGTH, 0xFFFF_FFFF & ~0xC000_C000 & ~0x3FFF | 10230)
    for value in (0, 21 << 24):
        assert dgn.write(regs.SEC_DATA, value)
        assert dgn.write(regs.SEC_PILOT, value)
    good = make_config(spacing=4, tp=100, track_mode=2)
    assert not channel_write(dgn, 1, regs.CONFIG, good)
    for bad in (make_config(spacing=3), make_config(spacing=17), make_config(tp=3),
                make_config(tp=0), make_config(tp=110), make_config(track_mode=3)):
        assert channel_write(dgn, 1, regs.CONFIG, bad)
    assert channel_read(dgn, 1, regs.CONFIG) == (good, False)
    assert channel_write(dgn, 1, regs.COMMAND, 0)
    # a mode change of an idle channel is legal and does nothing
    assert not channel_write(dgn, 1, regs.COMMAND, regs.COMMAND_MODE)
    assert channel_read(dgn, 1, regs.CHANNEL_STATUS) == (0, False)
    assert dgn.records() == []
    # every fallback is legal, and SYNC_CONFIG needs at least one window
    assert not channel_write(dgn, 1, regs.PULLIN_CONFIG, regs.make_pullin_config(fallback=2))
    assert not channel_write(dgn, 1, regs.PULLIN_CONFIG, regs.make_pullin_config(
        fll_periods=255, costas_periods=255, fallback=3, tries=15))
    assert channel_read(dgn, 1, regs.PULLIN_CONFIG) == (0x0003_FFFF | 15 << 20, False)
    assert channel_write(dgn, 1, regs.SYNC_CONFIG, 0xFFFF_FF00)
    assert not channel_write(dgn, 1, regs.SYNC_CONFIG, 0xFFFF_FFFF)
    assert channel_read(dgn, 1, regs.SYNC_CONFIG) == (0x000F_FFFF, False)


def test_reserved_bits_read_zero():
    dgn = new_block()
    dgn.write(regs.DATA_TAPS, 0xFFFF_FFFF)
    assert dgn.read(regs.DATA_TAPS) == (0x1FFF_1FFF, False)
    channel_write(dgn, 4, regs.INIT_SECONDARY, 0xFFFF_FFFF)
    assert channel_read(dgn, 4, regs.INIT_SECONDARY) == (0x1F1F, False)
    assert not channel_write(dgn, 4, regs.CONFIG, 0xFFFF_FFFF & ~0x3_7F1F | 0x110)
    assert channel_read(dgn, 4, regs.CONFIG) == (0x03F8_0110, False)
    for offset, value in ((regs.CUSUM_DRIFT, 0x00FF_FFFF), (regs.CUSUM_THRESHOLD, 0x7FFF_FFFF),
                          (regs.CN0_CONFIG, 0xFFFF_0FFF), (regs.LOCK_CONFIG, 0xFFFF_FFFF),
                          (regs.FLL_COEF, 0xFFFF_FFFF), (regs.SYNC_THRESHOLD, 0xFFFF_FFFF)):
        assert not channel_write(dgn, 4, offset, 0xFFFF_FFFF)
        assert channel_read(dgn, 4, offset) == (value, False)


def test_counters_and_length_change():
    dgn = new_block()
    setup_code(dgn, length=16)
    push(dgn, 100 + LOOK_AHEAD)
    assert dgn.read(regs.SAMPLE_POS) == (99 - 64, False)
    assert dgn.read(regs.PERIOD_COUNT) == (1, False)
    dgn.write(regs.CODE_LENGTH, 20 | 20 << 16)
    push(dgn, 1)
    assert dgn.read(regs.SAMPLE_POS) == (36, False)
    dgn.write(regs.CODE_LENGTH, 8 | 8 << 16)
    assert dgn.write(regs.CODE_LENGTH, 8 | 8 << 16)
    dgn.write(regs.CODE_LENGTH, 16 | 16 << 16)
    push(dgn, 1)
    assert dgn.read(regs.SAMPLE_POS) == (37, False)


def test_position_wraps_at_first_sample_past_a_shorter_length():
    dgn = new_block()
    setup_code(dgn, length=64)
    push(dgn, 100 + LOOK_AHEAD)
    assert dgn.read(regs.SAMPLE_POS) == (99, False)
    dgn.write(regs.CODE_LENGTH, 16 | 16 << 16)
    push(dgn, 1)
    assert dgn.read(regs.SAMPLE_POS) == (0, False)
    assert dgn.read(regs.PERIOD_COUNT) == (1, False)


def test_handoff_track_stop_records():
    dgn = new_block()
    setup_code(dgn, length=16)
    push(dgn, 10 + LOOK_AHEAD)
    start_channel(dgn, 5, make_config(tp=1, records=False), arm_time=1 << 16 | 3,
                  carrier_rate=-77, code_rate=0x4000_0001)
    assert channel_read(dgn, 5, regs.CHANNEL_STATUS) == (0x11, False)
    push(dgn, 80)
    assert channel_read(dgn, 5, regs.CHANNEL_STATUS) == (0x14, False)
    assert not channel_write(dgn, 5, regs.COMMAND, regs.COMMAND_STOP)
    assert channel_read(dgn, 5, regs.CHANNEL_STATUS) == (0x20, False)
    armed, track, idle = dgn.records()
    assert armed.expect_line() == "4 5 4 00000011/0000ffff ffffffb3 40000001 00000000"
    assert track.expect_line() == "4 5 4 00010014 ffffffb3 40000001 00000000"
    assert idle.expect_line() == "4 5 4 00000020/0000ffff ffffffb3 40000001 00000000"
    status = dgn.read(regs.IRQ_STATUS)[0]
    assert status == 1 << regs.IRQ_STATE_CHANGE
    assert not dgn.write(regs.IRQ_STATUS, status)
    assert dgn.read(regs.IRQ_STATUS) == (0, False)


def test_missed_arm():
    dgn = new_block()
    setup_code(dgn, length=16)
    push(dgn, 70 + LOOK_AHEAD)
    # latest sample is period 1, position 5
    start_channel(dgn, 0, make_config(), arm_time=1 << 16 | 4)
    start_channel(dgn, 1, make_config(), arm_time=1 << 16 | 6)
    start_channel(dgn, 2, make_config(), arm_time=0)
    start_channel(dgn, 3, make_config(), arm_time=0x8001 << 16)
    start_channel(dgn, 4, make_config(), arm_time=0x8002 << 16)
    states = [channel_read(dgn, c, regs.CHANNEL_STATUS)[0] for c in range(5)]
    assert states == [0x210, 0x11, 0x210, 0x11, 0x210]
    records = dgn.records()
    assert [r.words[0] & 0xFFFF for r in records if r.source == 0] == [0x11, 0x210]
    assert dgn.read(regs.IRQ_STATUS)[0] == (1 << regs.IRQ_MISSED_ARM
                                             | 1 << regs.IRQ_STATE_CHANGE)


def test_generation_advances_on_handoff_and_stop():
    dgn = new_block()
    setup_code(dgn, length=16)
    for _ in range(9):
        start_channel(dgn, 7, make_config(), arm_time=5 << 16)
        channel_write(dgn, 7, regs.COMMAND, regs.COMMAND_STOP)
    assert channel_read(dgn, 7, regs.CHANNEL_STATUS) == (2 << 4, False)
    start_channel(dgn, 7, make_config(), arm_time=5 << 16)
    start_channel(dgn, 7, make_config(), arm_time=5 << 16)
    assert channel_read(dgn, 7, regs.CHANNEL_STATUS) == (4 << 4 | 1, False)


def test_interval_alignment_and_data_window():
    dgn = new_block()
    # data secondary 0b0110 over 4, pilot over 3, all primary chips +1
    setup_code(dgn, length=16, sec_data=(0b0110, 4), sec_pilot=(0b010, 3))
    arm = lead_in(dgn)
    start_channel(dgn, 0, make_config(tp=5), arm_time=arm, secondary=1 | 2 << 8)
    push(dgn, 64 * 12 + LOOK_AHEAD)
    correlation = by_type(dgn.records(), regs.RECORD_CORRELATION)
    # data indices run 1, 2, 3, 0, ...: the first interval covers periods 4 to 8
    assert len(correlation) == 1
    record = correlation[0]
    assert record.words[0] == 8 << 16 | 63
    assert record.words[1] == 5 | 1 << 8
    # pilot indices 2, 0, 1, 2, 0 give chips +1 +1 -1 +1 +1
    assert record.words[2 + 2] == (-64 * 3) & regs.MASK32
    # data indices 0, 1, 2, 3, 0 give chips +1 -1 -1 +1 +1
    assert record.words[2 + 8] == (128 * (1 - 1 - 1 + 1 + 1)) & regs.MASK32


def test_fifo_overflow_and_reads():
    dgn = new_block()
    setup_code(dgn, length=16)
    dgn.write(regs.FIFO_THRESHOLD, 30)
    start_channel(dgn, 0, make_config(tp=1), arm_time=lead_in(dgn))
    push(dgn, 64 * 70 + LOOK_AHEAD)
    produced = dgn.records()
    assert len(produced) == 2 + 70
    # two status records (10 words) and 67 correlation records (15 words each) fit
    assert dgn.read(regs.FIFO_LEVEL) == (1015, False)
    assert dgn.read(regs.RECORD_DROPS) == (3, False)
    irq = dgn.read(regs.IRQ_STATUS)[0]
    assert irq & 3 == 3
    header, _ = dgn.read(regs.FIFO_DATA)
    assert header == 4 << 28 | 4 << 16 | 0
    for _ in range(4):
        dgn.read(regs.FIFO_DATA)
    header, _ = dgn.read(regs.FIFO_DATA)
    assert header == 4 << 28 | 4 << 16 | 1
    assert not dgn.write(regs.RECORD_DROPS, 0x1234)
    assert dgn.read(regs.RECORD_DROPS) == (0, False)
    dgn.write(regs.IRQ_STATUS, 3)
    # the level bit is set again while the level stays at or above the threshold
    assert dgn.read(regs.IRQ_STATUS)[0] & 3 == 1
    dgn.write(regs.IRQ_ENABLE, 1)
    assert dgn.irq


def test_blanker_and_histogram():
    dgn = new_block()
    dgn.write(regs.BLANK_CONFIG, 5 | 2 << 8)
    dgn.write(regs.HIST_WINDOW, 20)
    for k in range(24):
        dgn.sample(-6 if k == 10 else 1, 2, False)
    # samples 6 to 12 are zeroed: four ahead, the trigger and two after
    assert dgn.read(regs.BLANK_COUNT) == (7, False)
    assert dgn.read(regs.HIST_I0) == (7, False)
    assert dgn.read(regs.HIST_I0 + 4) == (13, False)
    assert dgn.read(regs.HIST_I0 + 24) == (0, False)
    assert dgn.read(regs.HIST_Q0 + 8) == (13, False)
    assert not dgn.write(regs.BLANK_COUNT, 1)
    assert dgn.read(regs.BLANK_COUNT) == (0, False)


def test_blanker_off_changes_nothing():
    dgn = new_block()
    dgn.write(regs.HIST_WINDOW, 8)
    for k in range(12):
        dgn.sample(-8, 7, False)
    assert dgn.read(regs.HIST_I0 + 32) == (8, False)
    assert dgn.read(regs.HIST_Q0 + 28) == (8, False)
    assert dgn.read(regs.BLANK_COUNT) == (0, False)


@pytest.mark.parametrize("before, after, blanked", [(0, 5, 3), (5, 0, 2)])
def test_threshold_applies_from_the_next_framed_sample(before, after, blanked):
    dgn = new_block()
    dgn.write(regs.BLANK_CONFIG, before)
    for k in range(10):
        dgn.sample(6 if k == 8 else 1, 0)
    # samples 6 to 9 are still in the look-ahead when the write lands
    dgn.write(regs.BLANK_CONFIG, after)
    push(dgn, 5)
    assert dgn.read(regs.BLANK_COUNT) == (blanked, False)


def test_hist_window_write_restarts_the_running_counts():
    dgn = new_block()
    dgn.write(regs.HIST_WINDOW, 10)
    push(dgn, 14, i=1, q=2)
    push(dgn, 6, i=3, q=0)
    assert dgn.read(regs.HIST_I0 + 4) == (10, False)
    dgn.write(regs.HIST_WINDOW, 10)
    push(dgn, 9, i=5, q=5)
    assert dgn.read(regs.HIST_I0 + 4) == (10, False)
    assert dgn.read(regs.HIST_Q0 + 8) == (10, False)
    push(dgn, 1, i=5, q=5)
    # the new window holds the four look-ahead samples and six after the write
    assert [dgn.read(regs.HIST_I0 + 4 * k)[0] for k in range(9)] == [0, 0, 0, 4, 0, 6, 0, 0, 0]
    assert [dgn.read(regs.HIST_Q0 + 4 * k)[0] for k in range(9)] == [4, 0, 0, 0, 0, 6, 0, 0, 0]


def test_hist_window_zero_keeps_the_last_window():
    dgn = new_block()
    dgn.write(regs.HIST_WINDOW, 8)
    push(dgn, 12, i=-2, q=7)
    dgn.write(regs.HIST_WINDOW, 0)
    push(dgn, 30, i=0, q=0)
    assert dgn.read(regs.HIST_I0 + 8) == (8, False)
    assert dgn.read(regs.HIST_Q0 + 28) == (8, False)
    assert dgn.read(regs.HIST_I0) == (0, False)


def test_front_end_reset_keeps_held_samples():
    dgn = new_block()
    setup_code(dgn, length=16)
    push(dgn, 10)
    dgn.fe_reset()
    # samples 6 to 9 stay in the look-ahead until later samples push them out
    assert dgn.read(regs.SAMPLE_POS) == (5, False)
    push(dgn, 6)
    assert dgn.read(regs.SAMPLE_POS) == (11, False)
    assert dgn.read(regs.IRQ_STATUS)[0] == 1 << regs.IRQ_SAMPLE_GAP


def test_front_end_reset_changes_no_channel_or_blanking():
    rng = np.random.default_rng(5)
    i = rng.integers(-8, 8, 700)
    q = rng.integers(-8, 8, 700)
    results = []
    for cut in (None, 300, 301):
        dgn = new_block()
        setup_code(dgn, length=20, data_taps=0x0123_0456, pilot_taps=0x0AB1_0CD3)
        arm = lead_in(dgn)
        dgn.write(regs.BLANK_CONFIG, 8 | 2 << 8)
        dgn.write(regs.HIST_WINDOW, 90)
        start_channel(dgn, 2, make_config(spacing=6, tp=2), arm_time=arm,
                      carrier_rate=0x0123_4567,
                      code_rate=0x4000_1234, data_states=0x1A5A_0F0F)
        for k in range(700):
            if k == cut:
                dgn.fe_reset()
            dgn.sample(int(i[k]), int(q[k]), k in (299, 302, 450))
        lines = [r.expect_line() for r in dgn.records()]
        reads = [dgn.read(address)[0] for address in (regs.BLANK_COUNT, regs.SAMPLE_POS,
                                                      regs.HIST_I0, regs.HIST_Q0 + 28)]
        results.append((lines, reads))
    assert len(by_type_lines(results[0][0], regs.RECORD_CORRELATION)) == 4
    assert len(by_type_lines(results[0][0], regs.RECORD_OBSERVABLES)) == 3
    assert results[1] == results[0]
    assert results[2] == results[0]


def by_type_lines(lines, record_type):
    return [line for line in lines if line.startswith("%x " % record_type)]


def test_front_end_reset_look_ahead_sees_later_samples():
    dgn = new_block()
    dgn.write(regs.BLANK_CONFIG, 5)
    dgn.write(regs.HIST_WINDOW, 16)
    push(dgn, 10)
    dgn.fe_reset()
    # the trigger after the reset zeroes the four held samples before it
    dgn.sample(6, 0)
    push(dgn, 9)
    assert dgn.read(regs.BLANK_COUNT) == (5, False)
    assert dgn.read(regs.HIST_I0) == (5, False)
    assert dgn.read(regs.HIST_I0 + 4) == (11, False)


def test_core_reset_clears_everything():
    dgn = new_block()
    setup_code(dgn, length=16)
    start_channel(dgn, 0, make_config())
    push(dgn, 100)
    dgn.core_reset()
    assert dgn.read(regs.CODE_LENGTH) == (0x1FFE_27F6, False)
    assert dgn.read(regs.SAMPLE_POS) == (0, False)
    assert dgn.read(regs.FIFO_LEVEL) == (0, False)
    assert channel_read(dgn, 0, regs.CHANNEL_STATUS) == (0, False)


def test_units_not_built_raise():
    dgn = Dgn(engine=False)
    setup_code(dgn, length=16)
    with pytest.raises(NotBuiltError):
        dgn.write(regs.SEARCH_BASE + 0x30, 1)
    with pytest.raises(NotBuiltError):
        dgn.read(regs.SEARCH_BASE)


def test_handoff_with_the_reset_config():
    dgn = new_block()
    setup_code(dgn, length=16)
    assert not channel_write(dgn, 0, regs.ARM_TIME, lead_in(dgn))
    assert not channel_write(dgn, 0, regs.COMMAND, regs.COMMAND_HANDOFF)
    push(dgn, 200)
    assert channel_read(dgn, 0, regs.CHANNEL_STATUS) == (0x14, False)
    # spacing 16, TP 1 and no records
    assert dgn.channels[0].lane.spacing == 16
    assert [r.type for r in dgn.records()] == [regs.RECORD_STATUS] * 2


def test_nh_sync_with_the_reset_sync_config_is_undefined():
    dgn = new_block()
    setup_code(dgn, length=16)
    start_channel(dgn, 0, make_config(start_pullin=True), arm_time=lead_in(dgn))
    with pytest.raises(ModelError):
        push(dgn, 200)
        dgn.flush()


def test_aiding_commit_and_rate_write():
    dgn = new_block()
    setup_code(dgn, length=16)
    channel_write(dgn, 0, regs.CARRIER_AIDING, 5000)
    channel_write(dgn, 0, regs.CODE_AIDING, 0xFFFF_FFFF)
    assert channel_read(dgn, 0, regs.CARRIER_AIDING) == (5000, False)
    assert dgn.channels[0].loop.carrier_aiding == 0
    assert not channel_write(dgn, 0, regs.AIDING_COMMIT, 0)
    assert dgn.channels[0].loop.carrier_aiding == 5000
    assert dgn.channels[0].loop.code_aiding == -1


def test_arm_time_at_the_latest_sample_has_passed():
    dgn = new_block()
    setup_code(dgn, length=16)
    # before the first sample no position of period 0 has passed
    start_channel(dgn, 0, make_config(), arm_time=0)
    start_channel(dgn, 1, make_config(), arm_time=1)
    push(dgn, 70 + LOOK_AHEAD)
    # latest sample is period 1, position 5
    start_channel(dgn, 2, make_config(), arm_time=1 << 16 | 5)
    start_channel(dgn, 3, make_config(), arm_time=1 << 16 | 6)
    states = [channel_read(dgn, c, regs.CHANNEL_STATUS)[0] for c in range(4)]
    assert states == [0x14, 0x14, 0x210, 0x11]
    push(dgn, 1)
    assert channel_read(dgn, 3, regs.CHANNEL_STATUS) == (0x14, False)
    starts = [r for r in by_type(dgn.records(), regs.RECORD_STATUS)
              if r.words[0] & 0xF == regs.TRACK]
    assert [(r.source, r.words[0] >> 16) for r in starts] == [(0, 0), (1, 0), (3, 1)]


def test_commands_are_carried_out_at_once():
    dgn = new_block()
    setup_code(dgn, length=16)
    start_channel(dgn, 0, make_config(), arm_time=lead_in(dgn) + (4 << 16))
    for command in (regs.COMMAND_MODE, regs.COMMAND_STOP, regs.COMMAND_HANDOFF):
        assert not channel_write(dgn, 0, regs.COMMAND, command)
        status, error = channel_read(dgn, 0, regs.CHANNEL_STATUS)
        assert not error and not status >> 14 & 1

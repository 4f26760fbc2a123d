import numpy as np

from dgnmodel import regs
from dgnmodel.regs import make_config

from scenario import (by_type, channel_read, channel_write, lead_in, new_block, push,
                      setup_code, start_channel)

LOOK_AHEAD = 4
PERIOD = 64


def status_records(dgn, channel):
    return [r for r in by_type(dgn.records(), regs.RECORD_STATUS) if r.source == channel]


def state_of(record):
    return record.words[0] & 7


def closed_loop(dgn, channel, interval):
    for offset, value in ((regs.CARRIER_COEF0, 1 << 28), (regs.CARRIER_COEF1, 1 << 24),
                          (regs.CODE_COEF0, 1 << 26)):
        assert not channel_write(dgn, channel, offset, value)
    assert not channel_write(dgn, channel, regs.STATUS_INTERVAL, interval)
    start_channel(dgn, channel, make_config(tp=1, loop=True, records=False),
                  arm_time=lead_in(dgn), carrier_rate=1000, code_rate=0x4000_0010)


def noise(dgn, count, seed):
    rng = np.random.default_rng(seed)
    dgn.samples(rng.integers(-8, 8, count), rng.integers(-8, 8, count))


def test_idle_after_rate_write_carries_the_written_rates():
    dgn = new_block()
    setup_code(dgn, length=16)
    start_channel(dgn, 1, make_config(tp=1, records=False), arm_time=lead_in(dgn),
                  carrier_rate=-5,
                  code_rate=0x4000_0002)
    push(dgn, 10 + LOOK_AHEAD)
    assert not channel_write(dgn, 1, regs.RATE_CARRIER, 0x0100_0000)
    assert not channel_write(dgn, 1, regs.RATE_CODE, 0x4100_0000)
    push(dgn, 2 * PERIOD)
    dgn.flush()
    lane = dgn.channels[1].lane
    assert (lane.carrier_rate, lane.code_rate) == (0x0100_0000, 0x4100_0000)
    assert not channel_write(dgn, 1, regs.COMMAND, regs.COMMAND_STOP)
    armed, track, idle = status_records(dgn, 1)
    assert [state_of(r) for r in (armed, track, idle)] == [regs.ARMED, regs.TRACK, regs.IDLE]
    assert track.words[1:3] == [0xFFFF_FFFB, 0x4000_0002]
    assert idle.words[1:3] == [0x0100_0000, 0x4100_0000]
    assert idle.masks[0] == 0xFFFF


def test_idle_carries_the_rates_of_the_latest_periodic_record():
    dgn = new_block()
    setup_code(dgn, length=16, data_taps=0x0123_0456, pilot_taps=0x0AB1_0CD3)
    closed_loop(dgn, 0, 2)
    noise(dgn, 4 * PERIOD + 20 + LOOK_AHEAD, 3)
    # four jobs ran, and the third job's rates are the active ones
    lane = dgn.channels[0].lane
    active = [lane.carrier_rate & regs.MASK32, lane.code_rate]
    assert not channel_write(dgn, 0, regs.COMMAND, regs.COMMAND_STOP)
    records = status_records(dgn, 0)
    assert [state_of(r) for r in records] == [1, 4, 4, 4, 0]
    assert [r.words[0] >> 16 for r in records[2:4]] == [2, 4]
    assert records[4].words[1:3] == records[3].words[1:3]
    assert records[3].words[1:3] != records[2].words[1:3]
    assert records[4].words[1:3] != active


def test_status_interval_is_read_at_every_job():
    dgn = new_block()
    setup_code(dgn, length=16, data_taps=0x0123_0456, pilot_taps=0x0AB1_0CD3)
    closed_loop(dgn, 0, 3)
    noise(dgn, 4 * PERIOD + 32 + LOOK_AHEAD, 4)
    assert not channel_write(dgn, 0, regs.STATUS_INTERVAL, 1)
    noise(dgn, 2 * PERIOD, 5)
    assert not channel_write(dgn, 0, regs.STATUS_INTERVAL, 0)
    noise(dgn, 2 * PERIOD, 6)
    assert not channel_write(dgn, 0, regs.STATUS_INTERVAL, 2)
    noise(dgn, 2 * PERIOD, 7)
    periodic = status_records(dgn, 0)[2:]
    # jobs 3, 5, 6 and 10 report; job k closes the interval ending in period k
    assert [r.words[0] >> 16 for r in periodic] == [3, 5, 6, 10]


def test_handoff_of_a_running_channel_gives_one_armed_record():
    dgn = new_block()
    setup_code(dgn, length=16)
    start_channel(dgn, 4, make_config(tp=1, records=False), arm_time=lead_in(dgn),
                  carrier_rate=7)
    push(dgn, PERIOD + LOOK_AHEAD)
    assert status_records(dgn, 4)[-1].words[0] & 0xFF == 0x14
    start_channel(dgn, 4, make_config(tp=1, records=False), arm_time=5 << 16,
                  carrier_rate=9)
    records = status_records(dgn, 4)
    assert len(records) == 1
    assert records[0].words[0] & 0xFFFF == 0x21
    assert records[0].words[1] == 9
    # the same for a channel that is still armed
    start_channel(dgn, 4, make_config(tp=1, records=False), arm_time=6 << 16,
                  carrier_rate=11)
    records = status_records(dgn, 4)
    assert [r.words[0] & 0xFFFF for r in records] == [0x31]
    assert channel_read(dgn, 4, regs.CHANNEL_STATUS) == (0x31, False)


def test_stop_of_an_armed_channel_gives_idle_with_the_initial_rates():
    dgn = new_block()
    setup_code(dgn, length=16)
    start_channel(dgn, 6, make_config(), arm_time=3 << 16, carrier_rate=-2,
                  code_rate=0x3FFF_0000)
    assert not channel_write(dgn, 6, regs.COMMAND, regs.COMMAND_STOP)
    armed, idle = status_records(dgn, 6)
    assert idle.words[0] & 0xFFFF == 0x20
    assert idle.words[1:3] == armed.words[1:3] == [0xFFFF_FFFE, 0x3FFF_0000]


def test_rate_write_while_armed_is_carried_by_the_start_record():
    for pullin in (False, True):
        dgn = new_block()
        setup_code(dgn, length=16)
        channel = 2 + int(pullin)
        assert not channel_write(dgn, channel, regs.PULLIN_CONFIG, 4)
        start_channel(dgn, channel, make_config(tp=1, records=False, start_pullin=pullin),
                      arm_time=lead_in(dgn), carrier_rate=-7, code_rate=0x4000_0003)
        assert not channel_write(dgn, channel, regs.RATE_CARRIER, 0x0200_0000)
        assert not channel_write(dgn, channel, regs.RATE_CODE, 0x4200_0000)
        push(dgn, 10 + LOOK_AHEAD)
        dgn.flush()
        lane = dgn.channels[channel].lane
        assert (lane.carrier_rate, lane.code_rate) == (-7, 0x4000_0003)
        push(dgn, PERIOD)
        dgn.flush()
        assert (lane.carrier_rate, lane.code_rate) == (0x0200_0000, 0x4200_0000)
        armed, start = status_records(dgn, channel)[:2]
        assert state_of(start) == (regs.PULLIN if pullin else regs.TRACK)
        assert armed.words[1:3] == [0xFFFF_FFF9, 0x4000_0003]
        assert start.words[1:3] == [0x0200_0000, 0x4200_0000]


def test_missed_arm_records_and_status_bit():
    dgn = new_block()
    setup_code(dgn, length=16)
    push(dgn, 2 * PERIOD + LOOK_AHEAD)
    start_channel(dgn, 3, make_config(), arm_time=1 << 16 | 8, carrier_rate=3,
                  code_rate=0x4000_0005)
    armed, idle = status_records(dgn, 3)
    assert armed.words[0] & 0xFFFF == 0x11
    assert idle.words[0] & 0xFFFF == 0x210
    assert idle.words[1:3] == [3, 0x4000_0005]
    assert idle.masks[0] == armed.masks[0] == 0xFFFF
    assert channel_read(dgn, 3, regs.CHANNEL_STATUS) == (0x210, False)

    # a stop of the idle channel advances the generation only
    assert not channel_write(dgn, 3, regs.COMMAND, regs.COMMAND_STOP)
    assert status_records(dgn, 3) == []
    assert channel_read(dgn, 3, regs.CHANNEL_STATUS) == (0x220, False)

    start_channel(dgn, 3, make_config(), arm_time=5 << 16)
    assert channel_read(dgn, 3, regs.CHANNEL_STATUS) == (0x31, False)
    assert [r.words[0] & 0xFFFF for r in status_records(dgn, 3)] == [0x31]


def test_first_interval_starts_with_the_start_period():
    dgn = new_block()
    setup_code(dgn, length=16, sec_data=(0, 4), sec_pilot=(0, 4))
    start_channel(dgn, 0, make_config(tp=2), arm_time=10)
    start_channel(dgn, 1, make_config(tp=2), arm_time=10, secondary=1 | 1 << 8)
    push(dgn, 10 + 4 * PERIOD + LOOK_AHEAD)
    records = by_type(dgn.records(), regs.RECORD_CORRELATION)
    first = [r for r in records if r.source == 0]
    later = [r for r in records if r.source == 1]
    # channel 0 starts at sample 10 with data index 0: periods end at samples 73 and 137
    assert first[0].words[0] == 2 << 16 | 9
    assert first[0].words[1] & 0x1F_0000 == 1 << 16
    assert first[0].words[2 + 2] == -2 * PERIOD & regs.MASK32
    # channel 1 starts on data index 1, so its first interval is its second and third period
    assert later[0].words[0] == 3 << 16 | 9
    assert later[0].words[1] & 0x1F_0000 == 3 << 16

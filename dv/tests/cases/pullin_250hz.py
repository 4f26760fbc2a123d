from common import (CHANNEL_STATUS, CN0_CONFIG, CORRELATION, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE,
                    IRQ_STATUS, LOCK_CONFIG, NH_SYNC, PULLIN, PULLIN_CONFIG, STATUS, SYMBOL,
                    SYNC_CONFIG, SYNC_THRESHOLD, TRACK, Case, cn0_value, config_value, hand_off,
                    lock_value, loop_gains, pullin_value, rate_hz, signed32, sync_value)
from dgnmodel.signal import Signal

LENGTH = 1023
SAMPLES = 4 * LENGTH
CHANNEL = 5
# a strong signal with some noise, so the loops settle within the pull-in
CN0 = None
LEVEL = {"amplitude": 2.0, "noise_sigma": 1.0}
TP = 2
FLL_PERIODS = 30
COSTAS_PERIODS = 150
WINDOWS = 2
TRACK_PERIODS = 50

# status word fields the block reports: state, generation, lock, sync and inverted bits
STATUS_MASK = 0x3FF7


def main(offset_hz):
    case = Case(seed=int(offset_hz))
    rng = case.rng
    case.idle(30)
    case.setup_codes(length=LENGTH, short_cycle=1000)
    satellite = Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                       length=LENGTH, short_cycle=1000, code_phase=rng.uniform(0, LENGTH),
                       doppler=rng.choice((-1, 1)) * rng.uniform(40e3, 60e3),
                       carrier_phase=rng.random(),
                       data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                       symbols=[rng.choice((-1, 1)) for _ in range(40)])
    signals = [satellite]

    setup = loop_gains(SAMPLES, tp=TP) + (
        (PULLIN_CONFIG, pullin_value(FLL_PERIODS, COSTAS_PERIODS, tries=3)),
        (SYNC_CONFIG, sync_value(WINDOWS, margin=32, shift=4)),
        (SYNC_THRESHOLD, 1 << 20),
        (LOCK_CONFIG, lock_value(2048, 5, 10)),
        (CN0_CONFIG, cn0_value(10, 2, 592)),
    )
    config = config_value(spacing=8, tp=TP, pullin=1, records=1, loop=1, carrier_aided=1,
                          symbols=1)
    start = hand_off(case, CHANNEL, satellite, SAMPLES + 500, config, status_interval=10,
                     coefficients=setup, doppler_error=offset_hz)
    case.idle(100)
    channel = case.model.channels[CHANNEL]

    def error_hz():
        case.sync()
        return rate_hz(channel.lane.carrier_rate) - satellite.doppler

    # fll: the error shrinks to a few tens of hertz
    case.run_to(start.arm_sample + 2 * SAMPLES, signals, CN0, **LEVEL)
    assert case.state(CHANNEL) == PULLIN
    assert abs(error_hz() - offset_hz) < 1.0
    case.quiet_point(CHANNEL, signals, CN0, **LEVEL)
    case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
    case.run_to(start.arm_sample + (FLL_PERIODS - 3) * SAMPLES, signals, CN0, **LEVEL)
    fll_error = error_hz()
    assert abs(fll_error) < 30.0, fll_error

    # costas: settles on the true frequency, then nh sync
    pullin_end = start.arm_sample + (FLL_PERIODS + COSTAS_PERIODS - 3) * SAMPLES
    case.run_to(pullin_end, signals, CN0, **LEVEL)
    assert case.state(CHANNEL) == PULLIN
    costas_error = error_hz()
    assert abs(costas_error) < 5.0, costas_error
    case.run_periods(5, signals, CN0, **LEVEL)
    assert case.state(CHANNEL) == NH_SYNC
    case.quiet_point(CHANNEL, signals, CN0, **LEVEL)
    case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)

    # nh sync: the pilot decides after (W + 1) 20 periods, the data after (W + 1) 10
    for _ in range((WINDOWS + 1) * 20 + 10):
        if case.state(CHANNEL) == TRACK:
            break
        case.run_periods(1, signals, CN0, **LEVEL)
    assert case.state(CHANNEL) == TRACK
    assert channel.pilot_synced and channel.data_synced
    case.quiet_point(CHANNEL, signals, CN0, **LEVEL)
    case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)

    # track: lock, c/n0 and the final rate
    case.run_periods(TRACK_PERIODS, signals, CN0, **LEVEL)
    case.quiet_point(CHANNEL, signals, CN0, **LEVEL)
    case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
    case.read(IRQ_STATUS, mask=IRQ_STATE_CHANGE | IRQ_LOCK_CHANGE)
    assert channel.lock.locked
    final_error = error_hz()
    assert abs(final_error) < 3.0, final_error

    status = case.expected_records(STATUS, CHANNEL)
    states = [record[2][0] & 7 for record in status]
    order = [state for k, state in enumerate(states) if k == 0 or state != states[k - 1]]
    assert order == [1, PULLIN, NH_SYNC, TRACK], order
    correlation = case.expected_records(CORRELATION, CHANNEL)
    assert len(correlation) >= TRACK_PERIODS // TP
    # the accepted indices are those of the signal, and the pilot sits on the i axis
    for record in correlation[-5:]:
        words = record[2]
        epoch = (words[0] >> 16) * SAMPLES + (words[0] & 0xFFFF)
        period = int(satellite.code_phase(epoch - SAMPLES // 2) // LENGTH)
        assert words[1] >> 16 & 0x1F == (period + satellite.data_index) % 10, record
        assert words[1] >> 24 & 0x1F == (period + satellite.pilot_index) % 20, record
        assert signed32(words[4]) > 4 * abs(signed32(words[5])), record
    assert case.expected_count(SYMBOL, CHANNEL) >= TRACK_PERIODS // 10 - 1
    assert status[-1][2][3] > 0
    case.finish()


if __name__ == "__main__":
    main(250.0)

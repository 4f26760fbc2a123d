from common import (ARMED, CARRIER_COEF0, CARRIER_COEF1, CARRIER_COEF2, CHANNEL_STATUS,
                    CODE_COEF0, CODE_COEF1, COMMAND, CORRELATION, FIFO_THRESHOLD, HANDOFF,
                    IRQ_DUMP_OVERRUN, IRQ_LOOP_LATE, IRQ_STATUS, PILOT_TAPS, RATE_CARRIER,
                    RATE_CODE, RECORD_DROPS, STOP, TRACK, Case, config_value, prepare_handoff)
from dgnmodel.signal import Signal, carrier_rate_word, code_rate_word

LINES = 46000
CHUNK_LINES = 400
ACCESS_LINES = 7
LEVEL_LIMIT = 600
LEGAL_TP = (1, 1, 1, 2, 2, 5, 10)


def random_code(rng):
    """Code length, short cycle, taps and secondary codes for one run."""
    length = rng.randint(300, 1023)
    short_cycle = rng.choice((length, rng.randint(1, length - 1), length + 7))
    taps = [rng.choice((0x1B00, 0x18ED, rng.randrange(1, 0x2000))) for _ in range(4)]
    data_length = rng.choice((10, rng.randint(1, 20)))
    pilot_length = rng.choice((20, rng.randint(1, 20)))
    data = (rng.getrandbits(data_length), data_length)
    pilot = (rng.getrandbits(pilot_length), pilot_length)
    return length, short_cycle, taps, data, pilot


def random_satellite(rng, code):
    length, short_cycle, taps, data, pilot = code
    return Signal((rng.randrange(1, 0x2000), rng.randrange(1, 0x2000)),
                  (rng.randrange(1, 0x2000), rng.randrange(1, 0x2000)), length=length,
                  short_cycle=short_cycle, data_taps=(taps[0], taps[1]),
                  pilot_taps=(taps[2], taps[3]), data_secondary=data, pilot_secondary=pilot,
                  data_index=rng.randrange(data[1]), pilot_index=rng.randrange(pilot[1]),
                  code_phase=rng.uniform(0, length), doppler=rng.uniform(-5000, 5000),
                  doppler_rate=rng.uniform(-30, 30), carrier_phase=rng.random(),
                  symbols=[rng.choice((-1, 1)) for _ in range(6)])


def random_config(rng):
    """CONFIG value and loop coefficients, the gains scaled down for longer intervals."""
    tp = rng.choice(LEGAL_TP)
    closed = rng.random() < 0.5
    mode = rng.choice((0, 0, 2)) if closed else 0
    config = config_value(spacing=rng.randint(4, 16), tp=tp, track_mode=mode, records=1,
                          loop=int(closed), carrier_aided=rng.randint(0, 1),
                          carrier_order3=rng.randint(0, 1), code_order2=rng.randint(0, 1))
    scale = rng.uniform(0.3, 1.5) / tp
    coefficients = ((CARRIER_COEF0, int(3_200_000 * scale)),
                    (CARRIER_COEF1, int(36_000 * scale * scale)),
                    (CARRIER_COEF2, int(200 * scale ** 3)),
                    (CODE_COEF0, int(100_000_000 * scale)),
                    (CODE_COEF1, int(400_000 * scale * scale)))
    return config, closed, coefficients if closed else ()


def main(seed):
    case = Case(seed=seed)
    rng = case.rng
    case.reader_mode = rng.choice(("always", "bursty", "late"))
    case.reader_on = case.reader_mode != "late"
    code = random_code(rng)
    length, short_cycle, taps, data, pilot = code
    samples = 4 * length

    case.idle(30)
    case.write(FIFO_THRESHOLD, rng.randint(64, 1023), expect_error=False)
    case.setup_codes(length=length, short_cycle=short_cycle, taps_a=taps[0], taps_b=taps[1],
                     sec_data=data[0], sec_data_length=data[1], sec_pilot=pilot[0],
                     sec_pilot_length=pilot[1])
    case.write(PILOT_TAPS, taps[2] | taps[3] << 16, expect_error=False)

    count = rng.randint(1, 16)
    channels = sorted(rng.sample(range(16), count))
    satellites = {channel: random_satellite(rng, code) for channel in channels}
    signals = list(satellites.values())
    cn0 = [rng.uniform(38, 52) for _ in signals]
    open_loop = set()
    late_starts = []

    def start(channel, earliest):
        config, closed, coefficients = random_config(rng)
        before = len(case.operations)
        prepare_handoff(case, channel, satellites[channel], earliest, config,
                        status_interval=rng.choice((0, 0, 1, 3)), coefficients=coefficients)
        case.write_channel(channel, COMMAND, HANDOFF, expect_error=False)
        case.idle(ACCESS_LINES * (len(case.operations) - before))
        if closed:
            open_loop.discard(channel)
        else:
            open_loop.add(channel)

    # most channels start in the first periods, the others later on
    for channel in channels:
        if rng.random() < 0.25:
            late_starts.append((rng.randint(LINES // 4, LINES // 2), channel))
        else:
            start(channel, samples + rng.randint(0, 2 * samples))
    case.idle(200)

    def clear_of_epochs(channel, queued, before=40, after=40):
        """True when a running channel's epochs are away from the lines its access may take,
        behind `queued` accesses placed on the same line."""
        state = case.model.channels[channel]
        if state.state != TRACK:
            return False
        lane = state.lane
        since = (lane.chip * (1 << 32) + lane.fraction) // max(lane.code_rate, 1)
        ahead = case.next_epoch(channel) - len(case.fed_lines)
        return since > before and ahead > after + ACCESS_LINES * (queued + 2)

    next_tic = case.line + rng.randint(500, 4000)
    while case.line < LINES:
        case.signal(rng.randint(CHUNK_LINES // 2, CHUNK_LINES), signals, cn0)
        case.sync()
        level = len(case.model.host.fifo)
        if not case.reader_on and (level > LEVEL_LIMIT or rng.random() < 0.2):
            case.reader(True)
        elif case.reader_on and rng.random() < 0.1:
            case.reader(False)
        if case.line >= next_tic:
            case.tic()
            next_tic = case.line + rng.randint(300, 6000)
        while late_starts and late_starts[0][0] <= case.line:
            _, channel = late_starts.pop(0)
            start(channel, case.signal_time + samples + rng.randint(0, samples))
        queued = 0
        for channel in sorted(open_loop):
            if rng.random() < 0.15 and clear_of_epochs(channel, queued):
                doppler = satellites[channel].doppler_at(case.signal_time)
                doppler += rng.uniform(-200, 200)
                case.write_channel(channel, RATE_CARRIER, carrier_rate_word(doppler) & 0xFFFFFFFF)
                case.write_channel(channel, RATE_CODE, code_rate_word(doppler))
                queued += 2
        if rng.random() < 0.03:
            channel = rng.choice(channels)
            if clear_of_epochs(channel, queued, before=300, after=60):
                case.write_channel(channel, COMMAND, STOP, expect_error=False)
                open_loop.discard(channel)
                late_starts.append((case.line + rng.randint(2000, 8000), channel))
                late_starts.sort()

        # an armed channel's state is left alone, it may start during the read
        if rng.random() < 0.05:
            channel = rng.choice(channels)
            if case.model.channels[channel].state != ARMED:
                case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)

    case.reader(True)
    case.idle(200)
    case.read(IRQ_STATUS, mask=IRQ_LOOP_LATE | IRQ_DUMP_OVERRUN)
    case.read(RECORD_DROPS)
    assert case.model.host.record_drops == 0
    assert case.expected_count(CORRELATION) >= 2 * len(channels), case.expected_count(CORRELATION)
    case.finish()


if __name__ == "__main__":
    main(seed=5)

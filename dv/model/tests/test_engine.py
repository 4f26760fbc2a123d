from fractions import Fraction

import numpy as np
import pytest

from dgnmodel import Dgn, NotBuiltError, regs
from dgnmodel import engine as eng
from dgnmodel.code import chip_values
from dgnmodel.frontend import LOOK_AHEAD
from dgnmodel.signal import Signal, generate

TAPS_A = 0x1B00
TAPS_B = 0x18ED
DATA_STATES = (0x1FFF, 0x0A51)
PILOT_STATES = (0x1FFF, 0x1234)
REFUSED = 1 << regs.IRQ_JOB_REFUSED
DONE = 1 << regs.IRQ_SEARCH_DONE


def new_block(length, short_cycle=None, sec_pilot=0x72B20, sec_pilot_length=20):
    dgn = Dgn(engine=True)
    short_cycle = length if short_cycle is None else short_cycle
    assert not dgn.write(regs.DATA_TAPS, TAPS_A | TAPS_B << 16)
    assert not dgn.write(regs.PILOT_TAPS, TAPS_A | TAPS_B << 16)
    assert not dgn.write(regs.CODE_LENGTH, length | short_cycle << 16)
    assert not dgn.write(regs.SEC_PILOT, sec_pilot | sec_pilot_length << 24)
    return dgn


def stage(dgn, **fields):
    fields.setdefault("data_states", DATA_STATES)
    fields.setdefault("pilot_states", PILOT_STATES)
    for address, data in eng.job_writes(**fields):
        assert not dgn.write(address, data)


def status(dgn):
    value, error = dgn.read(eng.JOB_STATUS)
    assert not error
    return value


def random_samples(rng, count):
    return rng.integers(-8, 8, count), rng.integers(-8, 8, count)


def peak_records(records):
    return [r for r in records if r.type == regs.RECORD_PEAKS]


def satellite(length, code_phase, doppler=0.0):
    return Signal(DATA_STATES, PILOT_STATES, length=length, short_cycle=length,
                  code_phase=code_phase, doppler=doppler, data_secondary=(0, 1),
                  pilot_secondary=(0, 1))


# capture

def test_requantization_by_hand():
    sums = [5, 4, 3, 0, -1, -3, -4, -16, 14]
    assert list(eng.requantize(sums, 4)) == [3, 3, 1, 1, -1, -1, -3, -3, 3]
    assert list(eng.requantize(sums, 0)) == [3, 3, 3, 3, -3, -3, -3, -3, 3]
    assert list(eng.requantize(sums, 31)) == [1, 1, 1, 1, -1, -1, -1, -1, 1]


def test_capture_pairs_positions_two_by_two():
    dgn = new_block(16)
    # positions 0 and 1 form pair 0, and so on; the look-ahead holds the last four
    i = np.array([3, 2, -1, 0, 0, 0, -2, -2] + [1] * 56 + [0] * LOOK_AHEAD)
    q = np.array([-8, 7, 7, -3, 2, 1, -4, 3] + [-1] * 56 + [0] * LOOK_AHEAD)
    dgn.samples(i, q)
    engine = dgn.engine
    assert list(engine.pair_i[:4]) == [3, -1, 1, -3]
    assert list(engine.pair_q[:4]) == [-1, 3, 1, -1]
    assert list(engine.pair_i[4:]) == [1] * 28
    assert list(engine.pair_q[4:]) == [-1] * 28


def test_capture_threshold_applies_from_the_next_pair():
    dgn = new_block(16)
    assert dgn.read(eng.CAPTURE_THRESHOLD) == (4, False)
    dgn.samples([2] * (8 + LOOK_AHEAD), [0] * (8 + LOOK_AHEAD))
    assert not dgn.write(eng.CAPTURE_THRESHOLD, 5)
    dgn.samples([2] * 56, [0] * 56)
    assert list(dgn.engine.pair_i) == [3] * 4 + [1] * 28


# request arithmetic

def test_request_by_hand():
    # F = 1000 Hz: rate = floor(53,740,000 / 256) = 209,921
    request = eng.Request(1000, 0, 10230, 3, 7, 20)
    assert request.rate == 209921
    assert request.period_phase == 209921 * 20460 % 2 ** 32
    assert request.phase == 0
    assert (request.start, request.address, request.wraps, request.nh_index) == (192, 192, 0, 7)

    # F = -1 Hz: rate = floor(-53,740 / 256) = -210
    request = eng.Request(-1, 2, 16, 0, 0, 20)
    assert request.rate == -210
    assert request.period_phase == (-210 * 32) % 2 ** 32
    assert request.code_doppler == (-210 * 32 * 37347542) >> 31
    assert request.phase == (2 * -210 * 32) % 2 ** 32
    # the start moves up by far less than a half chip and rounds back to 0
    assert (request.start, request.address, request.wraps) == (0, 0, 0)


def test_start_rounds_to_the_nearest_half_chip():
    # t D of exactly half a half chip rounds up, towards the later start
    half = 1 << 31
    assert eng.code_start(3, 2, half // 2) == 192
    assert eng.code_start(3, 2, half // 2 + 1) == 191
    assert eng.code_start(3, 1, half - 1) == 192
    assert eng.code_start(3, 2, -half // 2) == 193
    assert eng.code_start(3, 2, -half // 2 + 1) == 192
    assert eng.code_start(3, 1, -(3 * half)) == 194


def test_negative_start_wraps_back():
    # F = 1000 Hz at L = 16: D = floor(209,921 x 32 x 37,347,542 / 2^31) = 116,825
    request = eng.Request(1000, 18382, 16, 0, 5, 20)
    assert request.code_doppler == 116825
    # t D = 2,147,477,150 is just below 2^31, so the start stays at 0
    assert (request.start, request.address, request.wraps, request.nh_index) == (0, 0, 0, 7)
    # t D = 2,147,593,975 passes 2^31: start -1 is address 31 of the capture before
    request = eng.Request(1000, 18383, 16, 0, 5, 20)
    assert (request.start, request.address, request.wraps) == (-1, 31, -1)
    assert request.nh_index == (5 + 18383 + 1) % 20 == 9


def test_request_code_doppler_and_wrap():
    length = 1023
    for frequency in (-30000, -250, 4999, 32767):
        for t in (0, 1, 37, 100000):
            for block in (0, 5, 31):
                request = eng.Request(frequency, t, length, block, 3, 10)
                rate = Fraction(frequency * 53740, 256).__floor__()
                doppler = Fraction(rate * 2 * length * 37347542, 2 ** 31).__floor__()
                start = (64 * block + Fraction(1, 2)
                         - Fraction(t * doppler, 2 ** 32)).__floor__()
                assert request.code_doppler == doppler
                assert request.start == start
                assert request.address == start - 2 * length * request.wraps
                assert 0 <= request.address < 2 * length
                assert request.nh_index == (3 + t - request.wraps) % 10
    # about F / 115 chips a second, in half chips a period
    request = eng.Request(2000, 0, 10230, 0, 0, 20)
    expected = 2000 / 115 * 2 * 20460 / 20.46e6 * 2 ** 32
    assert abs(request.code_doppler - expected) < 1e-4 * expected


# one replay

def wiped_direct(pair_i, pair_q, rate, phase):
    """Wipe by complex multiplication with the conjugate of the carrier table."""
    table = [2 + 1j, 1 + 2j, -1 + 2j, -2 + 1j, -2 - 1j, -1 - 2j, 1 - 2j, 2 - 1j]
    out = []
    for address, (i, q) in enumerate(zip(pair_i, pair_q)):
        carrier = table[((phase + address * rate) % 2 ** 32) >> 29]
        out.append(complex(int(i), int(q)) * carrier.conjugate())
    return out


def test_one_replay_of_a_known_code_two_ways():
    length = 64
    double = 2 * length
    rng = np.random.default_rng(5)
    data = chip_values(TAPS_A, TAPS_B, *DATA_STATES, length, length)
    pilot = chip_values(TAPS_A, TAPS_B, *PILOT_STATES, length, length)

    # data on I and pilot on Q at +-3, code sample 0 at address 41
    offset = 41
    pair_i = np.roll(3 * np.repeat(data, 2), offset)
    pair_q = np.roll(3 * np.repeat(pilot, 2), offset)
    di, dq, pi, pq = eng.replay(pair_i, pair_q, 0, 0, 0, data, pilot)
    # phase 0 is carrier state 0, so Iw = 2I + Q and Qw = 2Q - I
    cross = int(np.sum(data * pilot)) * 2
    assert di[offset] == 6 * double + 3 * cross
    assert dq[offset] == -3 * double + 6 * cross
    assert pi[offset] == 6 * double - 3 * cross
    assert pq[offset] == -(3 * double + 6 * cross)
    assert np.argmax(di) == offset

    # a carrier and a start address: direct sums against an FFT circular correlation
    pair_i = rng.choice([-3, -1, 1, 3], double)
    pair_q = rng.choice([-3, -1, 1, 3], double)
    rate, phase, address = -123_456_789, 0x9000_0001, 99
    di, dq, pi, pq = eng.replay(pair_i, pair_q, address, rate, phase, data, pilot)
    wiped = wiped_direct(pair_i, pair_q, rate, phase)
    code_d = np.repeat(data, 2)
    code_p = np.repeat(pilot, 2)
    for tap in (0, 1, 31, 62, 63):
        o = 63 - tap
        total_d = sum(code_d[m] * wiped[(address + o + m) % double] for m in range(double))
        total_p = sum(code_p[m] * wiped[(address + o + m) % double] for m in range(double))
        assert (di[o], dq[o]) == (total_d.real, total_d.imag)
        assert (pi[o], pq[o]) == (total_p.imag, -total_p.real)
    spectrum = np.fft.fft(np.array(wiped))
    lag = (address + np.arange(64)) % double
    fft_d = np.fft.ifft(np.conj(np.fft.fft(code_d)) * spectrum)[lag]
    fft_p = np.fft.ifft(np.conj(np.fft.fft(code_p)) * spectrum)[lag]
    assert np.array_equal(di, np.rint(fft_d.real).astype(int))
    assert np.array_equal(dq, np.rint(fft_d.imag).astype(int))
    assert np.array_equal(pi, np.rint(fft_p.imag).astype(int))
    assert np.array_equal(pq, -np.rint(fft_p.real).astype(int))


def test_pilot_only_sign_steps_back_at_every_crossing():
    # at L = 16 a replay from address 30 crosses the capture end three times
    double = 32
    code = 0b10_0110
    signs = eng.pilot_signs(30, 16, 5, code, 6)
    steps = 30 + np.arange(double + 63)
    # indices 5, 4, 3 and 2 in turn, chips -1, +1, +1 and -1
    for first, last, value in ((30, 32, -1), (32, 64, 1), (64, 96, 1), (96, 125, -1)):
        assert list(signs[(steps >= first) & (steps < last)]) == [value] * (last - first)


def test_two_wraps_from_address_2l_minus_62():
    # L = 64: 191 reads from address 66 end on address 256, the second wrap
    double = 128
    # index 2 of 0b0011 and length 4: chips 2, 1 and 0 in turn are +1, -1 and -1
    expected = [1, -1, -1]
    for address, wraps in ((65, 1), (66, 2), (127, 2)):
        signs = eng.pilot_signs(address, 64, 2, 0b0011, 4)
        steps = address + np.arange(double + 63)
        assert steps[-1] // double == wraps
        for wrap in range(3):
            inside = list(signs[steps // double == wrap])
            if wrap > wraps:
                assert not inside
            else:
                assert inside and inside == [expected[wrap]] * len(inside)


def test_coherent_sums_saturate_at_every_addition():
    zeros = np.zeros(64, dtype=np.int64)

    def capture(pi, pq):
        return np.array([zeros, zeros, np.full(64, pi), np.full(64, pq)])

    # scale 1: PI 20,000, 25,000 and -15,000; PQ clamped to +-32,767, then -4
    captures = [capture(40000, 100000), capture(50000, -100001), capture(-30000, -7)]
    sums = None
    seen = []
    for correlations in captures:
        sums = eng.coherent_add(sums, correlations, 1)
        seen.append((int(sums[0][0]), int(sums[1][0])))
    # 45,000 saturates, so the third capture leaves 17,767 and not 30,000
    assert seen == [(20000, 32767), (32767, 0), (17767, -4)]
    assert eng.coherent_energy(sums)[0] == 17767 ** 2 + 16 == 315666305

    # the first capture of a block writes, whatever the sums held
    assert eng.coherent_add(None, capture(-8, 9), 0)[:, 0].tolist() == [-8, 9]


def test_term_energy_shift_and_clamp():
    big = np.full(64, 200_000)
    small = np.full(64, -5)
    energy = eng.term_energy(np.array([big, small, small, big]), 2, False)
    assert energy[0] == 2 * 32767 ** 2 + 2 * 4
    energy = eng.term_energy(np.array([big, small, small, big]), 2, True)
    assert energy[0] == 4 + 32767 ** 2
    assert energy[0] < 2 ** 32


# jobs through the block

def run_periods(dgn, periods, length, rng, signal=None, amplitude=2.0):
    count = 4 * length * periods
    if signal is None:
        i, q = random_samples(rng, count)
    else:
        start = dgn.engine_time
        i, q = generate(count, [signal], start=start, amplitude=amplitude, noise_sigma=1.5,
                        seed=int(rng.integers(1 << 31)))
        dgn.engine_time += count
    dgn.samples(i, q)


def test_budget_refusal():
    # short codes are held by the drain of a replay, 264 clocks in either mode
    for length, replays, mode, refused in ((16, 1, 0, False), (16, 2, 0, True),
                                           (16, 1, 1, False), (16, 2, 1, True),
                                           (63, 6, 0, False), (63, 7, 0, True),
                                           (63, 6, 1, False), (63, 7, 1, True),
                                           (100, 10, 0, False), (100, 11, 0, True),
                                           (1207, 19, 0, False), (1206, 19, 0, True)):
        dgn = new_block(length)
        stage(dgn, replays=replays, terms=1, mode=mode)
        assert not dgn.write(eng.JOB_PUSH, 0)
        assert bool(status(dgn) & eng.STATUS_REFUSED) == refused
        assert bool(status(dgn) & eng.STATUS_BUSY) == (not refused)
        assert bool(dgn.read(regs.IRQ_STATUS)[0] & REFUSED) == refused
    assert not dgn.records()


@pytest.mark.parametrize("fields", [
    dict(replays=0), dict(replays=20), dict(terms=0), dict(bin_count=0), dict(block_count=0),
    dict(coherent=2), dict(mode=2), dict(mode=3), dict(coherent=0), dict(coherent=0, mode=1),
    dict(coherent=101, mode=1), dict(coherent=2, replays=10, mode=1),
    dict(coherent=127, replays=1, mode=1),
])
def test_other_refusals(fields):
    dgn = new_block(1023)
    settings = dict(replays=2, terms=1)
    settings.update(fields)
    stage(dgn, **settings)
    assert not dgn.write(eng.JOB_PUSH, 0)
    assert status(dgn) == eng.STATUS_REFUSED
    assert dgn.read(regs.IRQ_STATUS)[0] & (REFUSED | DONE) == REFUSED
    dgn.samples(*random_samples(np.random.default_rng(1), 3 * 4092))
    assert not dgn.records()


@pytest.mark.parametrize("fields", [
    dict(coherent=3, replays=2), dict(coherent=100, replays=9), dict(coherent=2, replays=9),
    dict(coherent=1, replays=18),
])
def test_pilot_search_over_several_periods_is_taken(fields):
    dgn = new_block(1023)
    stage(dgn, terms=1, mode=1, **fields)
    assert not dgn.write(eng.JOB_PUSH, 0)
    assert status(dgn) == eng.STATUS_BUSY


def test_refused_push_takes_a_job_number():
    length = 64
    rng = np.random.default_rng(12)
    dgn = new_block(length)
    dgn.samples(*random_samples(rng, 100))
    stage(dgn, replays=1, terms=3)
    assert not dgn.write(eng.JOB_PUSH, 0)
    stage(dgn, replays=1, terms=0)
    assert not dgn.write(eng.JOB_PUSH, 0)
    # refused at the push: seen at once and never queued behind the running job
    assert status(dgn) == eng.STATUS_BUSY | eng.STATUS_REFUSED
    assert dgn.read(regs.IRQ_STATUS)[0] & REFUSED
    stage(dgn, replays=1, terms=1)
    assert not dgn.write(eng.JOB_PUSH, 0)
    assert status(dgn) == eng.STATUS_BUSY | eng.STATUS_REFUSED | 1
    run_periods(dgn, 8, length, rng)
    assert [r.words[0] & 0xF for r in peak_records(dgn.records())] == [0, 2]


def test_push_to_a_full_queue_is_not_checked():
    dgn = new_block(16)
    for _ in range(16):
        stage(dgn, replays=1, terms=200)
        assert not dgn.write(eng.JOB_PUSH, 0)
    stage(dgn, replays=0, terms=1)
    assert dgn.write(eng.JOB_PUSH, 0)
    assert status(dgn) == eng.STATUS_BUSY | 15
    assert not dgn.read(regs.IRQ_STATUS)[0] & REFUSED
    assert dgn.engine.pushes == 16


def test_check_uses_the_code_length_at_the_push():
    dgn = new_block(1206)
    stage(dgn, replays=19, terms=1)
    assert not dgn.write(eng.JOB_PUSH, 0)
    assert status(dgn) == eng.STATUS_REFUSED
    assert not dgn.write(regs.CODE_LENGTH, 1207 | 1207 << 16)
    assert status(dgn) == eng.STATUS_REFUSED
    assert not dgn.write(eng.JOB_PUSH, 0)
    assert status(dgn) == eng.STATUS_REFUSED | eng.STATUS_BUSY


def test_coherent_pilot_job_by_direct_sums():
    length, coherent, terms, scale = 1023, 3, 3, 0
    rng = np.random.default_rng(21)
    secondary = 0b01101
    dgn = new_block(length, sec_pilot=secondary, sec_pilot_length=5)
    # a strong 0 Hz signal with code sample 0 on pair 40 of every capture, pilot secondary
    # chips changing within the job
    signal = Signal(DATA_STATES, PILOT_STATES, length=length, short_cycle=length,
                    code_phase=length - 20.0, doppler=0.0, carrier_phase=0.06,
                    data_secondary=(0, 1), pilot_secondary=(secondary, 5))
    run_periods(dgn, 1, length, rng, signal, amplitude=6.0)
    stage(dgn, first_bin=0, bin_count=2, bin_step=100, block_count=1, replays=2, terms=terms,
          coherent=coherent, mode=1, scale=scale, threshold=0, reference=1, nh_phase=4)
    assert not dgn.write(eng.JOB_PUSH, 0)
    run = dgn.engine.run
    run_periods(dgn, coherent * terms + 1, length, rng, signal, amplitude=6.0)
    (record,) = peak_records(dgn.records())
    assert record.words[3] == coherent * terms
    assert record.words[1] == run.first_period

    # every capture, every addition clamped, plain Python integers
    pilot = chip_values(TAPS_A, TAPS_B, *PILOT_STATES, length, length)
    data = chip_values(TAPS_A, TAPS_B, *DATA_STATES, length, length)
    limit = 32767
    saturated = False
    for slot, (bin_index, block) in enumerate(run.groups[0]):
        energy = [0] * 64
        for term in range(terms):
            sums = [[0, 0] for _ in range(64)]
            for part in range(coherent):
                period = run.first_period + coherent * term + part
                pair_i, pair_q = dgn.captures[period]
                request = eng.Request(100 * bin_index, period - 1, length, block, 4, 5)
                signs = eng.pilot_signs(request.address, length, request.nh_index, secondary,
                                        5)
                _, _, pi, pq = eng.replay(pair_i, pair_q, request.address, request.rate,
                                          request.phase, data, pilot, signs)
                for offset in range(64):
                    for k, value in enumerate((int(pi[offset]), int(pq[offset]))):
                        value = max(-limit, min(limit, value >> scale))
                        total = value if part == 0 else sums[offset][k] + value
                        saturated |= abs(total) > limit
                        sums[offset][k] = max(-limit, min(limit, total))
            for offset in range(64):
                term_value = sums[offset][0] ** 2 + sums[offset][1] ** 2
                energy[offset] = min(2 ** 32 - 1, term_value + (energy[offset] if term else 0))
        assert run.energy[slot].tolist() == energy
    assert saturated


def test_exactly_m_terms_per_cell():
    length, terms = 64, 3
    rng = np.random.default_rng(11)
    dgn = new_block(length)
    dgn.samples(*random_samples(rng, 100))
    stage(dgn, first_bin=-3000, bin_count=3, bin_step=2500, block_count=2, replays=4,
          terms=terms, scale=1, reference=0xFFFF_FFF0)
    assert not dgn.write(eng.JOB_PUSH, 0)
    run = dgn.engine.run
    run_periods(dgn, 2 * terms + 2, length, rng)
    (record,) = peak_records(dgn.records())

    # two groups (four pairs, then two), three captures each, from period 1
    assert len(run.groups) == 2 and len(run.groups[1]) == 2
    assert record.words[1] == 1 + terms
    assert record.words[3] == 2 * terms
    assert run.floor_count == 6 * 64
    assert (run.terms_seen == terms).all()

    # the last group's energies are the sums of three terms, one a capture
    data = chip_values(TAPS_A, TAPS_B, *DATA_STATES, length, length)
    pilot = chip_values(TAPS_A, TAPS_B, *PILOT_STATES, length, length)
    for slot, (bin_index, block) in enumerate(run.groups[1]):
        total = np.zeros(64, dtype=np.int64)
        for period in range(1 + terms, 1 + 2 * terms):
            pair_i, pair_q = dgn.captures[period]
            t = (period - 0xFFFF_FFF0) % 2 ** 32
            request = eng.Request(-3000 + 2500 * bin_index, t, length, block, 0, 20)
            total += eng.term_energy(np.array(eng.replay(pair_i, pair_q, request.address,
                                                         request.rate, request.phase, data,
                                                         pilot)), 1, False)
        assert np.array_equal(run.energy[slot], total)


@pytest.fixture(autouse=True)
def keep_captures(monkeypatch):
    """Lets a test read every complete capture of a block by its period."""
    original = eng.Engine._capture_done

    def capture_done(self, period, pair_i, pair_q, code, events):
        self.kept[period] = (pair_i.copy(), pair_q.copy())
        original(self, period, pair_i, pair_q, code, events)

    original_init = eng.Engine.__init__

    def init(self):
        original_init(self)
        self.kept = {}

    monkeypatch.setattr(eng.Engine, "_capture_done", capture_done)
    monkeypatch.setattr(eng.Engine, "__init__", init)
    monkeypatch.setattr(Dgn, "captures", property(lambda self: self.engine.kept), raising=False)
    monkeypatch.setattr(Dgn, "engine_time", 0, raising=False)


def test_noise_floor_leaves_out_duplicates():
    length = 16
    rng = np.random.default_rng(3)
    dgn = new_block(length)
    dgn.samples(*random_samples(rng, 10))
    stage(dgn, block_count=1, replays=1, terms=1, threshold=0)
    assert not dgn.write(eng.JOB_PUSH, 0)
    dgn.samples(*random_samples(rng, 3 * 64 + LOOK_AHEAD))
    (record,) = peak_records(dgn.records())
    pair_i, pair_q = dgn.captures[1]
    data = chip_values(TAPS_A, TAPS_B, *DATA_STATES, length, length)
    pilot = chip_values(TAPS_A, TAPS_B, *PILOT_STATES, length, length)
    request = eng.Request(0, 1, length, 0, 0, 20)
    energy = eng.term_energy(np.array(eng.replay(pair_i, pair_q, request.address, 0, 0, data,
                                                 pilot)), 0, False)
    assert record.words[2] == int(energy[:32].sum()) // 32
    # every real cell is above threshold 0; the list holds the four largest offsets below 32
    order = sorted(range(32), key=lambda o: (-energy[o], -o))[:4]
    assert record.words[4::2] == [o for o in order]
    assert record.words[5::2] == [int(energy[o]) for o in order]
    assert record.words[0] == 0x10


def detection_job(stop):
    length = 1023
    rng = np.random.default_rng(7)
    dgn = new_block(length)
    # code sample 0 on pair 2 at 0 Hz, so bin 1 holds it with no code Doppler
    signal = satellite(length, code_phase=length - 1.0)
    run_periods(dgn, 1, length, rng, signal)
    stage(dgn, first_bin=-20000, bin_count=3, bin_step=20000, block_count=2, replays=2,
          terms=2, threshold=3_000_000, stop=stop, scale=2, reference=1)
    assert not dgn.write(eng.JOB_PUSH, 0)
    run_periods(dgn, 8, length, rng, signal)
    return dgn, peak_records(dgn.records())


def test_stop_on_detection():
    dgn, (record,) = detection_job(stop=True)
    # groups of two pairs from period 1: bin 0, then bin 1 where the signal is, then bin 2
    assert record.words[0] == 0x10
    assert record.words[1] == 3 and record.words[3] == 4
    assert record.words[4] == 1 << 16 | 2
    assert status(dgn) == 0

    dgn, (record,) = detection_job(stop=False)
    assert record.words[0] == 0x10
    assert record.words[1] == 5 and record.words[3] == 6
    assert record.words[4] == 1 << 16 | 2


def test_cancel_leaves_nothing_behind():
    length = 64
    signal = satellite(length, code_phase=30.0)

    def scenario(cancelled):
        rng = np.random.default_rng(2)
        dgn = new_block(length)
        run_periods(dgn, 1, length, rng, signal, amplitude=4.0)
        if cancelled:
            stage(dgn, block_count=2, replays=2, terms=4, threshold=0)
            assert not dgn.write(eng.JOB_PUSH, 0)
            assert not dgn.write(eng.JOB_PUSH, 0)
            assert status(dgn) == eng.STATUS_BUSY | 1
        run_periods(dgn, 3, length, rng, signal, amplitude=4.0)
        if cancelled:
            assert not dgn.write(eng.JOB_CANCEL, 0)
            assert status(dgn) == 0
        stage(dgn, first_block=0, block_count=2, replays=2, terms=2, threshold=0)
        assert not dgn.write(eng.JOB_PUSH, 0)
        run_periods(dgn, 5, length, rng, signal, amplitude=4.0)
        return dgn, peak_records(dgn.records())

    dgn, cancelled = scenario(True)
    _, fresh = scenario(False)
    assert len(cancelled) == 1 and len(fresh) == 1
    assert cancelled[0].words[0] == 0x12 and fresh[0].words[0] == 0x10
    assert cancelled[0].words[1:] == fresh[0].words[1:]
    assert dgn.read(regs.IRQ_STATUS)[0] & DONE


def test_cancel_writes_no_record():
    length = 64
    rng = np.random.default_rng(4)
    dgn = new_block(length)
    stage(dgn, block_count=1, replays=1, terms=3, threshold=0)
    assert not dgn.write(eng.JOB_PUSH, 0)
    run_periods(dgn, 2, length, rng)
    assert not dgn.write(eng.JOB_CANCEL, 0)
    run_periods(dgn, 6, length, rng)
    assert not dgn.records()
    assert not dgn.read(regs.IRQ_STATUS)[0] & DONE


def test_queue_of_fifteen_and_numbering():
    length = 16
    rng = np.random.default_rng(9)
    dgn = new_block(length)
    stage(dgn, replays=1, terms=1)
    assert not dgn.write(eng.JOB_PUSH, 0)
    for level in range(1, 16):
        stage(dgn, first_bin=level, replays=1, terms=1)
        assert not dgn.write(eng.JOB_PUSH, 0)
        assert status(dgn) == eng.STATUS_BUSY | level
    assert dgn.write(eng.JOB_PUSH, 0)
    assert status(dgn) == eng.STATUS_BUSY | 15
    run_periods(dgn, 40, length, rng)
    found = peak_records(dgn.records())
    # numbers 0 to 15; a refused push takes none
    assert [r.words[0] & 0xF for r in found] == [n & 0xF for n in range(16)]
    # each job starts while the previous one ends, so jobs are two periods apart
    assert [r.words[1] for r in found] == [1 + 2 * n for n in range(16)]
    assert status(dgn) == 0


def test_registers():
    assert Dgn(engine=True).read(regs.CAPABILITY) == (0x0003_0210, False)
    assert Dgn(engine=False).read(regs.CAPABILITY) == (0x0000_0210, False)
    with pytest.raises(NotBuiltError):
        Dgn(engine=False).read(eng.JOB_STATUS)
    dgn = Dgn(engine=True)
    for address, mask in eng.STAGING.items():
        assert dgn.read(address) == (0, False)
        assert not dgn.write(address, 0xFFFF_FFFF)
        assert dgn.read(address) == (mask, False)
    assert not dgn.write(eng.CAPTURE_THRESHOLD, 0xFFFF_FFFF)
    assert dgn.read(eng.CAPTURE_THRESHOLD) == (0x1F, False)
    for address in (eng.JOB_PUSH, eng.JOB_CANCEL, 0x228, 0x22C, 0x23C, 0x2FC):
        assert dgn.read(address) == (0, True)
    for address in (eng.JOB_STATUS, 0x228, 0x2FC):
        assert dgn.write(address, 1)
    assert dgn.write(eng.JOB_PUSH, 1, strobe=0x7)
    assert status(dgn) == 0
    # fallback 2 is legal once aided reacquisition is built
    assert not dgn.write(regs.channel_address(0, regs.PULLIN_CONFIG), 2 << 16)
    assert dgn.read(regs.channel_address(0, regs.PULLIN_CONFIG)) == (2 << 16, False)


def test_equal_energies_keep_the_earlier_cell():
    length = 32
    dgn = new_block(length)
    dgn.samples([1] * 8, [1] * 8)
    # three bins a few hertz apart see the same carrier states, so their cells tie
    stage(dgn, first_bin=0, bin_count=3, bin_step=1, replays=3, terms=1, threshold=0,
          reference=1)
    assert not dgn.write(eng.JOB_PUSH, 0)
    rng = np.random.default_rng(6)
    run_periods(dgn, 3, length, rng)
    (record,) = peak_records(dgn.records())
    energies = record.words[5::2]
    best = record.words[4] & 0xFFFF
    assert energies[:3] == [energies[0]] * 3
    assert [w >> 16 for w in record.words[4:10:2]] == [0, 1, 2]
    assert [w & 0xFFFF for w in record.words[4:10:2]] == [best] * 3


def test_code_write_during_a_job_is_undefined():
    dgn = new_block(64)
    stage(dgn, replays=1, terms=4)
    assert not dgn.write(eng.JOB_PUSH, 0)
    assert not dgn.write(regs.DATA_TAPS, 0x1FFF_1FFF)
    with pytest.raises(eng.ModelError):
        run_periods(dgn, 3, 64, np.random.default_rng(1))

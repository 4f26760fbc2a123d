import numpy as np
import pytest

from dgnmodel import Dgn, regs
from dgnmodel import signal as sg
from dgnmodel.regs import make_config, make_pullin_config, make_sync_config

from scenario import by_type, channel_read, channel_write, signed

SAMPLE_RATE = 40.92e6
CHANNEL = 2
LOOK_AHEAD = 4


def rate_hz(rate):
    return signed(rate & regs.MASK32) * SAMPLE_RATE / 2 ** 32


def gains(samples_per_period, fll_gain=0.2, costas_bandwidth=25.0, tp=1):
    """Pull-in and tracking gains for a period of the given length."""
    period = samples_per_period / SAMPLE_RATE
    scale = 2 ** 40 / SAMPLE_RATE
    costas_w0 = costas_bandwidth / 0.53
    pll_w0 = 20.0 / 0.53
    return {
        # the FLL corrects this share of the measured frequency error per period
        regs.FLL_COEF: int(fll_gain * 2 ** 41 / samples_per_period),
        regs.PULLIN_COEF0: int(1.414 * costas_w0 * scale),
        regs.PULLIN_COEF1: int(costas_w0 ** 2 * period * scale),
        regs.CARRIER_COEF0: int(1.414 * pll_w0 * scale),
        regs.CARRIER_COEF1: int(pll_w0 ** 2 * period * tp * scale),
        regs.CODE_COEF0: int(4 * 2.0 * 2 ** 47 / SAMPLE_RATE),
    }


class Run:
    """A channel on one model signal, fed a period at a time."""

    def __init__(self, signal, doppler_error, config, pullin, sync=make_sync_config(),
                 threshold=0, level=None, seed=1, loop_gains=None):
        self.dgn = Dgn()
        self.signal = signal
        self.level = level or {"cn0": 55.0}
        self.seed = seed
        self.next_sample = 0
        self.period_samples = 4 * signal.length
        for address, data in sg.global_writes(signal):
            assert not self.dgn.write(address, data)
        start = sg.handoff(signal, 100, doppler_error=doppler_error)
        for address, data in start.writes(CHANNEL):
            assert not self.dgn.write(address, data)
        writes = dict(loop_gains or gains(self.period_samples))
        writes.update({regs.PULLIN_CONFIG: pullin, regs.SYNC_CONFIG: sync,
                       regs.SYNC_THRESHOLD: threshold, regs.CONFIG: config})
        for offset, value in writes.items():
            assert not channel_write(self.dgn, CHANNEL, offset, value & regs.MASK32)
        assert not channel_write(self.dgn, CHANNEL, regs.COMMAND, regs.COMMAND_HANDOFF)
        self.start = start

    def periods(self, count):
        for _ in range(count):
            i, q = sg.generate(self.period_samples, [self.signal], start=self.next_sample,
                               seed=self.seed + self.next_sample, **self.level)
            self.dgn.samples(i, q)
            self.next_sample += self.period_samples
        self.dgn.flush()

    @property
    def lane(self):
        return self.dgn.channels[CHANNEL].lane

    def frequency_error(self):
        return rate_hz(self.lane.carrier_rate) - self.signal.doppler

    def state(self):
        return channel_read(self.dgn, CHANNEL, regs.CHANNEL_STATUS)[0]


def l5_signal():
    return sg.Signal((0x1FFF, 0x0F3D), (0x1FFF, 0x05A1), doppler=1830.0, code_phase=4321.25,
                     data_index=3, pilot_index=11, symbols=[1, -1, -1, 1, -1])


@pytest.mark.parametrize("offset_hz", [250.0, 260.0, -250.0])
def test_l5_pull_in_converges(offset_hz):
    fll, costas = 50, 150
    config = make_config(tp=1, start_pullin=True, loop=True, records=False,
                         carrier_aided=True)
    run = Run(l5_signal(), offset_hz, config, make_pullin_config(fll, costas))
    run.periods(1)
    assert run.state() & 7 == regs.PULLIN
    assert abs(run.frequency_error() - offset_hz) < 1.0

    # the FLL pulls the offset in, with its gain lowered after 20 periods
    errors = []
    for period in range(fll):
        if period == 20:
            channel_write(run.dgn, CHANNEL, regs.FLL_COEF, int(0.06 * 2 ** 41 / 40920))
        run.periods(1)
        errors.append(run.frequency_error())
    assert abs(errors[5]) < abs(offset_hz) / 2
    assert abs(np.mean(errors[-10:])) < 10.0

    # the Costas loop settles on the true frequency
    errors = []
    for _ in range(costas - 1):
        run.periods(1)
        errors.append(run.frequency_error())
    assert run.state() & 7 == regs.PULLIN
    assert abs(np.mean(errors[-50:])) < 0.5
    assert max(abs(e) for e in errors[-50:]) < 3.0
    run.periods(1)
    assert run.state() & 7 == regs.NH_SYNC

    # every pull-in job wrote rates, and the code stayed within a tenth of a chip
    # the lane's state is that of the first sample still held in the look-ahead
    true_chips = run.signal.code_phase(run.next_sample - LOOK_AHEAD)
    lane = run.lane
    replica = (lane.chip + lane.fraction / 2 ** 32) % run.signal.length
    error = (true_chips - replica + run.signal.length / 2) % run.signal.length - \
        run.signal.length / 2
    assert abs(error) < 0.1


def short_signal(symbols):
    return sg.Signal((0x1FFF, 0x0ACE), (0x1FFF, 0x1234), length=1023, short_cycle=1024,
                     doppler=-97350.0, code_phase=500.5, data_index=7, pilot_index=16,
                     carrier_phase=0.37, symbols=symbols)


def test_pull_in_sync_and_track_on_a_short_code():
    rng = np.random.default_rng(4)
    symbols = rng.choice([-1, 1], 64)
    signal = short_signal(symbols)
    config = make_config(tp=10, start_pullin=True, loop=True, records=True,
                         carrier_aided=True, symbols=True)
    fll, costas, windows = 30, 150, 3
    # a short period needs a wide Costas loop to settle within the pull-in
    run = Run(signal, 100.0, config, make_pullin_config(fll, costas, tries=2),
              sync=make_sync_config(windows=windows, margin=32, shift=4),
              level={"amplitude": 2.5, "noise_sigma": 0.0},
              loop_gains=gains(4 * 1023, costas_bandwidth=100.0, tp=10))
    run.periods(fll + costas + 1)
    assert run.state() & 7 == regs.NH_SYNC
    assert abs(run.frequency_error()) < 5.0

    # the pilot decides after (W + 1) 20 periods and its index is taken one later
    run.periods((windows + 1) * 20 + 4)
    status = run.state()
    assert status & 7 == regs.TRACK
    assert status >> 12 & 3 == 3

    run.periods(200)
    records = run.dgn.records()
    mine = [r for r in records if r.source == CHANNEL]
    states = [r.words[0] & 7 for r in by_type(mine, regs.RECORD_STATUS)]
    assert states == [regs.ARMED, regs.PULLIN, regs.NH_SYNC, regs.TRACK]
    generation = by_type(mine, regs.RECORD_STATUS)[0].words[0] >> 4 & 0xF

    period_samples = 4 * signal.length

    def signal_period(word):
        epoch = (word >> 16) * period_samples + (word & 0xFFFF)
        return int(np.floor(signal.code_phase(epoch - period_samples // 2) / signal.length))

    correlation = by_type(mine, regs.RECORD_CORRELATION)
    assert len(correlation) >= 15
    for record in correlation[-10:]:
        period = signal_period(record.words[0])
        assert record.words[1] >> 16 & 0x1F == (period + signal.data_index) % 10
        assert record.words[1] >> 24 & 0x1F == (period + signal.pilot_index) % 20
        assert record.words[1] >> 8 & 0xF == generation
        ppi, ppq = signed(record.words[4]), signed(record.words[5])
        assert ppi > 0 and abs(ppq) < ppi / 4

    # a soft symbol record has no position, so take the epoch's from a correlation record
    soft = by_type(mine, regs.RECORD_SYMBOL)
    assert len(soft) >= 15
    assert [r.words[0] & 0xFFFF for r in soft] == list(range(len(soft)))
    position = correlation[-1].words[0] & 0xFFFF
    for record in soft:
        period = signal_period(record.words[0] & 0xFFFF_0000 | position)
        assert (period + signal.data_index) % 10 == 9
        symbol = symbols[((period + signal.data_index) // 10) % len(symbols)]
        assert np.sign(signed(record.words[1])) == symbol

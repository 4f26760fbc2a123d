import numpy as np

from dgnmodel import Dgn, regs
from dgnmodel import signal as sg
from dgnmodel.regs import make_config

from scenario import by_type, channel_write, signed

LENGTH = 1023


def make_signal(**kwargs):
    options = dict(data_states=(0x1FFF, 0x0ACE), pilot_states=(0x1FFF, 0x1234), length=LENGTH,
                   short_cycle=LENGTH + 1, code_phase=321.7, doppler=1200.0, data_index=4,
                   pilot_index=13)
    options.update(kwargs)
    return sg.Signal(**options)


def test_quantization_and_range():
    assert list(sg.quantize(np.array([-9.0, -8.4, -0.5, 0.49, 6.5, 7.6]))) == [-8, -8, 0, 0, 7, 7]
    i, q = sg.generate(5000, [make_signal()], amplitude=20.0, noise_sigma=0.0)
    assert i.min() == -8 and i.max() == 7 and q.min() == -8 and q.max() == 7


def test_cw_tone_frequency():
    i, q = sg.generate(40920, cw=[(250e3, 4.0, 0.0)], noise_sigma=0.0)
    spectrum = np.abs(np.fft.fft(i + 1j * q))
    assert np.argmax(spectrum) == 250


def test_noise_level_and_seed():
    a = sg.generate(20000, noise_sigma=2.0, seed=9)
    b = sg.generate(20000, noise_sigma=2.0, seed=9)
    assert all(np.array_equal(x, y) for x, y in zip(a, b))
    assert 1.8 < np.std(a[0]) < 2.2


def test_code_doppler_is_carrier_over_115():
    signal = make_signal(doppler=11500.0)
    chips_per_second = (signal.code_phase(40920) - signal.code_phase(0)) * 1000
    assert abs(chips_per_second - (10.23e6 + 100.0)) < 1e-3
    assert sg.code_rate_word(0.0) == 0x4000_0000


def test_doppler_rate_moves_the_carrier():
    signal = make_signal(doppler=0.0, doppler_rate=100.0)
    assert abs(signal.doppler_at(40920 * 1000) - 100.0) < 1e-9
    assert abs(signal.carrier_phase(40920 * 1000) - 50.0) < 1e-6


def test_handoff_aligns_code_and_secondary():
    signal = make_signal(symbols=[1, -1, 1, 1, -1])
    handoff = sg.handoff(signal, 3000)
    phase = signal.code_phase(handoff.arm_sample)
    assert 0 <= phase % LENGTH < 1
    assert handoff.data_index == (int(phase // LENGTH) + 4) % 10

    dgn = Dgn()
    for address, data in sg.global_writes(signal):
        assert not dgn.write(address, data)
    for address, data in handoff.writes(2):
        assert not dgn.write(address, data)
    assert not channel_write(dgn, 2, regs.CONFIG, make_config(spacing=8, tp=1))
    assert not channel_write(dgn, 2, regs.COMMAND, regs.COMMAND_HANDOFF)
    i, q = sg.generate(4 * LENGTH * 25, [signal], amplitude=3.0, noise_sigma=0.5, seed=2)
    dgn.samples(i, q)
    correlation = by_type(dgn.records(), regs.RECORD_CORRELATION)
    assert len(correlation) >= 20
    symbols = []
    for record in correlation:
        s = [signed(w) for w in record.words[2:]]
        pilot = abs(complex(s[2], s[3]))
        assert pilot > 0.9 * 3 * 4092 * np.sqrt(5)
        assert abs(abs(complex(s[0], s[1])) - abs(complex(s[4], s[5]))) < 0.03 * pilot
        # data and pilot stay a quarter cycle apart after the pilot rotation
        offset = np.angle(complex(s[8], s[9]) / complex(s[2], s[3])) % np.pi
        assert min(offset, np.pi - offset) < 0.2
        symbols.append(np.sign(s[8] * s[2] + s[9] * s[3]))
    changes = [k for k in range(1, len(symbols)) if symbols[k] != symbols[k - 1]]
    assert changes and all((record_index - changes[0]) % 10 == 0 for record_index in changes)


def test_closed_loops_pull_in_small_errors():
    signal = make_signal(doppler=-2500.0, doppler_rate=30.0)
    handoff = sg.handoff(signal, 3000, code_error=0.15, doppler_error=40.0)
    dgn = Dgn()
    for address, data in sg.global_writes(signal):
        dgn.write(address, data)
    for address, data in handoff.writes(9):
        dgn.write(address, data)
    # gains for 0.1 ms periods: about 5 % of the phase and 1.5 % of the code error per update
    for offset, value in ((regs.CARRIER_COEF0, 0x00CD_0000), (regs.CARRIER_COEF1, 0x0002_9000),
                          (regs.CODE_COEF0, 0x2000_0000)):
        channel_write(dgn, 9, offset, value)
    channel_write(dgn, 9, regs.STATUS_INTERVAL, 1)
    channel_write(dgn, 9, regs.CONFIG, make_config(tp=1, loop=True, carrier_aided=True))
    channel_write(dgn, 9, regs.COMMAND, regs.COMMAND_HANDOFF)
    periods = 240
    i, q = sg.generate(4 * LENGTH * periods, [signal], cn0=65.0, noise_sigma=2.0, seed=4)
    dgn.samples(i, q)
    records = dgn.records()
    status = [r for r in by_type(records, regs.RECORD_STATUS) if r.words[0] & 7 == 4][-100:]
    hz = 40.92e6 / 2 ** 32
    carrier_error = [signed(r.words[1]) * hz - signal.doppler_at((r.words[0] >> 16) * 4092)
                     for r in status]
    code_error = [(r.words[2] - sg.code_rate_word(signal.doppler_at((r.words[0] >> 16) * 4092)))
                  * hz for r in status]
    assert abs(np.mean(carrier_error)) < 5.0
    assert abs(np.mean(code_error)) < 5.0
    angles = [np.angle(complex(signed(r.words[4]), signed(r.words[5])), deg=True)
              for r in by_type(records, regs.RECORD_CORRELATION)[-100:]]
    # the wipe-off table sits 22.5 degrees ahead of the phase it is chosen by
    assert abs(np.mean(angles) - 22.5) < 20.0

"""Interval sums for a closed loop.

Both sources keep a channel's numerically controlled oscillators and apply
new rates the way the block does: rates written after the epoch that ends an
interval become active at the following epoch, so the first period of the
next interval still runs on the old rates.

SampleSource runs the reference model's lane on quantized samples of a
dgnmodel.signal.Signal.  CorrelatorSource gives the sums of an ideal
correlator (Gaussian noise, no quantization) from the signal's carrier and
code errors, which is fast enough for Monte Carlo runs on the full L5 code.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from dgnmodel.lane import CodeSetup, Lane  # noqa: E402
from dgnmodel.signal import (CARRIER_PER_CHIP, CHIP_RATE, SAMPLE_RATE,  # noqa: E402
                             generate)

TWO32 = float(1 << 32)
SUMS = 12


def s32(value):
    value = int(value) & 0xFFFF_FFFF
    return value - (1 << 32) if value >> 31 else value


class Interval:
    """Coherent sums of one job and the truth behind them."""

    def __init__(self, sums, half_sums=(0, 0, 0, 0), phase_error=0.0, code_error=0.0):
        self.sums = [s32(v) for v in sums]
        self.half_sums = [s32(v) for v in half_sums]
        self.phase_error = phase_error
        self.code_error = code_error


class _Block:
    def __init__(self, i, q):
        self.i = i
        self.q = q
        self.position = np.zeros(len(i), dtype=np.int64)
        self.period = np.zeros(len(i), dtype=np.int64)
        self.tic_index = np.zeros(0, dtype=np.int64)


class _Collector:
    def __init__(self):
        self.dumps = []

    def epoch(self, lane, k, dump):
        self.dumps.append(dump)

    def tic(self, lane, k, fields):
        pass


class SampleSource:
    """The model's lane on generated samples of one signal."""

    def __init__(self, signal, handoff, cn0, spacing=16, seed=1):
        self.signal = signal
        self.cn0 = cn0
        self.seed = seed
        code = CodeSetup(
            data_taps=signal.data_taps[0] | signal.data_taps[1] << 16,
            pilot_taps=signal.pilot_taps[0] | signal.pilot_taps[1] << 16,
            length=signal.length, short_cycle=signal.short_cycle,
            sec_data=signal.data_secondary[0], sec_data_length=signal.data_secondary[1],
            sec_pilot=signal.pilot_secondary[0], sec_pilot_length=signal.pilot_secondary[1])
        self.code = code
        self.lane = Lane(code, spacing, 0, handoff.carrier_rate, handoff.code_rate,
                         handoff.code_phase,
                         handoff.data_states[0] | handoff.data_states[1] << 16,
                         handoff.pilot_states[0] | handoff.pilot_states[1] << 16,
                         handoff.data_index, handoff.pilot_index)
        self.sample = handoff.arm_sample
        self.chunk = 0

    def set_pending(self, carrier_rate, code_rate):
        self.lane.set_pending(carrier_rate, code_rate)

    def _samples_to(self, chip):
        lane = self.lane
        need = (chip - lane.chip) * (1 << 32) - lane.fraction
        return -(-need // lane.code_rate)

    def _run(self, count):
        i, q = generate(count, [self.signal], start=self.sample, cn0=self.cn0,
                        seed=self.seed * 100003 + self.chunk)
        self.chunk += 1
        collector = _Collector()
        self.lane.run(_Block(i, q), 0, count, collector)
        self.sample += count
        return collector.dumps

    def period(self, half=False):
        """Runs one code period; returns (first half sums or None, dump)."""
        first = None
        if half:
            middle = self.code.length // 2
            if self.lane.chip < middle:
                self._run(self._samples_to(middle))
                first = list(self.lane.sums)
                self.lane.sums = [0] * SUMS
        dumps = self._run(self._samples_to(self.code.length))
        assert len(dumps) == 1
        return first, dumps[0]

    def pullin(self):
        """One pull-in period: full sums (first half plus second) and the first half."""
        first, dump = self.period(half=True)
        full = [a + b for a, b in zip(first, dump.sums)]
        half = [first[2], first[3], first[8], first[9]]
        interval = Interval(full, half)
        interval.pilot_chip = dump.pilot_chip
        return interval

    def track(self, periods, sign=1):
        """One interval of coherent sums with the secondary chips wiped.

        sign is -1 for a channel found inverted, whose sums are negated.
        """
        data_periods = min(periods, 10)
        sums = [0] * SUMS
        for index in range(periods):
            _, dump = self.period()
            for k in range(6):
                sums[k] += dump.sums[k] * dump.pilot_chip
            if index >= periods - data_periods:
                for k in range(6, 12):
                    sums[k] += dump.sums[k] * dump.data_chip
        return Interval([sign * v for v in sums])


class CorrelatorSource:
    """Ideal correlator sums of one signal, one code period at a time.

    The carrier and code errors are those between the signal and the
    oscillators as driven by the rates the loop wrote.  cn0 is the total
    carrier to noise density of both components in dB-Hz.
    """

    def __init__(self, cn0, doppler, carrier_rate, code_rate, code_error=0.0,
                 phase_error=0.0, length=10230, spacing=16, seed=1, doppler_rate=0.0,
                 noise_sigma=2.0 * math.sqrt(5.0)):
        self.length = length
        self.spacing = spacing / 16.0
        self.doppler = doppler
        self.doppler_rate = doppler_rate
        self.rng = np.random.default_rng(seed)
        self.sigma = noise_sigma
        self.amplitude = noise_sigma * math.sqrt(10 ** (cn0 / 10.0) / SAMPLE_RATE)
        self.carrier_rate = float(carrier_rate)
        self.code_rate = float(code_rate)
        self.pending = (self.carrier_rate, self.code_rate)
        self.time = 0.0
        self.carrier_phase = -phase_error
        self.code_phase = -code_error
        self.symbol = 1
        half = self.spacing / 2
        rho = [1.0, 1.0 - half, max(0.0, 1.0 - self.spacing)]
        covariance = np.array([[rho[0], rho[1], rho[2]],
                               [rho[1], rho[0], rho[1]],
                               [rho[2], rho[1], rho[0]]])
        self.noise_factor = np.linalg.cholesky(covariance)

    def set_pending(self, carrier_rate, code_rate):
        self.pending = (float(carrier_rate), float(code_rate))

    def signal_carrier(self, t):
        seconds = t / SAMPLE_RATE
        return self.doppler * seconds + 0.5 * self.doppler_rate * seconds * seconds

    def signal_code(self, t):
        return CHIP_RATE * t / SAMPLE_RATE + self.signal_carrier(t) / CARRIER_PER_CHIP

    @staticmethod
    def triangle(x):
        return max(0.0, 1.0 - abs(x))

    def _period(self):
        """Noise-free complex E, P, L of one period and its truth errors."""
        duration = self.length * TWO32 / self.code_rate
        middle = self.time + duration / 2
        nco_carrier = self.carrier_phase + self.carrier_rate / TWO32 * duration / 2
        nco_code = self.code_phase + self.code_rate / TWO32 * duration / 2
        phase_error = self.signal_carrier(middle) - nco_carrier
        code_error = self.signal_code(middle) - nco_code
        code_error -= self.length * math.floor(code_error / self.length + 0.5)
        step = (self.signal_carrier(middle + 0.5) - self.signal_carrier(middle - 0.5)
                - self.carrier_rate / TWO32)
        x = math.pi * step * duration
        gain = 1.0 if abs(x) < 1e-12 else math.sin(x) / x
        rotation = complex(math.cos(2 * math.pi * phase_error),
                           math.sin(2 * math.pi * phase_error))
        half = self.spacing / 2
        scale = self.amplitude * duration * gain
        values = [scale * self.triangle(code_error - half) * rotation,
                  scale * self.triangle(code_error) * rotation,
                  scale * self.triangle(code_error + half) * rotation]
        self.time += duration
        self.carrier_phase += self.carrier_rate / TWO32 * duration
        self.code_phase += self.code_rate / TWO32 * duration
        self.carrier_rate, self.code_rate = self.pending
        return values, duration, phase_error, code_error

    def _noise(self, samples):
        deviates = self.rng.standard_normal((2, 3))
        return (self.noise_factor @ deviates.T).T * self.sigma * math.sqrt(samples)

    def track(self, periods):
        data_periods = min(periods, 10)
        pilot = [0j, 0j, 0j]
        data = [0j, 0j, 0j]
        pilot_samples = 0.0
        data_samples = 0.0
        phase_errors = []
        code_errors = []
        for index in range(periods):
            values, duration, phase_error, code_error = self._period()
            pilot = [a + b for a, b in zip(pilot, values)]
            pilot_samples += duration
            if index >= periods - data_periods:
                data = [a + self.symbol * b for a, b in zip(data, values)]
                data_samples += duration
            phase_errors.append(phase_error)
            code_errors.append(code_error)
        self.symbol = 1 if self.rng.random() < 0.5 else -1
        pilot_noise = self._noise(pilot_samples)
        data_noise = self._noise(data_samples)
        sums = []
        for values, noise in ((pilot, pilot_noise), (data, data_noise)):
            for k in range(3):
                sums.append(round(values[k].real + noise[0][k]))
                sums.append(round(values[k].imag + noise[1][k]))
        reference = phase_errors[0]
        unwrapped = [reference + ((p - reference + 0.5) % 1.0 - 0.5) for p in phase_errors]
        return Interval(sums, phase_error=sum(unwrapped) / periods,
                        code_error=sum(code_errors) / periods)


__all__ = ["CorrelatorSource", "Interval", "SampleSource"]

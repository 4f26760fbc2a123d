import numpy as np

from . import regs
from .code import (L5_FIRST_TAPS, L5_LENGTH, L5_SECOND_TAPS, L5_SHORT_CYCLE, NH10, NH20,
                   chip_values, secondary_values)

SAMPLE_RATE = 40.92e6
CHIP_RATE = 10.23e6
CARRIER_PER_CHIP = 115
TWO32 = float(1 << 32)


class Signal:
    """Data (in-phase) and pilot (quadrature) components of one satellite.

    The code phase is counted in chips from chip 0 of a period whose data
    and pilot secondary indices are data_index and pilot_index.  Sample n
    of the signal is at time n / SAMPLE_RATE.
    """

    def __init__(self, data_states, pilot_states, length=L5_LENGTH,
                 short_cycle=L5_SHORT_CYCLE, data_taps=(L5_FIRST_TAPS, L5_SECOND_TAPS),
                 pilot_taps=(L5_FIRST_TAPS, L5_SECOND_TAPS), data_secondary=NH10,
                 pilot_secondary=NH20, data_index=0, pilot_index=0, code_phase=0.0,
                 doppler=0.0, doppler_rate=0.0, carrier_phase=0.0, symbols=None):
        self.length = length
        self.short_cycle = short_cycle
        self.data_taps = data_taps
        self.pilot_taps = pilot_taps
        self.data_states = data_states
        self.pilot_states = pilot_states
        self.data_secondary = data_secondary
        self.pilot_secondary = pilot_secondary
        self.data_index = data_index
        self.pilot_index = pilot_index
        self.code_phase0 = code_phase
        self.doppler = doppler
        self.doppler_rate = doppler_rate
        self.carrier_phase0 = carrier_phase
        self.symbols = np.ones(1, dtype=np.int64) if symbols is None else np.asarray(symbols)
        self.data_code = chip_values(*data_taps, *data_states, length, short_cycle)
        self.pilot_code = chip_values(*pilot_taps, *pilot_states, length, short_cycle)
        self.data_nh = secondary_values(*data_secondary)
        self.pilot_nh = secondary_values(*pilot_secondary)

    # truth

    def code_phase(self, n):
        t = np.asarray(n, dtype=np.float64) / SAMPLE_RATE
        doppler_cycles = self.doppler * t + 0.5 * self.doppler_rate * t * t
        return self.code_phase0 + CHIP_RATE * t + doppler_cycles / CARRIER_PER_CHIP

    def carrier_phase(self, n):
        t = np.asarray(n, dtype=np.float64) / SAMPLE_RATE
        return self.carrier_phase0 + self.doppler * t + 0.5 * self.doppler_rate * t * t

    def doppler_at(self, n):
        return self.doppler + self.doppler_rate * n / SAMPLE_RATE

    def components(self, n):
        """Complex baseband of unit amplitude per component, before noise."""
        phase = self.code_phase(n)
        total_chip = np.floor(phase).astype(np.int64)
        period = np.floor_divide(total_chip, self.length)
        chip = total_chip - period * self.length
        data_period = period + self.data_index
        data_nh = self.data_nh[data_period % len(self.data_nh)]
        symbol = self.symbols[np.floor_divide(data_period, len(self.data_nh))
                              % len(self.symbols)]
        pilot_nh = self.pilot_nh[(period + self.pilot_index) % len(self.pilot_nh)]
        data = symbol * data_nh * self.data_code[chip]
        pilot = pilot_nh * self.pilot_code[chip]
        rotation = np.exp(2j * np.pi * self.carrier_phase(n))
        return (data + 1j * pilot) * rotation


def quantize(x):
    """4-bit two's complement, rounding to nearest."""
    return np.clip(np.floor(x + 0.5), -8, 7).astype(np.int64)


def generate(count, signals=(), start=0, cn0=None, amplitude=None, noise_sigma=2.0,
             cw=(), pulses=(), seed=0):
    """I and Q samples start to start+count-1 at 40.92 Msps.

    Each signal gets a per-component amplitude from cn0 (dB-Hz against the
    noise, sigma per component in LSB) or the given amplitude.  cw holds
    (frequency in Hz, amplitude, phase in cycles) tones, pulses holds (first
    sample, length, amplitude) bursts of constant complex value.  With
    noise_sigma 0 there is no noise.
    """
    n = np.arange(start, start + count, dtype=np.int64)
    x = np.zeros(count, dtype=np.complex128)
    cn0_list = cn0 if isinstance(cn0, (list, tuple)) else [cn0] * len(signals)
    amp_list = amplitude if isinstance(amplitude, (list, tuple)) else [amplitude] * len(signals)
    for signal, level, amp in zip(signals, cn0_list, amp_list):
        if amp is None:
            power = 10 ** (level / 10) * 2 * noise_sigma ** 2 / SAMPLE_RATE
            amp = np.sqrt(power / 2)
        x += amp * signal.components(n)
    for frequency, amp, phase in cw:
        x += amp * np.exp(2j * np.pi * (frequency * n / SAMPLE_RATE + phase))
    for first, length, amp in pulses:
        inside = (n >= first) & (n < first + length)
        x[inside] += amp * (1 + 1j)
    if noise_sigma:
        rng = np.random.default_rng(seed)
        x += noise_sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return quantize(x.real), quantize(x.imag)


def global_writes(signal):
    """(address, data) writes of the code registers for a signal."""
    return [
        (regs.DATA_TAPS, signal.data_taps[0] | signal.data_taps[1] << 16),
        (regs.PILOT_TAPS, signal.pilot_taps[0] | signal.pilot_taps[1] << 16),
        (regs.CODE_LENGTH, signal.length | signal.short_cycle << 16),
        (regs.SEC_DATA, signal.data_secondary[0] | signal.data_secondary[1] << 24),
        (regs.SEC_PILOT, signal.pilot_secondary[0] | signal.pilot_secondary[1] << 24),
    ]


class Handoff:
    """Start values that align a channel with a signal."""

    def __init__(self, arm_sample, position, period, carrier_rate, code_rate, code_phase,
                 data_index, pilot_index, data_states, pilot_states):
        self.arm_sample = arm_sample
        self.position = position
        self.period = period
        self.carrier_rate = carrier_rate
        self.code_rate = code_rate
        self.code_phase = code_phase
        self.data_index = data_index
        self.pilot_index = pilot_index
        self.data_states = data_states
        self.pilot_states = pilot_states

    @property
    def arm_time(self):
        return (self.period & 0xFFFF) << 16 | self.position

    def writes(self, channel):
        """(address, data) writes of the channel's start registers."""
        def pair(states):
            return states[0] | states[1] << 16

        address = regs.channel_address
        return [
            (address(channel, regs.ARM_TIME), self.arm_time),
            (address(channel, regs.INIT_CARRIER_RATE), self.carrier_rate & regs.MASK32),
            (address(channel, regs.INIT_CODE_RATE), self.code_rate),
            (address(channel, regs.INIT_CODE_PHASE), self.code_phase),
            (address(channel, regs.INIT_DATA_STATES), pair(self.data_states)),
            (address(channel, regs.INIT_PILOT_STATES), pair(self.pilot_states)),
            (address(channel, regs.INIT_SECONDARY), self.data_index | self.pilot_index << 8),
        ]


def carrier_rate_word(doppler):
    return int(round(doppler / SAMPLE_RATE * TWO32))


def code_rate_word(doppler):
    return int(round((CHIP_RATE + doppler / CARRIER_PER_CHIP) / SAMPLE_RATE * TWO32))


def handoff(signal, earliest, block_offset=0, code_error=0.0, doppler_error=0.0):
    """Handoff values for the first code epoch at or after signal sample earliest.

    block_offset is the block's processed-sample count at signal sample 0,
    and the block's code length must have been the signal's since its core
    reset.  code_error (chips) and doppler_error (Hz) offset the start.
    """
    n = int(earliest)
    length = signal.length
    while True:
        phase = float(signal.code_phase(n)) - code_error
        if phase - np.floor(phase / length) * length < 1.0:
            break
        n += 1
    period = int(np.floor(phase / length))
    fraction = phase - np.floor(phase)
    doppler = signal.doppler_at(n) + doppler_error
    count = n + block_offset
    samples_per_period = 4 * length
    return Handoff(
        arm_sample=n,
        position=count % samples_per_period,
        period=count // samples_per_period,
        carrier_rate=carrier_rate_word(doppler),
        code_rate=code_rate_word(doppler),
        code_phase=min(int(round(fraction * TWO32)), (1 << 32) - 1),
        data_index=(period + signal.data_index) % len(signal.data_nh),
        pilot_index=(period + signal.pilot_index) % len(signal.pilot_nh),
        data_states=signal.data_states,
        pilot_states=signal.pilot_states,
    )

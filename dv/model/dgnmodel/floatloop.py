"""Loop processor in float64, for judging the fixed-point loops.

Angles are kept in the fixed-point units (2^-24 cycles for carrier errors,
2^-16 for the code error) and rates in 2^-32 cycles or chips per sample, so
the register coefficients apply unchanged. Nothing is shifted, rounded or
clamped.
"""
import math

from .loop import (CODE_PER_CARRIER, DLI, DLQ, DEI, DEQ, DPI, DPQ, HALF_CYCLE, PEI, PEQ, PLI,
                   PLQ, PPI, PPQ)
from .regs import TRACK_CODE_ONLY, TRACK_DUAL_CUSUM

ANGLE_SCALE = 2.0 ** 24
CODE_SCALE = 2.0 ** 16
RATE_SCALE = 2.0 ** 32
SAMPLE_RATE = 40.92e6
AID_RATIO = CODE_PER_CARRIER / RATE_SCALE


def atan2(y, x):
    """Four-quadrant angle in 2^-24 cycles."""
    return math.atan2(y, x) / (2 * math.pi) * ANGLE_SCALE


def wrap(angle):
    return (angle + HALF_CYCLE) % (2 * HALF_CYCLE) - HALF_CYCLE


def fold(i, q):
    return (i, q) if i >= 0 else (-i, -q)


def carrier_discriminator(sums):
    return atan2(sums[PPQ], sums[PPI])


def code_discriminator(sums):
    num = ((sums[PEI] - sums[PLI]) * sums[PPI] + (sums[PEQ] - sums[PLQ]) * sums[PPQ]
           + (sums[DEI] - sums[DLI]) * sums[DPI] + (sums[DEQ] - sums[DLQ]) * sums[DPQ])
    den = sums[PPI] ** 2 + sums[PPQ] ** 2 + sums[DPI] ** 2 + sums[DPQ] ** 2
    return num / den * CODE_SCALE if den else 0.0


def fll_discriminator(first, second):
    pi1, pq1, di1, dq1 = first
    pi2, pq2, di2, dq2 = second
    cross = (pi1 * pq2 - pi2 * pq1) + (di1 * dq2 - di2 * dq1)
    dot = (pi1 * pi2 + pq1 * pq2) + (di1 * di2 + dq1 * dq2)
    return atan2(cross, dot)


def costas_discriminator(i, q):
    x, y = fold(i, q)
    return atan2(y, x)


class FloatCusum:

    def __init__(self):
        self.gp = 0.0
        self.gn = 0.0
        self.h = 0.0

    def step(self, ep, data_i, data_q, drift, threshold):
        x, y = fold(data_i, data_q)
        ea = atan2(y, x)
        ed = wrap(ea + self.h)
        dd = wrap(ed - ep)
        self.gp = max(0.0, self.gp + dd - drift)
        self.gn = max(0.0, self.gn - dd - drift)
        if self.gp >= threshold or self.gn >= threshold:
            self.h = HALF_CYCLE - self.h
            self.gp = 0.0
            self.gn = 0.0
            ed = wrap(ea + self.h)
            dd = wrap(ed - ep)
        return ep + dd / 2 if abs(dd) < HALF_CYCLE / 4 else ep


class FloatLoop:
    """Float counterpart of dgnmodel.loop.LoopState with the same calls."""

    def __init__(self):
        self.w1c = 0.0
        self.w2c = 0.0
        self.w1d = 0.0
        self.carrier_aiding = 0.0
        self.code_aiding = 0.0
        self.cusum = FloatCusum()

    def init(self, carrier_rate, code_rate, code_nominal, carrier_aided):
        aid = carrier_rate * AID_RATIO if carrier_aided else 0.0
        self.w2c = 0.0
        self.w1c = carrier_rate - self.carrier_aiding
        self.w1d = code_rate - code_nominal - self.code_aiding - aid

    def job(self, sums, coefficients, code_nominal, config, track_mode=None, cusum_drift=0,
            cusum_threshold=0):
        """One track job; returns (carrier rate, code rate, ec, ed) as floats."""
        c0, c1, c2 = (c / RATE_SCALE for c in coefficients[:3])
        mode = config.track_mode if track_mode is None else track_mode
        ec = carrier_discriminator(sums)
        if mode == TRACK_DUAL_CUSUM:
            ec = self.cusum.step(ec, sums[DPI], sums[DPQ], cusum_drift, cusum_threshold)
        if mode == TRACK_CODE_ONLY:
            carrier_rate = self.carrier_aiding
        else:
            if config.carrier_order3:
                self.w2c += c2 * ec
                self.w1c += self.w2c + c1 * ec
            else:
                self.w1c += c1 * ec
            carrier_rate = self.carrier_aiding + self.w1c + c0 * ec
        code_rate, ed = self.code_job(sums, coefficients, code_nominal, config, carrier_rate)
        return carrier_rate, code_rate, ec, ed

    def code_job(self, sums, coefficients, code_nominal, config, carrier_rate):
        k0, k1 = (k / RATE_SCALE for k in coefficients[3:5])
        ed = code_discriminator(sums)
        if config.code_order2:
            self.w1d += k1 * ed
        aid = carrier_rate * AID_RATIO if config.carrier_aided else 0.0
        return code_nominal + self.code_aiding + aid + self.w1d + k0 * ed, ed

    def fll_job(self, first, second, f0, coefficients, code_nominal, config):
        prompts = [(s[PPI], s[PPQ], s[DPI], s[DPQ]) for s in (first, second)]
        ef = fll_discriminator(*prompts)
        self.w1c += f0 / RATE_SCALE * ef
        carrier_rate = self.carrier_aiding + self.w1c
        full = [a + b for a, b in zip(first, second)]
        code_rate, ed = self.code_job(full, coefficients, code_nominal, config, carrier_rate)
        return carrier_rate, code_rate, ef, ed

    def costas_job(self, sums, p0, p1, coefficients, code_nominal, config):
        ec = costas_discriminator(sums[PPI], sums[PPQ])
        self.w1c += p1 / RATE_SCALE * ec
        carrier_rate = self.carrier_aiding + self.w1c + p0 / RATE_SCALE * ec
        code_rate, ed = self.code_job(sums, coefficients, code_nominal, config, carrier_rate)
        return carrier_rate, code_rate, ec, ed


def carrier_coefficients(bandwidth, interval, order=2, sample_rate=SAMPLE_RATE):
    """c0, c1, c2 of a PLL with noise bandwidth in Hz and interval in seconds.

    The usual second-order (w0 = Bn / 0.53, a2 = 1.414) and third-order
    (w0 = Bn / 0.7845, a3 = 1.1, b3 = 2.4) loops, scaled from an error in
    2^-24 cycles to a rate in 2^-32 cycles per sample.
    """
    scale = 2.0 ** 40 / sample_rate
    if order == 2:
        w0 = bandwidth / 0.53
        return (round(1.414 * w0 * scale), round(w0 * w0 * interval * scale), 0)
    w0 = bandwidth / 0.7845
    return (round(2.4 * w0 * scale), round(1.1 * w0 * w0 * interval * scale),
            round(w0 ** 3 * interval * interval * scale))


def code_coefficients(bandwidth, interval, order=1, sample_rate=SAMPLE_RATE):
    """k0, k1 of a DLL; ed is close to 2^17 per chip of error."""
    scale = 2.0 ** 32 / 2.0 ** 17 / sample_rate * RATE_SCALE
    if order == 1:
        return (round(4 * bandwidth * scale), 0)
    w0 = bandwidth / 0.53
    return (round(1.414 * w0 * scale), round(w0 * w0 * interval * scale))

"""Floating-point track loop with the fixed-point loop's gains and timing.

The discriminators are exact (atan2 and the dot-product ratio) and nothing
is shifted, truncated or clamped, so it shows what the fixed-point loop
loses to its number formats.
"""

import math

PPI, PPQ = 2, 3
CODE_PER_CARRIER = 37347542 / float(1 << 32)
TWO32 = float(1 << 32)


def code_ratio(sums):
    pei, peq, ppi, ppq, pli, plq, dei, deq, dpi, dpq, dli, dlq = (float(v) for v in sums)
    num = (pei - pli) * ppi + (peq - plq) * ppq + (dei - dli) * dpi + (deq - dlq) * dpq
    den = ppi * ppi + ppq * ppq + dpi * dpi + dpq * dpq
    return 0.0 if den == 0 else num / den


class FloatLoop:
    """Second-order carrier and first-order code loop, carrier aided."""

    def __init__(self, c0, c1, k0, code_nominal, carrier_rate, code_rate):
        self.c0 = float(c0)
        self.c1 = float(c1)
        self.k0 = float(k0)
        self.nominal = float(code_nominal)
        self.w1c = float(carrier_rate)
        self.w1d = float(code_rate) - self.nominal - float(carrier_rate) * CODE_PER_CARRIER

    def job(self, sums):
        """Returns (carrier rate, code rate) in 2^-32 cycles and chips per sample."""
        ec = math.atan2(sums[PPQ], sums[PPI]) / (2 * math.pi) * (1 << 24)
        self.w1c += self.c1 * ec / TWO32
        carrier_rate = self.w1c + self.c0 * ec / TWO32
        ed = code_ratio(sums) * (1 << 16)
        code_rate = self.nominal + carrier_rate * CODE_PER_CARRIER + self.w1d + self.k0 * ed / TWO32
        return carrier_rate, code_rate

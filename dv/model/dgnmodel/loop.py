from .regs import s32

ATAN_TABLE = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
              10430, 5215, 2608, 1304, 652, 326, 163, 81)
HALF_CYCLE = 1 << 23
CODE_PER_CARRIER = 37347542
CORDIC_STEPS = 16

# coherent sum order
PEI, PEQ, PPI, PPQ, PLI, PLQ, DEI, DEQ, DPI, DPQ, DLI, DLQ = range(12)

INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
UINT32_MAX = (1 << 32) - 1


def sat32(value):
    return max(INT32_MIN, min(INT32_MAX, value))


def clamp_rate(value):
    return max(0, min(UINT32_MAX, value))


def atan2_cordic(y, x):
    """Pilot phase error in 2^-24 cycles."""
    z = 0
    if x < 0:
        z = HALF_CYCLE if y >= 0 else -HALF_CYCLE
        x = -x
        y = -y
    for i in range(CORDIC_STEPS):
        d = 1 if y >= 0 else -1
        x, y = x + d * (y >> i), y - d * (x >> i)
        z += d * ATAN_TABLE[i]
    return z


def normalize_shift(values):
    """Smallest shift that brings every value into [-32768, 32767]."""
    shift = 0
    while any(not -32768 <= (v >> shift) <= 32767 for v in values):
        shift += 1
    return shift


def divide_cordic(num, den):
    """Linear vectoring CORDIC, num / den in 2^-16 units."""
    if den == 0:
        return 0
    z = 0
    y = num
    for i in range(CORDIC_STEPS):
        d = 1 if y >= 0 else -1
        y -= d * (den >> i)
        z += d * (1 << (16 - i))
    return z


def code_discriminator(sums):
    shift = normalize_shift(sums)
    v = [s >> shift for s in sums]
    num = ((v[PEI] - v[PLI]) * v[PPI] + (v[PEQ] - v[PLQ]) * v[PPQ]
           + (v[DEI] - v[DLI]) * v[DPI] + (v[DEQ] - v[DLQ]) * v[DPQ])
    den = v[PPI] ** 2 + v[PPQ] ** 2 + v[DPI] ** 2 + v[DPQ] ** 2
    return divide_cordic(num, den)


def carrier_aid(carrier_rate):
    return (carrier_rate * CODE_PER_CARRIER) >> 32


class LoopState:
    """Integrators and active aiding of one channel."""

    def __init__(self):
        self.w1c = 0
        self.w2c = 0
        self.w1d = 0
        self.carrier_aiding = 0
        self.code_aiding = 0

    def init(self, carrier_rate, code_rate, code_nominal, carrier_aided):
        aid = carrier_aid(carrier_rate) if carrier_aided else 0
        self.w2c = 0
        self.w1c = sat32(carrier_rate - self.carrier_aiding)
        self.w1d = sat32(code_rate - code_nominal - self.code_aiding - aid)

    def job(self, sums, coefficients, code_nominal, config):
        """Runs one track job and returns (carrier rate, code rate, ec, ed).

        coefficients holds c0, c1, c2, k0, k1, k2 as signed values.
        """
        c0, c1, c2, k0, k1, _ = coefficients
        code_only = config.track_mode == 2

        ec = atan2_cordic(sums[PPQ], sums[PPI])
        if code_only:
            carrier_rate = self.carrier_aiding
        else:
            t0 = (c0 * ec) >> 32
            t1 = (c1 * ec) >> 32
            t2 = (c2 * ec) >> 32
            if config.carrier_order3:
                self.w2c = sat32(self.w2c + t2)
                self.w1c = sat32(self.w1c + self.w2c + t1)
            else:
                self.w1c = sat32(self.w1c + t1)
            out_c = sat32(self.w1c + t0)
            carrier_rate = sat32(self.carrier_aiding + out_c)

        ed = code_discriminator(sums)
        u0 = (k0 * ed) >> 32
        u1 = (k1 * ed) >> 32
        if config.code_order2:
            self.w1d = sat32(self.w1d + u1)
        out_d = sat32(self.w1d + u0)
        aid = carrier_aid(carrier_rate) if config.carrier_aided else 0
        code_rate = clamp_rate(code_nominal + self.code_aiding + aid + out_d)
        return s32(carrier_rate), code_rate, ec, ed

import math

from .regs import TRACK_CODE_ONLY, TRACK_DUAL_CUSUM, s32

ATAN_TABLE = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
              10430, 5215, 2608, 1304, 652, 326, 163, 81)
HALF_CYCLE = 1 << 23
CODE_PER_CARRIER = 37347542
CORDIC_STEPS = 16

# coherent sum order
PEI, PEQ, PPI, PPQ, PLI, PLQ, DEI, DEQ, DPI, DPQ, DLI, DLQ = range(12)

ANGLE_BITS = 24
ANGLE_MODULUS = 1 << ANGLE_BITS
DATA_AGREES = 1 << 21
FLL_LIMIT = 16383
CN0_CLAMP = 2047
CN0_SCALE = 49321
CN0_SCALE_SHIFT = 18
CN0_MAX = 65535
LOCK_SHIFT = 12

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


def normalize_shift(values, limit=32767):
    """Smallest shift that brings every value into [-limit - 1, limit]."""
    shift = 0
    while any(not -limit - 1 <= (v >> shift) <= limit for v in values):
        shift += 1
    return shift


def wrap_angle(value):
    """Maps an angle in 2^-24 cycles into [-2^23, 2^23)."""
    return ((value + HALF_CYCLE) % ANGLE_MODULUS) - HALF_CYCLE


def fold(i, q):
    """Folds a prompt into the right half plane."""
    return (i, q) if i >= 0 else (-i, -q)


def costas_discriminator(i, q):
    x, y = fold(i, q)
    return atan2_cordic(y, x)


def fll_discriminator(first, second):
    """Carrier phase gained from the first half to the second, in 2^-24 cycles.

    first and second are the (PI, PQ, DI, DQ) prompt sums of the two halves.
    """
    shift = normalize_shift(list(first) + list(second), FLL_LIMIT)
    pi1, pq1, di1, dq1 = (v >> shift for v in first)
    pi2, pq2, di2, dq2 = (v >> shift for v in second)
    cross = (pi1 * pq2 - pi2 * pq1) + (di1 * dq2 - di2 * dq1)
    dot = (pi1 * pi2 + pq1 * pq2) + (di1 * di2 + dq1 * dq2)
    return atan2_cordic(cross, dot), cross, dot


class Cusum:
    """Half-cycle correction of the data error in dual carrier tracking."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.gp = 0
        self.gn = 0
        self.h = 0

    def step(self, ep, data_i, data_q, drift, threshold):
        """Returns (ec, ed, dd, toggled) for one job."""
        x, y = fold(data_i, data_q)
        ea = atan2_cordic(y, x)
        ed = wrap_angle(ea + self.h)
        dd = wrap_angle(ed - ep)
        self.gp = min(max(0, self.gp + dd - drift), INT32_MAX)
        self.gn = min(max(0, self.gn - dd - drift), INT32_MAX)
        toggled = self.gp >= threshold or self.gn >= threshold
        if toggled:
            self.h ^= HALF_CYCLE
            self.gp = 0
            self.gn = 0
            ed = wrap_angle(ea + self.h)
            dd = wrap_angle(ed - ep)
        # half the difference, so the mean holds across the half-cycle wrap
        ec = ep + (dd >> 1) if abs(dd) < DATA_AGREES else ep
        return ec, ed, dd, toggled


def lock_hit(sums, threshold):
    """Phase lock test on the pilot prompt, before the C/N0 condition."""
    shift = normalize_shift(sums)
    i = sums[PPI] >> shift
    q = sums[PPQ] >> shift
    a = i * i
    b = q * q
    return (a - b) << LOCK_SHIFT >= threshold * (a + b)


def _log_table():
    return tuple(int(math.floor(256 * math.log2(1 + m / 64) + 0.5)) for m in range(64))


LOG_TABLE = _log_table()


def lg(value):
    """256 log2(value) from the leading one and the six bits below it."""
    if value < 1:
        raise ValueError("lg needs a positive value")
    position = value.bit_length() - 1
    if position >= 6:
        mantissa = (value >> (position - 6)) & 63
    else:
        mantissa = (value << (6 - position)) & 63
    return 256 * position + LOG_TABLE[mantissa]


def clamp_signed(value, limit):
    return max(-limit - 1, min(limit, value))


def cn0_power(sums, shift):
    u = clamp_signed(sums[PPI] >> shift, CN0_CLAMP)
    v = clamp_signed(sums[PPQ] >> shift, CN0_CLAMP)
    return u * u + v * v


def cn0_estimate(s2, s4, count, offset):
    """C/N0 in 2^-4 dB-Hz from the moments of count jobs."""
    d = 2 * s2 * s2 - count * s4
    if d <= 0:
        return 0
    r = math.isqrt(d)
    e = s2 - r
    if e <= 0:
        return CN0_MAX
    value = (((lg(r) - lg(e)) * CN0_SCALE) >> CN0_SCALE_SHIFT) + offset
    return max(0, min(CN0_MAX, value))


class Cn0:
    """Moment C/N0 estimator of one channel."""

    def __init__(self):
        self.estimate = 0
        self.restart()

    def restart(self):
        self.s2 = 0
        self.s4 = 0
        self.count = 0

    def job(self, sums, intervals, shift, offset):
        """Adds one job; returns True when a new estimate was made."""
        if not intervals:
            self.restart()
            return False
        power = cn0_power(sums, shift)
        self.s2 += power
        self.s4 += power * power
        self.count += 1
        if self.count < intervals:
            return False
        self.estimate = cn0_estimate(self.s2, self.s4, intervals, offset)
        self.restart()
        return True


class LockDetector:
    """Hit and miss runs of the phase lock test."""

    def __init__(self):
        self.locked = False
        self.clear_runs()

    def clear_runs(self):
        self.hits = 0
        self.misses = 0

    def job(self, hit, hits_needed, misses_needed):
        """Returns True when the lock state changes; a count of 0 turns its change off."""
        if hit:
            self.misses = 0
            self.hits = min(self.hits + 1, 63)
            if not self.locked and hits_needed and self.hits >= hits_needed:
                self.locked = True
                self.hits = 0
                return True
        else:
            self.hits = 0
            self.misses = min(self.misses + 1, 63)
            if self.locked and misses_needed and self.misses >= misses_needed:
                self.locked = False
                self.misses = 0
                return True
        return False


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

    def job(self, sums, coefficients, code_nominal, config, track_mode=None, cusum=None,
            cusum_drift=0, cusum_threshold=0):
        """Runs one track job and returns (carrier rate, code rate, ec, ed).

        coefficients holds c0, c1, c2, k0, k1, k2 as signed values.  track_mode
        overrides CONFIG's, and TRACK_MODE 1 needs the channel's Cusum.
        """
        c0, c1, c2 = coefficients[:3]
        mode = config.track_mode if track_mode is None else track_mode

        ec = atan2_cordic(sums[PPQ], sums[PPI])
        if mode == TRACK_DUAL_CUSUM:
            ec = cusum.step(ec, sums[DPI], sums[DPQ], cusum_drift, cusum_threshold)[0]
        if mode == TRACK_CODE_ONLY:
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

        code_rate, ed = self.code_job(sums, coefficients, code_nominal, config, carrier_rate)
        return s32(carrier_rate), code_rate, ec, ed

    def code_job(self, sums, coefficients, code_nominal, config, carrier_rate):
        k0, k1 = coefficients[3:5]
        ed = code_discriminator(sums)
        u0 = (k0 * ed) >> 32
        u1 = (k1 * ed) >> 32
        if config.code_order2:
            self.w1d = sat32(self.w1d + u1)
        out_d = sat32(self.w1d + u0)
        aid = carrier_aid(carrier_rate) if config.carrier_aided else 0
        return clamp_rate(code_nominal + self.code_aiding + aid + out_d), ed

    def fll_job(self, first, second, f0, coefficients, code_nominal, config):
        """FLL job on the two half-period dumps' twelve sums; returns (carrier, code, ef, ed)."""
        prompts = [(s[PPI], s[PPQ], s[DPI], s[DPQ]) for s in (first, second)]
        ef = fll_discriminator(*prompts)[0]
        self.w1c = sat32(self.w1c + ((f0 * ef) >> 32))
        carrier_rate = sat32(self.carrier_aiding + self.w1c)
        full = [a + b for a, b in zip(first, second)]
        code_rate, ed = self.code_job(full, coefficients, code_nominal, config, carrier_rate)
        return s32(carrier_rate), code_rate, ef, ed

    def costas_job(self, sums, p0, p1, coefficients, code_nominal, config):
        """Costas job on a full period's twelve sums; returns (carrier, code, ec, ed)."""
        ec = costas_discriminator(sums[PPI], sums[PPQ])
        self.w1c = sat32(self.w1c + ((p1 * ec) >> 32))
        carrier_rate = sat32(self.carrier_aiding + sat32(self.w1c + ((p0 * ec) >> 32)))
        code_rate, ed = self.code_job(sums, coefficients, code_nominal, config, carrier_rate)
        return s32(carrier_rate), code_rate, ec, ed

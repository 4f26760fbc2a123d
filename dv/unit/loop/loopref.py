"""Fixed-point loop of one channel, bit-exact to the interface specification.

Track jobs in TRACK_MODE 0 and 2 run the reference model's own loop
(dgnmodel.loop.LoopState.job).  The parts that the model does not build yet
(CUSUM, FLL, Costas, lock and C/N0) are written here from the specification
on the model's primitives.
"""

import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from dgnmodel.loop import (DPI, DPQ, PPI, PPQ, LoopState,  # noqa: E402
                           atan2_cordic, carrier_aid, clamp_rate, code_discriminator,
                           normalize_shift, sat32)
from dgnmodel.regs import MASK32, s32  # noqa: E402

# job types and flags
TRACK, INIT, STOP, FLL, COSTAS, RESUME = range(6)
FLAG_CARRIER_AIDED = 1 << 0
FLAG_CARRIER_ORDER3 = 1 << 1
FLAG_CODE_ORDER2 = 1 << 2
FLAG_MODE_SHIFT = 3

# loop register offsets within a channel window
CARRIER_COEF0 = 0x40
CODE_COEF0 = 0x4C
CARRIER_AIDING = 0x58
CODE_AIDING = 0x5C
AIDING_COMMIT = 0x60
CUSUM_DRIFT = 0x64
CUSUM_THRESHOLD = 0x68
LOCK_CONFIG = 0x6C
FLL_COEF = 0x70
PULLIN_COEF0 = 0x74
PULLIN_COEF1 = 0x78
CN0_CONFIG = 0x7C

# readable bits of each register; AIDING_COMMIT is write-only
REGISTER_MASKS = {0x40: MASK32, 0x44: MASK32, 0x48: MASK32, 0x4C: MASK32, 0x50: MASK32,
                  0x54: MASK32, 0x58: MASK32, 0x5C: MASK32, 0x64: 0x00FF_FFFF,
                  0x68: 0x7FFF_FFFF, 0x6C: MASK32, 0x70: MASK32, 0x74: MASK32,
                  0x78: MASK32, 0x7C: 0xFFFF_0FFF}

ANGLE_MASK = (1 << 24) - 1
HALF_CYCLE = 1 << 23
QUARTER_LIMIT = 1 << 21
INT31_MAX = (1 << 31) - 1
CN0_SCALE = 49321
LG_TABLE = tuple(int(round(256 * math.log2(1 + m / 64))) for m in range(64))


def wrap24(value):
    """Maps an angle into [-2^23, 2^23) modulo 2^24."""
    value &= ANGLE_MASK
    return value - (1 << 24) if value >= HALF_CYCLE else value


def fold(x, y):
    return (x, y) if x >= 0 else (-x, -y)


def lg(value):
    position = value.bit_length() - 1
    if position >= 6:
        mantissa = (value >> (position - 6)) & 63
    else:
        mantissa = (value << (6 - position)) & 63
    return 256 * position + LG_TABLE[mantissa]


def isqrt(value):
    return math.isqrt(value)


class Config:
    """Job flags in the attribute form the model's loop reads."""

    def __init__(self, flags):
        self.carrier_aided = bool(flags & FLAG_CARRIER_AIDED)
        self.carrier_order3 = bool(flags & FLAG_CARRIER_ORDER3)
        self.code_order2 = bool(flags & FLAG_CODE_ORDER2)
        self.track_mode = (flags >> FLAG_MODE_SHIFT) & 3


class Outcome:
    """What a job gives on the ports: a rate write and a result, or nothing."""

    def __init__(self, carrier=0, code=0, lock=0, lock_change=0, cn0=0, outputs=False):
        self.outputs = outputs
        self.carrier = carrier & MASK32
        self.code = code & MASK32
        self.lock = lock
        self.lock_change = lock_change
        self.cn0 = cn0


class ChannelLoop:
    """Registers and loop state of one channel."""

    def __init__(self):
        self.registers = {offset: 0 for offset in REGISTER_MASKS}
        self.generation = 0
        self.loop = LoopState()
        self.clear_tracking()
        self.cn0 = 0

    def clear_tracking(self):
        self.gp = 0
        self.gn = 0
        self.h = 0
        self.locked = 0
        self.hits = 0
        self.misses = 0
        self.s2 = 0
        self.s4 = 0
        self.count = 0

    # configuration port

    def write(self, offset, data):
        """Returns True when the write is refused."""
        if offset == AIDING_COMMIT:
            self.loop.carrier_aiding = s32(self.registers[CARRIER_AIDING])
            self.loop.code_aiding = s32(self.registers[CODE_AIDING])
            return False
        if offset not in REGISTER_MASKS:
            return True
        self.registers[offset] = data & REGISTER_MASKS[offset]
        return False

    def read(self, offset):
        """Returns (data, error)."""
        if offset not in REGISTER_MASKS:
            return 0, True
        return self.registers[offset], False

    def signed(self, offset):
        return s32(self.registers[offset])

    def coefficients(self):
        return [self.signed(CARRIER_COEF0 + 4 * k) for k in range(3)] + \
               [self.signed(CODE_COEF0 + 4 * k) for k in range(3)]

    # jobs

    def job(self, kind, generation, flags, sums, half_sums, init_carrier, init_code,
            code_nominal):
        config = Config(flags)
        if kind == INIT:
            self.generation = generation
            self.loop.init(s32(init_carrier), init_code & MASK32, code_nominal,
                           config.carrier_aided)
            self.clear_tracking()
            self.cn0 = 0
            return Outcome()
        if kind == STOP:
            self.generation = generation
            return Outcome()
        if kind == RESUME:
            self.generation = generation
            self.clear_tracking()
            return Outcome()
        if generation != self.generation:
            return Outcome()
        if kind == TRACK:
            return self.track(sums, config, code_nominal)
        if kind == FLL:
            return self.pullin(sums, config, code_nominal, self.fll_error(sums, half_sums),
                               costas=False)
        if kind == COSTAS:
            x, y = fold(sums[PPI], sums[PPQ])
            return self.pullin(sums, config, code_nominal, atan2_cordic(y, x), costas=True)
        raise ValueError("job type %d" % kind)

    def track(self, sums, config, code_nominal):
        if config.track_mode == 1:
            carrier_rate, code_rate = self.cusum_job(sums, config, code_nominal)
        else:
            carrier_rate, code_rate, _, _ = self.loop.job(sums, self.coefficients(),
                                                          code_nominal, config)
        self.measure_cn0(sums)
        lock, change = self.measure_lock(sums)
        return Outcome(carrier_rate, code_rate, lock, change, self.cn0, outputs=True)

    def cusum_job(self, sums, config, code_nominal):
        ep = atan2_cordic(sums[PPQ], sums[PPI])
        x, y = fold(sums[DPI], sums[DPQ])
        ea = atan2_cordic(y, x)
        drift = self.registers[CUSUM_DRIFT]
        threshold = self.registers[CUSUM_THRESHOLD]
        ed = wrap24(ea + self.h)
        dd = wrap24(ed - ep)
        self.gp = min(INT31_MAX, max(0, self.gp + dd - drift))
        self.gn = min(INT31_MAX, max(0, self.gn - dd - drift))
        if self.gp >= threshold or self.gn >= threshold:
            self.h ^= HALF_CYCLE
            self.gp = 0
            self.gn = 0
            ed = wrap24(ea + self.h)
            dd = wrap24(ed - ep)
        ec = (ep + ed) >> 1 if abs(dd) < QUARTER_LIMIT else ep
        c0, c1, c2 = self.coefficients()[:3]
        loop = self.loop
        t0 = (c0 * ec) >> 32
        t1 = (c1 * ec) >> 32
        t2 = (c2 * ec) >> 32
        if config.carrier_order3:
            loop.w2c = sat32(loop.w2c + t2)
            loop.w1c = sat32(loop.w1c + loop.w2c + t1)
        else:
            loop.w1c = sat32(loop.w1c + t1)
        carrier_rate = sat32(loop.carrier_aiding + sat32(loop.w1c + t0))
        return carrier_rate, self.code_update(sums, config, code_nominal, carrier_rate)

    def code_update(self, sums, config, code_nominal, carrier_rate):
        _, _, _, k0, k1, _ = self.coefficients()
        loop = self.loop
        ed = code_discriminator(sums)
        u0 = (k0 * ed) >> 32
        u1 = (k1 * ed) >> 32
        if config.code_order2:
            loop.w1d = sat32(loop.w1d + u1)
        out_d = sat32(loop.w1d + u0)
        aid = carrier_aid(carrier_rate) if config.carrier_aided else 0
        return clamp_rate(code_nominal + loop.code_aiding + aid + out_d)

    @staticmethod
    def fll_error(sums, half_sums):
        first = list(half_sums)
        second = [sums[PPI] - first[0], sums[PPQ] - first[1],
                  sums[DPI] - first[2], sums[DPQ] - first[3]]
        values = first + second
        shift = 0
        while any(not -16384 <= (v >> shift) <= 16383 for v in values):
            shift += 1
        pi1, pq1, di1, dq1, pi2, pq2, di2, dq2 = [v >> shift for v in values]
        cross = (pi1 * pq2 - pi2 * pq1) + (di1 * dq2 - di2 * dq1)
        dot = (pi1 * pi2 + pq1 * pq2) + (di1 * di2 + dq1 * dq2)
        return atan2_cordic(cross, dot)

    def pullin(self, sums, config, code_nominal, error, costas):
        loop = self.loop
        if costas:
            p0 = self.signed(PULLIN_COEF0)
            p1 = self.signed(PULLIN_COEF1)
            loop.w1c = sat32(loop.w1c + ((p1 * error) >> 32))
            out_c = sat32(loop.w1c + ((p0 * error) >> 32))
        else:
            loop.w1c = sat32(loop.w1c + ((self.signed(FLL_COEF) * error) >> 32))
            out_c = loop.w1c
        carrier_rate = sat32(loop.carrier_aiding + out_c)
        code_rate = self.code_update(sums, config, code_nominal, carrier_rate)
        return Outcome(carrier_rate, code_rate, 0, 0, self.cn0, outputs=True)

    # lock and c/n0

    def measure_cn0(self, sums):
        config = self.registers[CN0_CONFIG]
        intervals = config & 0xFF
        if intervals == 0:
            self.s2 = 0
            self.s4 = 0
            self.count = 0
            return
        shift = (config >> 8) & 0xF
        u = max(-2048, min(2047, sums[PPI] >> shift))
        v = max(-2048, min(2047, sums[PPQ] >> shift))
        power = u * u + v * v
        self.s2 += power
        self.s4 += power * power
        self.count += 1
        if self.count < intervals:
            return
        d = 2 * self.s2 * self.s2 - intervals * self.s4
        if d <= 0:
            estimate = 0
        else:
            r = isqrt(d)
            e = self.s2 - r
            if e <= 0:
                estimate = 65535
            else:
                offset = config >> 16
                offset -= (1 << 16) if offset >> 15 else 0
                estimate = (((lg(r) - lg(e)) * CN0_SCALE) >> 18) + offset
                estimate = max(0, min(65535, estimate))
        self.cn0 = estimate
        self.s2 = 0
        self.s4 = 0
        self.count = 0

    def measure_lock(self, sums):
        config = self.registers[LOCK_CONFIG]
        threshold = config & 0xFFF
        hits_needed = (config >> 12) & 0x3F
        misses_needed = (config >> 18) & 0x3F
        cn0_minimum = (config >> 24) & 0xFF
        shift = normalize_shift(sums)
        a = (sums[PPI] >> shift) ** 2
        b = (sums[PPQ] >> shift) ** 2
        hit = (a - b) * 4096 >= threshold * (a + b) and (self.cn0 >> 4) >= cn0_minimum
        before = self.locked
        if self.locked:
            self.misses = 0 if hit else self.misses + 1
            if self.misses >= misses_needed:
                self.locked = 0
                self.misses = 0
                self.hits = 0
        else:
            self.hits = self.hits + 1 if hit else 0
            if self.hits >= hits_needed:
                self.locked = 1
                self.hits = 0
                self.misses = 0
        return self.locked, int(self.locked != before)


class LoopProcessor:
    """Every channel's loop, addressed as on the configuration bus."""

    def __init__(self, channels=16):
        self.channels = [ChannelLoop() for _ in range(channels)]
        self.code_nominal = 0x4000_0000

    @staticmethod
    def decode(address):
        if address < 0x800 or address & 0x7F < 0x40:
            raise ValueError("address 0x%03x is not in a loop window" % address)
        return (address - 0x800) >> 7, address & 0x7C

    def write(self, address, data):
        channel, offset = self.decode(address)
        return self.channels[channel].write(offset, data)

    def read(self, address):
        channel, offset = self.decode(address)
        return self.channels[channel].read(offset)

    def job(self, kind, channel, generation, flags, sums, half_sums=(0, 0, 0, 0),
            init_carrier=0, init_code=0):
        return self.channels[channel].job(kind, generation, flags, sums, half_sums,
                                          init_carrier, init_code, self.code_nominal)


__all__ = ["ChannelLoop", "LoopProcessor", "Outcome", "TRACK", "INIT", "STOP", "FLL",
           "COSTAS", "RESUME"]

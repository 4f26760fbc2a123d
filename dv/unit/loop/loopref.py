"""Loop processor of one channel at its job and configuration ports.

Every job type runs the reference model's own functions (dgnmodel.loop):
LoopState for the filters of TRACK, FLL, Costas and coast jobs, Cusum for
TRACK_MODE 1, Cn0, lock_hit and LockDetector for lock and C/N0.  What is
written here is what the model keeps in its sequencer or does not have at
this port: the loop registers, the job generation, the C/N0 minimum of the
lock test and the split of a FLL job's sums into its two halves.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from dgnmodel.loop import (DPI, DPQ, PPI, PPQ, Cn0, Cusum, LockDetector,  # noqa: E402
                           LoopState, lock_hit)
from dgnmodel.regs import MASK32, TRACK_CODE_ONLY, Cn0Config, LockConfig, s32  # noqa: E402

# job types and flags
TRACK, INIT, STOP, FLL, COSTAS, RESUME, COAST = range(7)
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

# the prompt sums a FLL job carries for its first half
HALF_PROMPTS = (PPI, PPQ, DPI, DPQ)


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


def fll_halves(sums, half_sums):
    """Twelve-sum first and second halves whose prompts match the job's.

    Only the prompts reach the FLL discriminator and only the total reaches
    the code loop, so the other sums are put in the second half.
    """
    first = [0] * 12
    for index, value in zip(HALF_PROMPTS, half_sums):
        first[index] = value
    second = [total - part for total, part in zip(sums, first)]
    return first, second


class ChannelLoop:
    """Registers and loop state of one channel."""

    def __init__(self):
        self.registers = {offset: 0 for offset in REGISTER_MASKS}
        self.generation = 0
        self.loop = LoopState()
        self.cusum = Cusum()
        self.lock = LockDetector()
        self.cn0 = Cn0()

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
            self.cusum.clear()
            self.lock = LockDetector()
            self.cn0 = Cn0()
            return Outcome()
        if kind == STOP:
            self.generation = generation
            return Outcome()
        if kind == RESUME:
            # integrators and the C/N0 estimate stay
            self.generation = generation
            self.cusum.clear()
            self.lock.locked = False
            self.lock.clear_runs()
            self.cn0.restart()
            return Outcome()
        if generation != self.generation:
            return Outcome()
        if kind == TRACK:
            return self.track(sums, config, code_nominal)
        if kind == FLL:
            first, second = fll_halves(sums, half_sums)
            carrier_rate, code_rate, _, _ = self.loop.fll_job(
                first, second, self.signed(FLL_COEF), self.coefficients(), code_nominal,
                config)
        elif kind == COSTAS:
            carrier_rate, code_rate, _, _ = self.loop.costas_job(
                sums, self.signed(PULLIN_COEF0), self.signed(PULLIN_COEF1),
                self.coefficients(), code_nominal, config)
        elif kind == COAST:
            # code-only whatever the flags say, and lock and C/N0 as the fallback left them
            carrier_rate, code_rate, _, _ = self.loop.job(
                sums, self.coefficients(), code_nominal, config, track_mode=TRACK_CODE_ONLY)
        else:
            raise ValueError("job type %d" % kind)
        # lock comes from Track only, so a pull-in or coast result reports none
        return Outcome(carrier_rate, code_rate, 0, 0, self.cn0.estimate, outputs=True)

    def track(self, sums, config, code_nominal):
        carrier_rate, code_rate, _, _ = self.loop.job(
            sums, self.coefficients(), code_nominal, config, cusum=self.cusum,
            cusum_drift=self.registers[CUSUM_DRIFT],
            cusum_threshold=self.registers[CUSUM_THRESHOLD])

        cn0 = Cn0Config(self.registers[CN0_CONFIG])
        self.cn0.job(sums, cn0.intervals, cn0.shift, cn0.offset)

        lock = LockConfig(self.registers[LOCK_CONFIG])
        hit = (lock_hit(sums, lock.threshold)
               and self.cn0.estimate >> 4 >= lock.cn0_minimum)
        changed = self.lock.job(hit, lock.hits, lock.misses)
        return Outcome(carrier_rate, code_rate, int(self.lock.locked), int(changed),
                       self.cn0.estimate, outputs=True)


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
           "COSTAS", "RESUME", "COAST"]

import numpy as np

from .code import chip_values, lfsr_out, lfsr_step, secondary_chip, split_pair
from .regs import MASK32, s32

CARRIER_TABLE = ((2, 1), (1, 2), (-1, 2), (-2, 1), (-2, -1), (-1, -2), (1, -2), (2, -1))
COS = np.array([c for c, _ in CARRIER_TABLE], dtype=np.int64)
SIN = np.array([s for _, s in CARRIER_TABLE], dtype=np.int64)

SUM_BITS = 22
TWO32 = 1 << 32


class ModelError(Exception):
    """A scenario the specification leaves undefined."""


def wrap_sum(value):
    value &= (1 << SUM_BITS) - 1
    return value - (1 << SUM_BITS) if value >> (SUM_BITS - 1) else value


class Dump:
    __slots__ = ("sums", "data_chip", "pilot_chip", "data_index", "pilot_index",
                 "position", "period", "generation", "half")

    def __init__(self, sums, data_chip, pilot_chip, data_index, pilot_index, position,
                 period, generation, half=False):
        self.sums = sums
        self.data_chip = data_chip
        self.pilot_chip = pilot_chip
        self.data_index = data_index
        self.pilot_index = pilot_index
        self.position = position
        self.period = period
        self.generation = generation
        self.half = half

    def key(self):
        return (tuple(self.sums), self.data_chip, self.pilot_chip, self.data_index,
                self.pilot_index, self.position, self.period, self.generation, self.half)


class TicFields:
    __slots__ = ("chip", "data_index", "pilot_index", "fraction", "phase", "cycles",
                 "symbols", "generation")

    def __init__(self, chip, data_index, pilot_index, fraction, phase, cycles, symbols,
                 generation):
        self.chip = chip
        self.data_index = data_index
        self.pilot_index = pilot_index
        self.fraction = fraction
        self.phase = phase
        self.cycles = cycles
        self.symbols = symbols
        self.generation = generation

    def key(self):
        return (self.chip, self.data_index, self.pilot_index, self.fraction, self.phase,
                self.cycles, self.symbols, self.generation)


class CodeSetup:
    """Global code settings a lane reads while it runs."""

    def __init__(self, data_taps, pilot_taps, length, short_cycle, sec_data, sec_data_length,
                 sec_pilot, sec_pilot_length):
        self.data_taps = data_taps
        self.pilot_taps = pilot_taps
        self.length = length
        self.short_cycle = short_cycle
        self.sec_data = sec_data
        self.sec_data_length = sec_data_length
        self.sec_pilot = sec_pilot
        self.sec_pilot_length = sec_pilot_length


class Lane:
    """One channel's running state.

    run() processes samples begin to end-1 of a block of processed samples
    and reports epochs and TIC captures to a listener with epoch(lane, k,
    dump) and tic(lane, k, fields).  The listener may change the pending
    rates from epoch().
    """

    def __init__(self, code, spacing, generation, carrier_rate, code_rate, code_phase,
                 data_states, pilot_states, data_index, pilot_index):
        if code.length < 1:
            raise ModelError("a channel runs with code length 0")
        self.code = code
        self.spacing = spacing
        self.generation = generation
        self.phase = 0
        self.cycles = 0
        self.fraction = code_phase & MASK32
        self.chip = 0
        self.carrier_rate = s32(carrier_rate)
        self.code_rate = code_rate & MASK32
        self.pending_carrier = self.carrier_rate
        self.pending_code = self.code_rate
        self.data_states = data_states
        self.pilot_states = pilot_states
        self.data_index = data_index
        self.pilot_index = pilot_index
        self.symbols = 0
        self.sums = [0] * 12
        self.boundary_seen = False
        self.half_dumps = False
        self.next_data_index = None
        self.next_pilot_index = None
        self.running = True
        self.since_epoch = 0

    @property
    def period_open(self):
        """A sample of the period after the latest epoch has been processed."""
        return self.since_epoch > 0

    def set_pending(self, carrier_rate, code_rate):
        self.pending_carrier = s32(carrier_rate)
        self.pending_code = code_rate & MASK32

    def set_index(self, data_index=None, pilot_index=None):
        """Secondary indices taken at the next epoch in place of the usual advance."""
        if data_index is not None:
            self.next_data_index = data_index
        if pilot_index is not None:
            self.next_pilot_index = pilot_index

    def _check_code(self):
        if self.code.sec_data_length == 0 or self.code.sec_pilot_length == 0:
            raise ModelError("a channel reaches an epoch with secondary length 0")
        if self.chip >= self.code.length:
            raise ModelError("the code length was cut below a running channel's chip")

    def _dump(self, k, block, half):
        code = self.code
        dump = Dump([wrap_sum(s) for s in self.sums],
                    secondary_chip(code.sec_data, self.data_index),
                    secondary_chip(code.sec_pilot, self.pilot_index),
                    self.data_index, self.pilot_index, int(block.position[k]),
                    int(block.period[k]), self.generation, half)
        self.sums = [0] * 12
        return dump

    def _half(self, k, block, listener):
        self._check_code()
        listener.epoch(self, k, self._dump(k, block, True))

    def _epoch(self, k, block, listener):
        self._check_code()
        code = self.code
        dump = self._dump(k, block, False)
        if self.next_data_index is None:
            self.data_index = (self.data_index + 1) % code.sec_data_length
            if self.data_index == 0:
                self.symbols = (self.symbols + 1) & 0xFFFF
        else:
            self.data_index = self.next_data_index
            self.next_data_index = None
        if self.next_pilot_index is None:
            self.pilot_index = (self.pilot_index + 1) % code.sec_pilot_length
        else:
            self.pilot_index = self.next_pilot_index
            self.next_pilot_index = None
        self.carrier_rate = self.pending_carrier
        self.code_rate = self.pending_code
        self.since_epoch = 0
        listener.epoch(self, k, dump)

    def _code_arrays(self):
        code = self.code
        data = chip_values(*split_pair(code.data_taps), *split_pair(self.data_states),
                           code.length, code.short_cycle)
        pilot = chip_values(*split_pair(code.pilot_taps), *split_pair(self.pilot_states),
                            code.length, code.short_cycle)
        return data, pilot

    def run(self, block, begin, end, listener):
        """Vectorized per period: rates only change at epochs."""
        data_code, pilot_code = self._code_arrays()
        length = self.code.length
        half = self.spacing << 27
        tics = block.tic_index
        k = begin
        while k < end and self.running:
            self._check_code()
            remaining = end - k
            epoch = False
            half_dump = False
            seg = remaining
            if self.code_rate:
                need = (length - self.chip) * TWO32 - self.fraction
                to_epoch = -(-need // self.code_rate)
                if to_epoch <= remaining:
                    seg = to_epoch
                    epoch = True
                middle = length // 2
                if self.half_dumps and self.chip < middle:
                    need = (middle - self.chip) * TWO32 - self.fraction
                    to_half = -(-need // self.code_rate)
                    if to_half <= seg:
                        seg = to_half
                        epoch = False
                        half_dump = True

            n = np.arange(seg, dtype=np.int64)
            phase_full = self.phase + n * self.carrier_rate
            phase_n = phase_full & MASK32
            fraction_full = self.fraction + n * self.code_rate
            fraction_n = fraction_full & MASK32
            carries = fraction_full >> 32
            chip_n = self.chip + carries

            state = phase_n >> 29
            cos = COS[state]
            sin = SIN[state]
            i = block.i[k:k + seg]
            q = block.q[k:k + seg]
            iw = i * cos + q * sin
            qw = q * cos - i * sin
            ip = qw
            qp = -iw

            early = np.where(fraction_n + half >= TWO32, chip_n + 1, chip_n) % length
            seen = carries > 0
            if self.boundary_seen:
                seen[:] = True
            late = np.where((fraction_n < half) & seen, chip_n - 1, chip_n) % length
            prompt = chip_n % length

            pe, pp, pl = pilot_code[early], pilot_code[prompt], pilot_code[late]
            de, dp, dl = data_code[early], data_code[prompt], data_code[late]
            add = (np.dot(pe, ip), np.dot(pe, qp), np.dot(pp, ip), np.dot(pp, qp),
                   np.dot(pl, ip), np.dot(pl, qp), np.dot(de, iw), np.dot(de, qw),
                   np.dot(dp, iw), np.dot(dp, qw), np.dot(dl, iw), np.dot(dl, qw))
            self.sums = [s + int(a) for s, a in zip(self.sums, add)]

            lo = np.searchsorted(tics, k)
            hi = np.searchsorted(tics, k + seg)
            for t in tics[lo:hi]:
                off = int(t) - k
                fields = TicFields(int(chip_n[off]), self.data_index, self.pilot_index,
                                   int(fraction_n[off]), int(phase_n[off]),
                                   s32(self.cycles + (int(phase_full[off]) >> 32)),
                                   self.symbols, self.generation)
                listener.tic(self, int(t), fields)

            phase_end = self.phase + seg * self.carrier_rate
            self.phase = phase_end & MASK32
            self.cycles = s32(self.cycles + (phase_end >> 32))
            fraction_end = self.fraction + seg * self.code_rate
            self.fraction = fraction_end & MASK32
            self.chip += fraction_end >> 32
            if fraction_end >> 32:
                self.boundary_seen = True
            k += seg
            self.since_epoch += seg
            if epoch:
                self.chip = 0
                self._epoch(k - 1, block, listener)
            elif half_dump:
                self._half(k - 1, block, listener)


class SlowLane(Lane):
    """Per-sample reference that steps its own LFSRs chip by chip."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.data_lfsr = split_pair(self.data_states)
        self.pilot_lfsr = split_pair(self.pilot_states)
        self.data_prev = None
        self.pilot_prev = None

    def _next_states(self, states, initial, taps):
        code = self.code
        following = self.chip + 1
        if following >= code.length:
            return initial
        taps_a, taps_b = split_pair(taps)
        state_a = initial[0] if following == code.short_cycle else lfsr_step(states[0], taps_a)
        return state_a, lfsr_step(states[1], taps_b)

    @staticmethod
    def _value(states):
        return -1 if lfsr_out(states[0]) ^ lfsr_out(states[1]) else 1

    def run(self, block, begin, end, listener):
        code = self.code
        tics = set(int(t) for t in block.tic_index)
        half = self.spacing << 27
        data_init = split_pair(self.data_states)
        pilot_init = split_pair(self.pilot_states)
        for k in range(begin, end):
            if not self.running:
                return
            self._check_code()
            self.since_epoch += 1
            sample_i = int(block.i[k])
            sample_q = int(block.q[k])
            if k in tics:
                listener.tic(self, k, TicFields(self.chip, self.data_index, self.pilot_index,
                                                self.fraction, self.phase, self.cycles,
                                                self.symbols, self.generation))

            # wipe-off and pilot rotation
            cos, sin = CARRIER_TABLE[self.phase >> 29]
            iw = sample_i * cos + sample_q * sin
            qw = sample_q * cos - sample_i * sin
            ip, qp = qw, -iw

            # early, prompt and late chips
            data_next = self._next_states(self.data_lfsr, data_init, code.data_taps)
            pilot_next = self._next_states(self.pilot_lfsr, pilot_init, code.pilot_taps)
            dp = self._value(self.data_lfsr)
            pp = self._value(self.pilot_lfsr)
            early = self.fraction + half >= TWO32
            de = self._value(data_next) if early else dp
            pe = self._value(pilot_next) if early else pp
            late = self.fraction < half and self.boundary_seen
            dl = self.data_prev if late else dp
            pl = self.pilot_prev if late else pp

            # correlators
            products = (pe * ip, pe * qp, pp * ip, pp * qp, pl * ip, pl * qp,
                        de * iw, de * qw, dp * iw, dp * qw, dl * iw, dl * qw)
            self.sums = [s + p for s, p in zip(self.sums, products)]

            # carrier nco
            total = self.phase + self.carrier_rate
            self.cycles = s32(self.cycles + (total >> 32))
            self.phase = total & MASK32

            # code nco
            total = self.fraction + self.code_rate
            self.fraction = total & MASK32
            if total >> 32:
                self.boundary_seen = True
                self.data_prev = dp
                self.pilot_prev = pp
                self.data_lfsr = data_next
                self.pilot_lfsr = pilot_next
                self.chip = (self.chip + 1) % code.length
                if self.chip == 0:
                    self._epoch(k, block, listener)
                elif self.half_dumps and self.chip == code.length // 2:
                    self._half(k, block, listener)

from collections import deque

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from .code import chip_values, split_pair
from .lane import ModelError
from .records import Record
from .regs import (ARM_TIME, CHANNELS, INIT_CARRIER_RATE, INIT_CODE_PHASE, INIT_CODE_RATE,
                   INIT_DATA_STATES, INIT_PILOT_STATES, IRQ_JOB_REFUSED, IRQ_SEARCH_DONE, MASK32,
                   RECORD_PEAKS, field, s32)

# search window
JOB_BINS = 0x200
JOB_BIN_STEP = 0x204
JOB_BLOCKS = 0x208
JOB_COUNTS = 0x20C
JOB_THRESHOLD = 0x210
JOB_CONTROL = 0x214
JOB_DATA_STATES = 0x218
JOB_PILOT_STATES = 0x21C
JOB_REFERENCE = 0x220
CAPTURE_THRESHOLD = 0x224
JOB_PUSH = 0x230
JOB_CANCEL = 0x234
JOB_STATUS = 0x238
REACQ_CONFIG = 0x240
REACQ_THRESHOLD = 0x244

# staging registers: offset -> stored bits
STAGING = {
    JOB_BINS: 0x00FF_FFFF,
    JOB_BIN_STEP: 0x0000_FFFF,
    JOB_BLOCKS: 0x03FF_03FF,
    JOB_COUNTS: 0x007F_FF1F,
    JOB_THRESHOLD: MASK32,
    JOB_CONTROL: 0x0F1F_0F33,
    JOB_DATA_STATES: 0x1FFF_1FFF,
    JOB_PILOT_STATES: 0x1FFF_1FFF,
    JOB_REFERENCE: MASK32,
}
CAPTURE_THRESHOLD_MASK = 0x1F
CAPTURE_THRESHOLD_RESET = 4

REACQ_CONFIG_MASK = 0x0F7F_FF0F
REACQ_CONFIG_RESET = 0x000A_0102
MAX_REACQ_BLOCKS = 9
AUTO_HANDOFF = 1 << 5

QUEUE_DEPTH = 15
MAX_REPLAYS = 19
MAX_COHERENT = 100
MAX_COHERENT_REPLAYS = 9
BLOCK = 64
TAPS = 64
HOST_SOURCE = 31
PEAKS = 4
CORRELATION_LIMIT = 32767
ENERGY_LIMIT = MASK32

MODE_DUAL = 0
MODE_PILOT = 1

# hertz to 2^-32 cycles per capture sample, and carrier to code
RATE_SCALE = 53740
CODE_PER_CARRIER = 37347542

# an automatic handoff arms this many periods after the job's last capture
ARM_LEAD = 8

# carrier table of the tracking channel, state = phase[31:29]
COSINE = np.array([2, 1, -1, -2, -2, -1, 1, 2], dtype=np.int64)
SINE = np.array([1, 2, 2, 1, -1, -2, -2, -1], dtype=np.int64)

STATUS_BUSY = 1 << 8
STATUS_SKIP = 1 << 9
STATUS_REFUSED = 1 << 10


def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def requantize(pair_sum, threshold):
    """Pair sums to +-1 or +-3; zero counts as positive."""
    pair_sum = np.asarray(pair_sum, dtype=np.int64)
    magnitude = np.where(np.abs(pair_sum) >= threshold, 3, 1)
    return np.where(pair_sum >= 0, magnitude, -magnitude)


# clocks to drain one replay's 64 cells, four clocks a cell in either mode
DRAIN_CLOCKS_DUAL = 264
DRAIN_CLOCKS_PILOT = 264


def budget_fits(replays, length, pilot_only=False):
    """The period budget of the job checks, which counts the drain on short codes."""
    drain = DRAIN_CLOCKS_PILOT if pilot_only else DRAIN_CLOCKS_DUAL
    return replays * (max(2 * length, drain) + 63 + 64) <= 40 * length


def code_blocks(length):
    """B, the number of offset blocks that cover the 2L half chips of a period."""
    return (2 * length + BLOCK - 1) // BLOCK


def bin_rate(frequency):
    """A bin's carrier rate per capture sample, from its frequency in hertz."""
    return s32((frequency * RATE_SCALE) >> 8)


def code_doppler(rate, length):
    """D, the code Doppler of a rate in 2^-32 half chips per period."""
    return s32((s32(rate) * 2 * length * CODE_PER_CARRIER) >> 31)


def projected_offset(offset, t, doppler):
    """floor(offset + 1/2 - t D / 2^32), signed and not wrapped."""
    return ((offset << 32) + (1 << 31) - t * doppler) >> 32


def code_start(block, t, doppler):
    """floor(64 k + 1/2 - t D / 2^32), signed and not wrapped."""
    return projected_offset(BLOCK * block, t, doppler)


class Request:
    """Arithmetic of one replay request: a bin's rates and a block's start on one capture.

    A channel's reacquisition job gives its rate directly, and frequency is then unused.
    """

    def __init__(self, frequency, t, length, block, nh_phase, pilot_length, rate=None):
        double = 2 * length
        self.rate = bin_rate(frequency) if rate is None else s32(rate)
        self.period_phase = (self.rate * double) & MASK32
        self.code_doppler = code_doppler(self.rate, length)
        self.phase = (t * self.period_phase) & MASK32
        self.start = code_start(block, t, self.code_doppler)
        self.address = self.start % double
        self.wraps = self.start // double
        self.nh_index = (nh_phase + t - self.wraps) % pilot_length


def wipe(pair_i, pair_q, rate, phase):
    """Carrier wipe of a capture, the phase of address a being phase + a rate."""
    address = np.arange(len(pair_i), dtype=np.int64)
    state = ((phase + address * rate) & MASK32) >> 29
    cosine = COSINE[state]
    sine = SINE[state]
    wiped_i = pair_i * cosine + pair_q * sine
    wiped_q = pair_q * cosine - pair_i * sine
    return wiped_i, wiped_q


def replay(pair_i, pair_q, address, rate, phase, data_code, pilot_code, signs=None):
    """Correlations of one replay as (DI, DQ, PI, PQ), each indexed by the offset 63 - tap.

    data_code and pilot_code are the chip values of one period.  signs, for
    the pilot-only mode, holds +-1 for each of the 2L + 63 steps.
    """
    double = len(pair_i)
    wiped_i, wiped_q = wipe(pair_i, pair_q, rate, phase)
    steps = (address + np.arange(double + TAPS - 1, dtype=np.int64)) % double
    line_i = wiped_i[steps]
    line_q = wiped_q[steps]
    if signs is not None:
        line_i = line_i * signs
        line_q = line_q * signs

    # offset o reads code sample m at step o + m
    codes = np.stack([np.repeat(data_code, 2), np.repeat(pilot_code, 2)], axis=1).astype(float)
    windows_i = sliding_window_view(line_i.astype(float), double)[:TAPS]
    windows_q = sliding_window_view(line_q.astype(float), double)[:TAPS]
    sums_i = np.rint(windows_i @ codes).astype(np.int64)
    sums_q = np.rint(windows_q @ codes).astype(np.int64)
    return sums_i[:, 0], sums_q[:, 0], sums_q[:, 1], -sums_i[:, 1]


def pilot_signs(address, length, nh_index, secondary, pilot_length):
    """Secondary sign of every step; the index steps back at each crossing of the capture end."""
    double = 2 * length
    crossings = (address + np.arange(double + TAPS - 1, dtype=np.int64)) // double
    index = (nh_index - crossings) % pilot_length
    bits = (secondary >> index) & 1
    return 1 - 2 * bits


def scaled(value, scale):
    return np.clip(np.asarray(value, dtype=np.int64) >> scale, -CORRELATION_LIMIT,
                   CORRELATION_LIMIT)


def term_energy(correlations, scale, pilot_only):
    """Shift, clamp and square the correlations of a term."""
    total = np.zeros(TAPS, dtype=np.int64)
    used = correlations[2:] if pilot_only else correlations
    for value in used:
        clamped = scaled(value, scale)
        total += clamped * clamped
    return total


def coherent_add(sums, correlations, scale):
    """One capture of a K block: PI and PQ, shifted and clamped, added into CI and CQ.

    Each addition saturates, so the order of the captures matters.  sums is None at the
    first capture of a block, which writes instead of adding.
    """
    values = np.stack([scaled(correlations[2], scale), scaled(correlations[3], scale)])
    if sums is None:
        return values
    return np.clip(sums + values, -CORRELATION_LIMIT, CORRELATION_LIMIT)


def coherent_energy(sums):
    return sums[0] * sums[0] + sums[1] * sums[1]


# automatic handoff

def handoff_carrier_rate(rate):
    return s32(rate) >> 1


def handoff_code_rate(carrier_rate, code_nominal):
    value = code_nominal + ((carrier_rate * CODE_PER_CARRIER) >> 32)
    return min(max(value, 0), MASK32)


def handoff_arm_time(offset, doppler, last_period, reference, length):
    """ARM_TIME of a handoff: the offset projected to period p_last + 8, in samples."""
    arm_period = (last_period + ARM_LEAD) & MASK32
    t = (arm_period - reference) & MASK32
    position = projected_offset(offset, t, doppler) % (2 * length)
    return (arm_period & 0xFFFF) << 16 | 2 * position


class Handoff:
    """An automatic handoff formed from a job's best peak, before the sequencer takes it."""

    def __init__(self, channel, generation, rate, offset, last_period, reference, length,
                 data_states, pilot_states, advances=None):
        self.channel = channel
        self.generation = generation
        self.advances = advances
        self.carrier_rate = handoff_carrier_rate(rate)
        self.arm_time = handoff_arm_time(offset, code_doppler(rate, length), last_period,
                                         reference, length)
        self.data_states = data_states
        self.pilot_states = pilot_states

    def registers(self, code_nominal):
        """Channel register writes, in the order the sequencer makes them."""
        return [
            (INIT_CARRIER_RATE, self.carrier_rate & MASK32),
            (INIT_CODE_RATE, handoff_code_rate(self.carrier_rate, code_nominal)),
            (INIT_CODE_PHASE, 0),
            (ARM_TIME, self.arm_time),
            (INIT_DATA_STATES, self.data_states[0] | self.data_states[1] << 16),
            (INIT_PILOT_STATES, self.pilot_states[0] | self.pilot_states[1] << 16),
        ]


class ChannelStop:
    """A channel's reacquisition job that ended undetected."""

    def __init__(self, channel, generation, advances=None):
        self.channel = channel
        self.generation = generation
        self.advances = advances


# aided reacquisition

class Reacquisition:
    """A channel's request for a pilot reacquisition job, formed from a full-period dump."""

    def __init__(self, channel, generation, position, period, pilot_index, pilot_length,
                 length, carrier_rate, data_states, pilot_states, advances=None):
        following = position + 1
        reference = period
        if following == 4 * length:
            following = 0
            reference = period + 1
        self.channel = channel
        self.generation = generation
        self.advances = advances
        self.reference = reference & MASK32
        self.nh_phase = (pilot_index + 1) % pilot_length
        self.offset = following // 2
        self.carrier_rate = s32(carrier_rate)
        self.rate = s32(2 * carrier_rate)
        self.data_states = data_states
        self.pilot_states = pilot_states
        self.first_block = None
        self.block_count = None

    def window(self, blocks, length):
        """R = min(c, B) blocks from the signed k0 that centres them on o, with c and L as
        the request is formed."""
        self.block_count = min(blocks, code_blocks(length))
        self.first_block = (self.offset + BLOCK // 2 - BLOCK // 2 * self.block_count) // BLOCK
        return self


class Job:
    """A job as copied from the staging registers by a push."""

    source = HOST_SOURCE
    fixed_rate = None
    request = None

    def __init__(self, staged, number, generations=None):
        bins = staged[JOB_BINS]
        blocks = staged[JOB_BLOCKS]
        counts = staged[JOB_COUNTS]
        control = staged[JOB_CONTROL]
        self.number = number
        self.first_bin = s16(bins)
        self.bin_count = field(bins, 23, 16)
        self.bin_step = staged[JOB_BIN_STEP] & 0xFFFF
        self.first_block = field(blocks, 9, 0)
        self.block_count = field(blocks, 25, 16)
        self.replays = field(counts, 4, 0)
        self.terms = field(counts, 15, 8)
        self.coherent = field(counts, 22, 16)
        self.threshold = staged[JOB_THRESHOLD]
        self.mode = field(control, 1, 0)
        self.stop_on_detection = bool(control >> 4 & 1)
        self.nh_phase = field(control, 20, 16)
        self.scale = field(control, 27, 24)
        self.data_states = split_pair(staged[JOB_DATA_STATES])
        self.pilot_states = split_pair(staged[JOB_PILOT_STATES])
        self.reference = staged[JOB_REFERENCE]
        self.handoff_channel = None
        self.generation = None
        self.advances = None
        if control & AUTO_HANDOFF:
            self.handoff_channel = field(control, 11, 8)
            if generations is not None:
                self.generation, self.advances = generations[self.handoff_channel]

    @classmethod
    def reacquisition(cls, request, config, threshold):
        """The job of a channel's request, with K, M, scale and threshold as the engine
        takes it."""
        job = cls.__new__(cls)
        job.request = request
        job.source = request.channel
        job.number = None
        job.generation = request.generation
        job.advances = request.advances
        job.handoff_channel = request.channel
        job.fixed_rate = request.rate
        job.first_bin = 0
        job.bin_count = 1
        job.bin_step = 0
        job.first_block = request.first_block
        job.block_count = request.block_count
        job.replays = request.block_count
        job.terms = field(config, 15, 8)
        job.coherent = field(config, 22, 16)
        job.threshold = threshold
        job.mode = MODE_PILOT
        job.stop_on_detection = True
        job.nh_phase = request.nh_phase
        job.scale = field(config, 27, 24)
        job.data_states = request.data_states
        job.pilot_states = request.pilot_states
        job.reference = request.reference
        return job

    def refused(self, length):
        """The checks of a push, against the code length at the push."""
        if self.replays == 0 or self.replays > MAX_REPLAYS:
            return True
        if not budget_fits(self.replays, length, self.mode == MODE_PILOT):
            return True
        if self.terms == 0 or self.bin_count == 0 or self.block_count == 0:
            return True
        if self.mode not in (MODE_DUAL, MODE_PILOT):
            return True
        if self.coherent == 0 or self.coherent > MAX_COHERENT:
            return True
        if self.coherent > 1 and self.mode == MODE_DUAL:
            return True
        return self.coherent > 1 and self.replays > MAX_COHERENT_REPLAYS

    def frequency(self, bin_index):
        return self.first_bin + bin_index * self.bin_step

    def rate(self, bin_index):
        if self.fixed_rate is not None:
            return self.fixed_rate
        return bin_rate(self.frequency(bin_index))

    def pairs(self):
        """(bin, block) pairs bin by bin; a reacquisition job's blocks may lie past either
        end of the code."""
        return [(b, self.first_block + k) for b in range(self.bin_count)
                for k in range(self.block_count)]


def code_key(code):
    return (code.data_taps, code.pilot_taps, code.length, code.short_cycle, code.sec_pilot,
            code.sec_pilot_length)


class Run:
    """A running job: its groups, the accumulator and the peak list."""

    def __init__(self, job, start_period, code, first_period=None):
        self.job = job
        self.code = code
        self.key = code_key(code)
        if first_period is None:
            first_period = start_period + 1
        self.first_period = first_period & MASK32
        self.coherent = job.coherent
        self.group_periods = job.terms * self.coherent
        pairs = job.pairs()
        self.groups = [pairs[k:k + job.replays] for k in range(0, len(pairs), job.replays)]
        self.group = 0
        self.energy = None
        self.sums = None
        self.peaks = []
        self.floor_sum = 0
        self.floor_count = 0
        self.ties = 0
        self.terms_seen = None
        data_taps = split_pair(code.data_taps)
        pilot_taps = split_pair(code.pilot_taps)
        self.data_code = chip_values(*data_taps, *job.data_states, code.length,
                                     code.short_cycle)
        self.pilot_code = chip_values(*pilot_taps, *job.pilot_states, code.length,
                                      code.short_cycle)

    def correlations(self, pair_i, pair_q, period, bin_index, block):
        job = self.job
        code = self.code
        t = (period - job.reference) & MASK32
        request = Request(None, t, code.length, block, job.nh_phase, code.sec_pilot_length,
                          rate=job.rate(bin_index))
        signs = None
        if job.mode == MODE_PILOT:
            signs = pilot_signs(request.address, code.length, request.nh_index, code.sec_pilot,
                                code.sec_pilot_length)
        return np.array(replay(pair_i, pair_q, request.address, request.rate, request.phase,
                               self.data_code, self.pilot_code, signs))

    def capture(self, period, pair_i, pair_q):
        """One complete capture; returns 'group' at a group's end, else None."""
        elapsed = (period - self.first_period) & MASK32
        if elapsed >= 1 << 31:
            return None
        group, within = divmod(elapsed, self.group_periods)
        if group != self.group:
            raise ModelError("a capture of the job was missed")
        term, part = divmod(within, self.coherent)
        pairs = self.groups[group]
        if within == 0:
            self.energy = np.zeros((len(pairs), TAPS), dtype=np.int64)
            self.terms_seen = np.zeros((len(pairs), TAPS), dtype=np.int64)
            self.group_first_period = period
        if part == 0:
            self.sums = [None] * len(pairs)

        for slot, (bin_index, block) in enumerate(pairs):
            correlations = self.correlations(pair_i, pair_q, period, bin_index, block)
            if self.coherent == 1:
                energy = term_energy(correlations, self.job.scale, self.job.mode == MODE_PILOT)
            else:
                self.sums[slot] = coherent_add(self.sums[slot], correlations, self.job.scale)
                if part != self.coherent - 1:
                    continue
                energy = coherent_energy(self.sums[slot])
            if term == 0:
                self.energy[slot] = energy
            else:
                self.energy[slot] = np.minimum(self.energy[slot] + energy, ENERGY_LIMIT)
            self.terms_seen[slot] += 1

        if within != self.group_periods - 1:
            return None
        self._cells(pairs)
        self.captures = (group + 1) * self.group_periods
        self.last_group_first_period = self.group_first_period
        self.group += 1
        return "group"

    def _cells(self, pairs):
        """Cells in the order they leave the accumulator: pair slot, then tap 0 to 63.

        A cell 2L or more above the job's first cell is a duplicate.
        """
        end = BLOCK * self.job.first_block + 2 * self.code.length
        for slot, (bin_index, block) in enumerate(pairs):
            for tap in range(TAPS):
                offset = BLOCK * block + TAPS - 1 - tap
                if offset >= end:
                    continue
                energy = int(self.energy[slot, TAPS - 1 - tap])
                self.floor_sum += energy
                self.floor_count += 1
                if energy > self.job.threshold:
                    self._enter(energy, bin_index, offset)

    def _enter(self, energy, bin_index, offset):
        place = 0
        while place < len(self.peaks) and self.peaks[place][0] >= energy:
            other_energy, other_bin, other_offset = self.peaks[place]
            same_replay = other_bin == bin_index and other_offset // BLOCK == offset // BLOCK
            if other_energy == energy and same_replay:
                # the order of cells within a replay decides this one
                self.ties += 1
            place += 1
        if place < PEAKS:
            self.peaks.insert(place, (energy, bin_index, offset))
            del self.peaks[PEAKS:]

    @property
    def finished(self):
        if self.group >= len(self.groups):
            return True
        return self.job.stop_on_detection and bool(self.peaks)

    def record(self):
        floor = self.floor_sum // self.floor_count if self.floor_count else 0
        job = self.job
        label = job.number if job.request is None else job.generation
        words = [
            label & 0xF | int(bool(self.peaks)) << 4,
            self.last_group_first_period,
            floor,
            self.captures,
        ]
        double = 2 * self.code.length
        for energy, bin_index, offset in self.peaks:
            words += [bin_index << 16 | offset % double, energy]
        words += [0] * (12 - len(words))
        return Record(RECORD_PEAKS, job.source, words)

    def outcome(self):
        """The handoff of a job that hands a channel off, or the stop of an undetected
        reacquisition; None for a host job without one."""
        job = self.job
        if job.handoff_channel is None:
            return None
        if not self.peaks:
            if job.request is None:
                return None
            return ChannelStop(job.source, job.generation, job.advances)
        _, bin_index, offset = self.peaks[0]
        last_period = self.last_group_first_period + self.group_periods - 1
        return Handoff(job.handoff_channel, job.generation, job.rate(bin_index),
                       offset % (2 * self.code.length), last_period, job.reference,
                       self.code.length, job.data_states, job.pilot_states, job.advances)


class Engine:
    """The acquisition engine as seen from the search window and the sample stream."""

    def __init__(self):
        self.staged = dict.fromkeys(STAGING, 0)
        self.capture_threshold = CAPTURE_THRESHOLD_RESET
        self.reacq_config = REACQ_CONFIG_RESET
        self.reacq_threshold = 0
        self.queue = deque()
        self.requests = deque()
        self.last_served = CHANNELS - 1
        self.channel_taken = False
        self.first_captures = {}
        self.actions = []
        self.pushes = 0
        self.run = None
        self.refused_seen = False
        self.skip_seen = False
        self.last_period = 0
        self.ties = 0
        self.finished_runs = []

        # capture under way
        self.capture_period = None
        self.capture_next = 0
        self.raw_i = None
        self.raw_q = None
        self.pair_i = None
        self.pair_q = None

    # host side

    def write(self, addr, data, code, generations=None):
        """Returns (error, events); an event is (record or None, interrupt bits).

        generations holds every channel's generation and advance count, which a push with
        auto handoff keeps.
        """
        events = []
        if addr in STAGING:
            self.staged[addr] = data & STAGING[addr]
            return False, events
        if addr == CAPTURE_THRESHOLD:
            self.capture_threshold = data & CAPTURE_THRESHOLD_MASK
            return False, events
        if addr == REACQ_CONFIG:
            if not reacq_config_legal(data):
                return True, events
            self.reacq_config = data & REACQ_CONFIG_MASK
            return False, events
        if addr == REACQ_THRESHOLD:
            self.reacq_threshold = data & MASK32
            return False, events
        if addr == JOB_PUSH:
            if len(self.queue) >= QUEUE_DEPTH:
                return True, events
            job = Job(self.staged, self.pushes & 0xF, generations)
            self.pushes += 1
            if job.refused(code.length):
                self.refused_seen = True
                events.append((None, 1 << IRQ_JOB_REFUSED))
                return False, events
            job.key = code_key(code)
            self.queue.append(job)
            if self.run is None:
                self._start_next(self.last_period, code, events)
            return False, events
        if addr == JOB_CANCEL:
            # a channel's reacquisition job and requests stay
            self.queue.clear()
            if self.run is not None and self.run.job.request is None:
                self.run = None
            self.refused_seen = False
            self.skip_seen = False
            if self.run is None:
                self._start_next(self.last_period, code, events)
            return False, events
        return True, events

    def read(self, addr):
        if addr in STAGING:
            return self.staged[addr], False
        if addr == CAPTURE_THRESHOLD:
            return self.capture_threshold, False
        if addr == REACQ_CONFIG:
            return self.reacq_config, False
        if addr == REACQ_THRESHOLD:
            return self.reacq_threshold, False
        if addr == JOB_STATUS:
            return self.status(), False
        return 0, True

    def status(self):
        value = len(self.queue)
        if self.run is not None:
            value |= STATUS_BUSY
        if self.skip_seen:
            value |= STATUS_SKIP
        if self.refused_seen:
            value |= STATUS_REFUSED
        return value

    # channel side

    def request(self, request, period, code):
        """A channel's reacquisition request, formed in the given period; returns events."""
        events = []
        self.requests.append(request.window(field(self.reacq_config, 3, 0), code.length))
        if self.run is None:
            self._start_next(period, code, events)
        return events

    def slot_free(self):
        """The engine holds one channel request that waits to be taken."""
        return not self.requests

    def retire(self, channel, advances, code):
        """Drops the requests and the job of a channel formed before its latest generation
        advance.

        The job stops without a record, and the next one starts as after a cancel.
        """
        events = []
        self.requests = deque(r for r in self.requests
                              if r.channel != channel or r.advances == advances)
        run = self.run
        if (run is not None and run.job.request is not None and run.job.source == channel
                and run.job.advances != advances):
            self.run = None
            self._start_next(self.last_period, code, events)
        return events

    def first_capture(self, channel, period):
        """Sets the period of the first capture of the channel's next reacquisition job."""
        self.first_captures[channel] = period & MASK32

    def _next_request(self):
        """The waiting request first in rotation after the channel served last."""
        request = min(self.requests,
                      key=lambda r: (r.channel - self.last_served - 1) % CHANNELS)
        self.requests.remove(request)
        self.last_served = request.channel
        return request

    def _start_next(self, period, code, events):
        """Starts the next job in the given period.

        A channel's request goes ahead of the queue, but a host job waiting at its head
        goes after at most one channel job.
        """
        while self.run is None:
            if self.requests and not (self.queue and self.channel_taken):
                self.channel_taken = True
                request = self._next_request()
                job = Job.reacquisition(request, self.reacq_config, self.reacq_threshold)
                if job.refused(code.length):
                    events.append((None, 1 << IRQ_JOB_REFUSED))
                    self.actions.append(ChannelStop(request.channel, request.generation,
                                                    request.advances))
                    continue
                first = self.first_captures.pop(request.channel, None)
                if first is not None and (first - period - 1) & MASK32 >= 1 << 31:
                    raise ModelError("a reacquisition job's first capture before it is taken")
                self.run = Run(job, period, code, first)
            elif self.queue:
                self.channel_taken = False
                job = self.queue.popleft()
                if code_key(code) != job.key:
                    raise ModelError("code registers written while a search job is queued")
                self.run = Run(job, period, code)
            else:
                return

    # sample side

    def frames(self, i, q, position, period, code):
        """Processed samples, in order, with their position and period; returns events."""
        events = []
        count = len(i)
        if not count:
            return events
        self.last_period = int(period[-1])
        starts = [int(k) for k in np.nonzero(np.asarray(position) == 0)[0] if k]
        bounds = [0] + starts + [count]
        for begin, end in zip(bounds[:-1], bounds[1:]):
            self._segment(np.asarray(i[begin:end], dtype=np.int64),
                          np.asarray(q[begin:end], dtype=np.int64), int(position[begin]),
                          int(period[begin]), code, events)
        return events

    def _segment(self, i, q, first, period, code, events):
        samples = 4 * code.length
        if first == 0:
            self.capture_period = period
            self.capture_next = 0
            self.raw_i = np.zeros(samples, dtype=np.int64)
            self.raw_q = np.zeros(samples, dtype=np.int64)
            self.pair_i = np.zeros(samples // 2, dtype=np.int64)
            self.pair_q = np.zeros(samples // 2, dtype=np.int64)
        if (self.capture_period != period or self.capture_next != first
                or len(self.raw_i) != samples):
            # a period not seen from its first sample gives no capture
            self.capture_period = None
            return
        end = first + len(i)
        self.raw_i[first:end] = i
        self.raw_q[first:end] = q
        self.capture_next = end

        low, high = first // 2, end // 2
        sum_i = self.raw_i[2 * low:2 * high:2] + self.raw_i[2 * low + 1:2 * high:2]
        sum_q = self.raw_q[2 * low:2 * high:2] + self.raw_q[2 * low + 1:2 * high:2]
        self.pair_i[low:high] = requantize(sum_i, self.capture_threshold)
        self.pair_q[low:high] = requantize(sum_q, self.capture_threshold)
        if end == samples:
            self.capture_period = None
            self._capture_done(period, self.pair_i, self.pair_q, code, events)

    def _capture_done(self, period, pair_i, pair_q, code, events):
        run = self.run
        if run is None:
            return
        if code_key(code) != run.key:
            raise ModelError("code registers written while a search job runs")
        if run.capture(period, pair_i, pair_q) is None or not run.finished:
            return
        self.ties += run.ties
        self.finished_runs.append(run)
        events.append((run.record(), 1 << IRQ_SEARCH_DONE))
        outcome = run.outcome()
        if outcome is not None:
            self.actions.append(outcome)
        self.run = None

        # the job ends while the next period is captured
        self._start_next((period + 1) & MASK32, code, events)

    def take_actions(self):
        """Returns and clears the handoffs and stops for the sequencer."""
        actions, self.actions = self.actions, []
        return actions


def reacq_config_legal(value):
    return (1 <= field(value, 3, 0) <= MAX_REACQ_BLOCKS and field(value, 15, 8) >= 1
            and 1 <= field(value, 22, 16) <= MAX_COHERENT)


def reacq_config(blocks=2, terms=1, coherent=10, scale=0):
    return blocks | terms << 8 | coherent << 16 | scale << 24


def job_writes(first_bin=0, bin_count=1, bin_step=0, first_block=0, block_count=1, replays=1,
               terms=1, coherent=1, threshold=MASK32, mode=MODE_DUAL, stop=False, nh_phase=0,
               scale=0, reference=0, data_states=(0, 0), pilot_states=(0, 0),
               auto_handoff=False, channel=0):
    """(address, data) writes that stage a job."""
    return [
        (JOB_BINS, (first_bin & 0xFFFF) | bin_count << 16),
        (JOB_BIN_STEP, bin_step),
        (JOB_BLOCKS, first_block | block_count << 16),
        (JOB_COUNTS, replays | terms << 8 | coherent << 16),
        (JOB_THRESHOLD, threshold),
        (JOB_CONTROL, mode | int(stop) << 4 | int(auto_handoff) << 5 | channel << 8
         | nh_phase << 16 | scale << 24),
        (JOB_DATA_STATES, data_states[0] | data_states[1] << 16),
        (JOB_PILOT_STATES, pilot_states[0] | pilot_states[1] << 16),
        (JOB_REFERENCE, reference & MASK32),
    ]


def code_phase_for(start, doppler, length, sample):
    """Signal code phase at sample 0 that puts chip 0 on half chip start of the capture
    beginning at the given sample."""
    chips = (10.23e6 + doppler / 115) * sample / 40.92e6
    return (-start / 2 - chips) % length

#!/usr/bin/env python3
"""Stimulus and expected dumps, events and TIC items for the lane testbench."""

import argparse
import random
import sys
from pathlib import Path

import numpy as np

REPOSITORY = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPOSITORY / "dv" / "model"))

from dgnmodel.code import L5_FIRST_TAPS, L5_SECOND_TAPS  # noqa: E402
from dgnmodel.lane import CodeSetup, Lane  # noqa: E402

OP_ARM = 0
OP_STOP = 1
OP_RATE = 2
OP_HALF_DUMP = 3
OP_SECONDARY = 4
OP_SPACING = 5

EVENT_START = 0
EVENT_MISSED = 1
EVENT_LATE = 2

KIND_CONTROL = 0
KIND_LOOP = 1
KIND_HOLD = 2
KIND_RELEASE = 3

CHANNELS = 8
LENGTH = 100
SHORT_CYCLE = 77
SAMPLES = 4 * LENGTH
FIRST_PERIOD = 0xFFFA
NOMINAL = 1 << 30

# frames an operation may take before the stimulus assumes it has landed
DEADLINE_FRAMES = 12

MASK32 = 0xFFFFFFFF


class Block:
    """Processed samples as the model's lanes read them."""

    def __init__(self, i, q, tic_index, first_sample):
        count = len(i)
        counter = np.arange(count, dtype=np.int64) + first_sample
        self.i = np.asarray(i, dtype=np.int64)
        self.q = np.asarray(q, dtype=np.int64)
        self.position = counter % SAMPLES
        self.period = (counter // SAMPLES) & 0xFFFF
        self.tic_index = np.asarray(sorted(tic_index), dtype=np.int64)


def arm_passed(period, position, arm_period, arm_position):
    difference = (period - arm_period) & 0xFFFF
    return 1 <= difference <= 32767 or (difference == 0 and position >= arm_position)


class Channel:

    def __init__(self, index):
        self.index = index
        self.generation = 0
        self.lane = None
        self.armed = None
        self.latest_epoch = None
        self.latest_epoch_sample = None


class LaneScenario:

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []
        self.sample_of_line = []
        self.samples_i = []
        self.samples_q = []
        self.tics = set()
        self.ops = []
        self.channels = [Channel(c) for c in range(CHANNELS)]
        self.code = CodeSetup(
            data_taps=L5_FIRST_TAPS | L5_SECOND_TAPS << 16,
            pilot_taps=0x1C21 | 0x0B35 << 16,
            length=LENGTH,
            short_cycle=SHORT_CYCLE,
            sec_data=0x2B0,
            sec_data_length=10,
            sec_pilot=0x72B20,
            sec_pilot_length=20,
        )
        self.first_sample = FIRST_PERIOD * SAMPLES

    # stream

    def frames(self, count):
        for _ in range(count):
            self.sample_of_line.append(len(self.samples_i))
            self.samples_i.append(self.rng.randint(-8, 7))
            self.samples_q.append(self.rng.randint(-8, 7))
            self.lines.append(True)

    def gap(self, count):
        for _ in range(count):
            self.sample_of_line.append(None)
            self.lines.append(False)

    def until(self, period, position):
        """Frames up to and including the sample at (period, position) relative to the start."""
        target = period * SAMPLES + position
        while len(self.samples_i) <= target:
            self.frames(1)

    def pulse_tic(self):
        self.tics.add(len(self.samples_i))
        self.frames(1)

    def now(self):
        """(period, position) of the next sample."""
        count = len(self.samples_i)
        return divmod(count, SAMPLES)

    # operations, placed after the last line and applied by the model there

    def _op(self, kind, fields):
        line = len(self.lines) - 1
        self.ops.append((line, kind, fields, len(self.samples_i)))

    def arm(self, channel, generation, carrier, code, code_phase, data_states, pilot_states,
            data_index, pilot_index, arm_period, arm_position, spacing):
        self._op(KIND_CONTROL, dict(op=OP_ARM, channel=channel, generation=generation,
                                    carrier=carrier, code=code, code_phase=code_phase,
                                    data_states=data_states, pilot_states=pilot_states,
                                    secondary=data_index | pilot_index << 5,
                                    arm=(arm_period & 0xFFFF) << 16 | arm_position,
                                    spacing=spacing, half=0, mask=0, period=0))

    def control(self, op, channel, generation, carrier=None, code=None, half=0, spacing=None,
                secondary=None, mask=0, period=0):
        fields = dict(op=op, channel=channel, generation=generation,
                      carrier=self.rng.getrandbits(32) if carrier is None else carrier,
                      code=self.rng.getrandbits(32) if code is None else code,
                      code_phase=self.rng.getrandbits(32),
                      data_states=self.rng.getrandbits(26),
                      pilot_states=self.rng.getrandbits(26),
                      secondary=self.rng.getrandbits(10) if secondary is None else secondary,
                      arm=self.rng.getrandbits(32),
                      spacing=self.rng.getrandbits(5) if spacing is None else spacing,
                      half=half, mask=mask, period=period & 0xFFFF)
        self._op(KIND_CONTROL, fields)

    def loop_rate(self, channel, generation, carrier, code, period):
        self._op(KIND_LOOP, dict(channel=channel, generation=generation, carrier=carrier,
                                 code=code, period=period & 0xFFFF))

    def hold(self, on):
        self._op(KIND_HOLD, dict(hold=int(on)))

    def release(self, channel, offset):
        """Ends the hold offset clocks into the frame of the channel's next epoch."""
        self._op(KIND_RELEASE, dict(channel=channel, offset=offset))

    # model

    def run(self):
        block = Block(self.samples_i, self.samples_q, self.tics, self.first_sample)
        self.block = block
        self.dumps = []
        self.events = []
        self.tic_items = {}
        self.lates = 0
        self.holds = 0
        self.held = None
        self.release_channel = None

        total = len(self.samples_i)
        ops = sorted(self.ops, key=lambda op: op[3])
        cursor = 0
        for line, kind, fields, at_sample in ops:
            self._advance(cursor, at_sample)
            cursor = at_sample
            self._apply(kind, fields, at_sample)
            self._check_window(line, kind, fields, at_sample)
        self._advance(cursor, total)

    def _advance(self, begin, end):
        """Runs every channel over samples begin to end-1, starting armed ones on time."""
        k = begin
        while k < end:
            stop = end
            for channel in self.channels:
                if channel.armed is not None and channel.armed > k:
                    stop = min(stop, channel.armed)
            for tic in self.block.tic_index:
                if k <= tic < stop:
                    self.tic_items.setdefault(int(tic), {})
            for channel in self.channels:
                if channel.armed is not None and channel.armed == k:
                    channel.armed = None
                    self.events.append((EVENT_START, channel.index, channel.generation))
                    channel.latest_epoch = None
                if channel.lane is not None and channel.armed is None:
                    channel.lane.run(self.block, k, stop, self)
            k = stop

    # listener for the model's lanes

    def epoch(self, lane, k, dump):
        channel = lane.owner
        channel.latest_epoch = dump.period
        channel.latest_epoch_sample = k
        entry = [channel.index, dump, 0]
        self.dumps.append(entry)
        if self.held is not None:
            self.held.setdefault(channel.index, []).append(entry)
            if self.release_channel == channel.index:
                self.release_channel = None
                self._close_hold()

    def tic(self, lane, k, fields):
        self.tic_items.setdefault(k, {})[lane.owner.index] = fields

    def _apply(self, kind, fields, at_sample):
        if kind == KIND_HOLD:
            if fields["hold"] and self.held is None:
                self.holds += 1
                self.held = {}
            elif not fields["hold"] and self.held is not None:
                self._close_hold()
            return
        if kind == KIND_RELEASE:
            if self.held is None:
                raise ValueError("release without a hold")
            self.release_channel = fields["channel"]
            return
        channel = self.channels[fields["channel"]]
        if kind == KIND_LOOP:
            if channel.lane is not None and fields["generation"] == channel.generation:
                channel.lane.set_pending(fields["carrier"], fields["code"])
                if channel.latest_epoch != fields["period"]:
                    self.lates += 1
                    self.events.append((EVENT_LATE, channel.index, channel.generation))
            return

        op = fields["op"]
        if op in (OP_ARM, OP_STOP):
            self._cancel_held(channel.index, op)
        if op == OP_ARM:
            channel.generation = fields["generation"]
            channel.lane = None
            channel.armed = None
            period, position = divmod(self.first_sample + at_sample - 1, SAMPLES)
            arm_period = fields["arm"] >> 16
            arm_position = fields["arm"] & 0xFFFF
            if arm_passed(period & 0xFFFF, position, arm_period, arm_position):
                self.events.append((EVENT_MISSED, channel.index, channel.generation))
                return
            start = self._arm_sample(at_sample, arm_period, arm_position)
            data = fields["data_states"]
            pilot = fields["pilot_states"]
            lane = Lane(self.code, fields["spacing"], channel.generation, fields["carrier"],
                        fields["code"], fields["code_phase"],
                        (data & 0x1FFF) | (data >> 13) << 16,
                        (pilot & 0x1FFF) | (pilot >> 13) << 16,
                        fields["secondary"] & 0x1F, fields["secondary"] >> 5)
            lane.owner = channel
            channel.lane = lane
            channel.armed = start
        elif op == OP_STOP:
            channel.lane = None
            channel.armed = None
        elif op == OP_RATE:
            if channel.lane is not None and fields["generation"] == channel.generation:
                channel.lane.set_pending(fields["carrier"], fields["code"])
        elif op == OP_SECONDARY:
            # recorded on time only, so the late path is not modelled here
            if channel.lane is not None and fields["generation"] == channel.generation:
                if channel.latest_epoch != fields["period"]:
                    raise ValueError("SECONDARY of channel %d names an older epoch"
                                     % channel.index)
                data = fields["secondary"] & 0x1F if fields["mask"] & 1 else None
                pilot = fields["secondary"] >> 5 if fields["mask"] & 2 else None
                channel.lane.set_index(data, pilot)
        elif op == OP_SPACING:
            if channel.lane is not None and fields["generation"] == channel.generation:
                channel.lane.spacing = fields["spacing"]

    def _close_hold(self):
        """Marks the held dumps that may be lost with the number of the hold.

        A dump can only be lost when delivery is held past the channel's next
        epoch, so a channel with a single epoch in the hold loses nothing.
        """
        for entries in self.held.values():
            if len(entries) > 1:
                for entry in entries:
                    entry[2] = self.holds
        self.held = None

    def _cancel_held(self, index, op):
        """A stop cancels the channel's held dump. After a possible loss, or on a handoff,
        the outcome is left open, so the scenario may not place the command there."""
        if self.held is None or not self.held.get(index):
            return
        entries = self.held.pop(index)
        if op == OP_ARM or len(entries) > 1:
            raise ValueError("command to channel %d meets held dumps whose fate is open" % index)
        for entry in entries:
            self.dumps.remove(entry)

    def _arm_sample(self, at_sample, arm_period, arm_position):
        k = at_sample
        while True:
            period, position = divmod(self.first_sample + k, SAMPLES)
            if (period & 0xFFFF) == arm_period and position == arm_position:
                return k
            k += 1
            if k - at_sample > 32768 * SAMPLES:
                raise ValueError("arm time out of reach")

    def _check_window(self, line, kind, fields, at_sample):
        """The outcome must not depend on where inside its deadline the operation lands."""
        last = self._sample_at_line(line + DEADLINE_FRAMES)
        if kind == KIND_RELEASE:
            channel = self.channels[fields["channel"]]
            if channel.lane is None or self._epoch_in(channel, range(at_sample - 1, last + 1)):
                raise ValueError("release at line %d too close to an epoch" % line)
            return
        if kind == KIND_HOLD:
            window = range(at_sample - 1, last + 1)
            for channel in self.channels:
                if channel.lane is not None and self._epoch_in(channel, window):
                    raise ValueError("dump hold at line %d meets an epoch" % line)
            return
        channel = self.channels[fields["channel"]]
        window = range(at_sample - 1, last + 1)
        for tic in self.tics:
            if tic in window:
                raise ValueError("operation at line %d meets a TIC" % line)
        if channel.armed is not None and channel.armed <= last:
            raise ValueError("operation at line %d arms too close" % line)
        if channel.lane is not None and self._epoch_in(channel, window):
            raise ValueError("operation at line %d meets an epoch of channel %d"
                             % (line, channel.index))

    def _sample_at_line(self, line):
        line = min(line, len(self.lines) - 1)
        while line > 0 and self.sample_of_line[line] is None:
            line -= 1
        sample = self.sample_of_line[line]
        return 0 if sample is None else sample

    @staticmethod
    def _epoch_in(channel, window):
        lane = channel.lane
        if lane.code_rate == 0 or channel.armed is not None:
            return False
        need = (lane.code.length - lane.chip) * (1 << 32) - lane.fraction
        first = window.start + 1 + (-(-need // lane.code_rate) - 1)
        return first in window or channel.latest_epoch_sample in window

    # files

    def write(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        code = self.code
        with open(folder / "setup.hex", "w") as out:
            out.write("%x %x %x %x %x %x %x %x %x %x\n" % (
                code.data_taps & 0x1FFF, code.data_taps >> 16, code.pilot_taps & 0x1FFF,
                code.pilot_taps >> 16, code.length, code.short_cycle, code.sec_data,
                code.sec_data_length, code.sec_pilot, code.sec_pilot_length))
            out.write("%d\n" % self.lates)

        with open(folder / "frames.hex", "w") as out:
            for line, valid in enumerate(self.lines):
                if not valid:
                    out.write("0 0 0 0 0 0\n")
                    continue
                k = self.sample_of_line[line]
                out.write("1 %x %x %x %x %x\n" % (
                    self.samples_i[k] & 0xF, self.samples_q[k] & 0xF, int(k in self.tics),
                    self.block.position[k], self.block.period[k]))

        with open(folder / "ops.txt", "w") as out:
            for line, kind, fields, _ in self.ops:
                deadline = line + DEADLINE_FRAMES
                if kind == KIND_CONTROL:
                    out.write("%d %d %d %x %x %x %x %x %x %x %x %x %x %x %x %x %x\n" % (
                        line, deadline, kind, fields["op"], fields["channel"],
                        fields["generation"], fields["carrier"] & MASK32,
                        fields["code"] & MASK32, fields["code_phase"], fields["data_states"],
                        fields["pilot_states"], fields["secondary"], fields["arm"],
                        fields["spacing"], fields["half"], fields["mask"], fields["period"]))
                elif kind == KIND_LOOP:
                    out.write("%d %d %d %x %x %x %x %x\n" % (
                        line, deadline, kind, fields["channel"], fields["generation"],
                        fields["carrier"] & MASK32, fields["code"] & MASK32,
                        fields["period"]))
                elif kind == KIND_RELEASE:
                    out.write("%d 0 %d %x %x\n" % (line, kind, fields["channel"],
                                                    fields["offset"]))
                else:
                    out.write("%d %d %d %x\n" % (line, deadline, kind, fields["hold"]))

        with open(folder / "dumps.hex", "w") as out:
            for index, dump, hold in self.dumps:
                packed = 0
                for slot, value in enumerate(dump.sums):
                    packed |= (value & 0x3FFFFF) << (22 * slot)
                out.write("%x %x %x %066x %x %x %x %x %x %x %x\n" % (
                    index, dump.generation, int(dump.half), packed,
                    int(dump.data_chip < 0), int(dump.pilot_chip < 0), dump.data_index,
                    dump.pilot_index, dump.position, dump.period & 0xFFFF, hold))

        with open(folder / "events.hex", "w") as out:
            for kind, index, generation in self.events:
                out.write("%x %x %x\n" % (kind, index, generation & 0xF))

        with open(folder / "tics.hex", "w") as out:
            for k in sorted(self.tic_items):
                items = self.tic_items[k]
                for index in range(CHANNELS):
                    fields = items.get(index)
                    last = int(index == CHANNELS - 1)
                    if fields is None:
                        out.write("%x 0 %x 0 0 0 0 0 0 0 0\n" % (index, last))
                    else:
                        out.write("%x 1 %x %x %x %x %x %x %x %x %x\n" % (
                            index, last, fields.chip, fields.fraction, fields.phase,
                            fields.cycles & MASK32, fields.data_index, fields.pilot_index,
                            fields.symbols, fields.generation))


def doppler_rates(rng, hertz):
    """Carrier and code rates for a Doppler in Hz at 40.92 Msps."""
    carrier = int(round(hertz / 40.92e6 * (1 << 32)))
    code = NOMINAL + int(round(hertz / 115 / 40.92e6 * (1 << 32)))
    return carrier, code


def build(seed):
    scenario = LaneScenario(seed)
    rng = scenario.rng
    generation = [0] * CHANNELS
    spacings = [0] * CHANNELS

    def arm(channel, period, position, hertz, spacing=None):
        generation[channel] = (generation[channel] + 1) & 0xF
        carrier, code = doppler_rates(rng, hertz)
        spacings[channel] = rng.randint(4, 16) if spacing is None else spacing
        scenario.arm(channel, generation[channel], carrier, code, rng.getrandbits(32),
                     rng.getrandbits(26) | 1, rng.getrandbits(26) | 1, rng.randrange(10),
                     rng.randrange(20), (FIRST_PERIOD + period) & 0xFFFF, position,
                     spacings[channel])

    def other_spacing(channel):
        return rng.choice([value for value in range(4, 17) if value != spacings[channel]])

    # channels start in period 1, epochs early in the period
    scenario.frames(20)
    for channel in range(6):
        arm(channel, 1, 10 + 25 * channel, rng.uniform(-5000, 5000))
        scenario.frames(15)

    # channel 6 is armed while the front end is silent
    scenario.gap(60)
    arm(6, 2, 170, 2500.0)
    scenario.gap(60)

    scenario.until(1, 250)
    scenario.pulse_tic()

    # rates on both ports, in the quiet part of the period
    scenario.until(2, 260)
    carrier, code = doppler_rates(rng, 1500.0)
    scenario.control(OP_RATE, 0, generation[0], carrier, code)
    scenario.frames(20)
    scenario.loop_rate(1, generation[1], *doppler_rates(rng, -800.0), FIRST_PERIOD + 2)
    scenario.frames(20)

    # a stale generation on both ports is dropped
    scenario.control(OP_RATE, 2, (generation[2] + 1) & 0xF, 0x7FFFFFFF, 0)
    scenario.frames(20)
    scenario.loop_rate(3, (generation[3] - 1) & 0xF, 0x7FFFFFFF, 0, FIRST_PERIOD + 2)
    scenario.frames(20)

    # a late loop rate names an older epoch
    scenario.loop_rate(4, generation[4], *doppler_rates(rng, 300.0), FIRST_PERIOD + 1)
    scenario.frames(20)
    scenario.control(OP_HALF_DUMP, 5, generation[5], half=0)

    # indices recorded on time, then a RATE on the control port whose header names an older
    # epoch, which must leave the recorded indices alone
    scenario.frames(5)
    scenario.control(OP_SECONDARY, 0, generation[0], secondary=3 | 7 << 5, mask=3,
                     period=FIRST_PERIOD + 2)
    scenario.frames(5)
    scenario.control(OP_RATE, 0, generation[0], *doppler_rates(rng, 1400.0),
                     period=FIRST_PERIOD + 1)

    scenario.until(3, 300)
    scenario.pulse_tic()

    # handoff of a running channel and an arm time already passed
    scenario.until(4, 240)
    arm(2, 5, 60, -3000.0)
    scenario.frames(20)
    arm(7, 2, 100, 0.0)

    # stop with a dump pending
    scenario.until(4, 380)
    scenario.hold(True)
    scenario.until(5, 240)
    scenario.control(OP_STOP, 3, generation[3])
    scenario.frames(20)
    scenario.hold(False)

    # a stop in a silent stretch, then a restart of the same channel
    scenario.until(6, 300)
    scenario.gap(40)
    scenario.control(OP_STOP, 5, generation[5])
    scenario.gap(20)
    # a new early-late spacing from the next sample, and one with a stale generation
    scenario.control(OP_SPACING, 0, generation[0], spacing=other_spacing(0))
    scenario.gap(20)
    scenario.control(OP_SPACING, 1, (generation[1] + 1) & 0xF, spacing=other_spacing(1))
    scenario.gap(20)
    arm(5, 8, 30, 4200.0)
    scenario.gap(40)

    # overruns: the dump bank is held over two epochs of every channel
    scenario.until(7, 380)
    scenario.hold(True)
    scenario.until(9, 300)
    scenario.hold(False)

    scenario.until(10, 320)
    scenario.pulse_tic()

    # dump reads swept over the slot of channel 6's epoch, while channel 5's dump holds the
    # output and only the two run
    scenario.until(12, 330)
    for channel in (0, 1, 2, 4):
        scenario.control(OP_STOP, channel, generation[channel])
        scenario.frames(15)
    for offset in range(CHANNELS + 2):
        scenario.until(13 + 2 * offset, 380)
        scenario.hold(True)
        scenario.until(14 + 2 * offset, 250)
        scenario.release(6, offset)
    scenario.until(34, 330)
    scenario.run()
    return scenario


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    scenario = build(arguments.seed)
    scenario.write(arguments.folder)
    print("lane stimulus: %d lines, %d operations, %d dumps (%d may be lost), %d events, "
          "%d tic frames" % (len(scenario.lines), len(scenario.ops), len(scenario.dumps),
                             sum(1 for entry in scenario.dumps if entry[2]),
                             len(scenario.events), len(scenario.tic_items)))


if __name__ == "__main__":
    main()

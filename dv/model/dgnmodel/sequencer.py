from . import records
from .lane import Lane, ModelError, SlowLane
from .loop import LoopState
from .regs import (ARM_TIME, ARMED, CARRIER_AIDING, CARRIER_COEF0, CHANNEL_STORAGE, CODE_AIDING,
                   CONFIG, IDLE, INIT_CARRIER_RATE, INIT_CODE_PHASE, INIT_CODE_RATE,
                   INIT_DATA_STATES, INIT_PILOT_STATES, INIT_SECONDARY, MASK32, RATE_CARRIER,
                   STATUS_INTERVAL, TRACK, TRACK_DUAL_CUSUM, Config, config_legal, s32,
                   wrap32)


class NotBuiltError(Exception):
    """A scenario selects a unit that is not built yet."""


class Channel:

    def __init__(self, index):
        self.index = index
        self.regs = {offset: reset for offset, (_, reset) in CHANNEL_STORAGE.items()}
        self.state = IDLE
        self.generation = 0
        self.missed_arm = False
        self.loop_late = False
        self.loop = LoopState()
        self.lane = None
        self.config = None
        self.arm_position = 0
        self.arm_period = 0
        self.init_carrier = 0
        self.init_code = 0
        self.status_rates = (0, 0)
        self.clear_interval()

    def clear_interval(self):
        self.aligned = False
        self.interval_count = 0
        self.coherent = [0] * 12
        self.jobs = 0

    def status_word(self):
        return (self.state | self.generation << 4 | int(self.missed_arm) << 9
                | int(self.loop_late) << 10)

    def status_record(self, carrier_rate, code_rate, period=None):
        """A status record of the current state; its rates are kept for a later Idle."""
        self.status_rates = (carrier_rate & MASK32, code_rate & MASK32)
        return records.status(self.index, self.state, self.generation, carrier_rate,
                              code_rate, period=period, missed_arm=self.missed_arm,
                              loop_late=self.loop_late)

    def idle_record(self):
        return self.status_record(*self.status_rates)

    def coefficients(self):
        return [s32(self.regs[CARRIER_COEF0 + 4 * j]) for j in range(6)]

    # host commands

    def handoff(self, block, code_setup, slow):
        """Carries out a handoff; returns the records it emits."""
        if not config_legal(self.regs[CONFIG]):
            raise ModelError("a handoff with the reset CONFIG, whose SPACING and TP are illegal")
        config = Config(self.regs[CONFIG])
        if config.start_pullin:
            raise NotBuiltError("pull-in is not built (CONFIG START_PULLIN)")
        if config.track_mode == TRACK_DUAL_CUSUM:
            raise NotBuiltError("dual carrier with CUSUM is not built (TRACK_MODE 1)")

        self.generation = (self.generation + 1) & 0xF
        self.lane = None
        self.clear_interval()
        self.config = config
        self.missed_arm = False
        self.loop_late = False
        arm = self.regs[ARM_TIME]
        self.arm_position = arm & 0xFFFF
        self.arm_period = arm >> 16
        self.init_carrier = s32(self.regs[INIT_CARRIER_RATE])
        self.init_code = self.regs[INIT_CODE_RATE]
        self.loop.init(self.init_carrier, self.init_code, block.code_nominal,
                       config.carrier_aided)
        emitted = []

        self.state = ARMED
        emitted.append(self.status_record(self.init_carrier, self.init_code))
        if block.arm_passed(self.arm_position, self.arm_period):
            self.state = IDLE
            self.missed_arm = True
            emitted.append(self.idle_record())
            return emitted, True

        secondary = self.regs[INIT_SECONDARY]
        lane_class = SlowLane if slow else Lane
        self.lane = lane_class(code_setup, config.spacing, self.generation, self.init_carrier,
                               self.init_code, self.regs[INIT_CODE_PHASE],
                               self.regs[INIT_DATA_STATES], self.regs[INIT_PILOT_STATES],
                               secondary & 0x1F, (secondary >> 8) & 0x1F)
        self.lane.channel = self
        return emitted, False

    def stop(self):
        self.generation = (self.generation + 1) & 0xF
        emitted = []
        if self.state != IDLE:
            self.state = IDLE
            emitted.append(self.idle_record())
        self.lane = None
        self.clear_interval()
        return emitted

    def rate_write(self, code_rate):
        if self.lane is not None:
            self.lane.set_pending(s32(self.regs[RATE_CARRIER]), code_rate)

    def commit_aiding(self):
        self.loop.carrier_aiding = s32(self.regs[CARRIER_AIDING])
        self.loop.code_aiding = s32(self.regs[CODE_AIDING])

    # lane events

    def start(self, period):
        self.state = TRACK
        return self.status_record(self.init_carrier, self.init_code, period=period)

    def epoch(self, dump, code_nominal):
        """Sequencer work for one full-period dump; returns records."""
        if dump.generation != self.generation or self.state != TRACK:
            return []
        config = self.config
        tp = config.tp
        data_periods = min(tp, 10)
        if not self.aligned:
            if dump.data_index % data_periods:
                return []
            self.aligned = True
            self.interval_count = 0
            self.coherent = [0] * 12

        self.interval_count += 1
        for j in range(6):
            self.coherent[j] = wrap32(self.coherent[j] + dump.pilot_chip * dump.sums[j])
        if self.interval_count > tp - data_periods:
            for j in range(6, 12):
                self.coherent[j] = wrap32(self.coherent[j] + dump.data_chip * dump.sums[j])
        if self.interval_count < tp:
            return []

        sums = self.coherent
        self.coherent = [0] * 12
        self.interval_count = 0
        emitted = []
        if config.records:
            emitted.append(records.correlation(self.index, dump.period, dump.position, tp,
                                               self.generation, dump.data_index,
                                               dump.pilot_index, sums))
        if config.loop:
            carrier_rate, code_rate, _, _ = self.loop.job(sums, self.coefficients(),
                                                          code_nominal, config)
            self.lane.set_pending(carrier_rate, code_rate)
            # a job count at or past a lowered interval reports at once
            self.jobs += 1
            interval = self.regs[STATUS_INTERVAL] & 0xFFFF
            if not interval:
                self.jobs = 0
            elif self.jobs >= interval:
                self.jobs = 0
                emitted.append(self.status_record(carrier_rate, code_rate, period=dump.period))
        return emitted

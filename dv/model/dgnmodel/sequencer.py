from . import records
from .engine import Reacquisition
from .lane import Lane, ModelError, SlowLane
from .loop import DPI, PPI, Cn0, Cusum, LockDetector, LoopState, lock_hit
from .regs import (ARM_TIME, ARMED, CARRIER_AIDING, CARRIER_COEF0, CHANNEL_STORAGE, CN0_CONFIG,
                   CODE_AIDING, CONFIG, CUSUM_DRIFT, CUSUM_THRESHOLD, FALLBACK_CODE_ONLY,
                   FALLBACK_PULLIN, FALLBACK_REACQUIRE, FALLBACK_STOP, REACQUIRE, FLL_COEF, IDLE, INIT_CARRIER_RATE,
                   INIT_CODE_PHASE, INIT_CODE_RATE, INIT_DATA_STATES, INIT_PILOT_STATES,
                   INIT_SECONDARY, IRQ_LOCK_CHANGE, IRQ_STATE_CHANGE, LOCK_CONFIG, MASK32, NH_SYNC,
                   PULLIN, PULLIN_COEF0, PULLIN_COEF1, PULLIN_CONFIG, RATE_CARRIER, RUNNING,
                   STATUS_INTERVAL, SYNC_CONFIG, SYNC_THRESHOLD, TRACK, TRACK_CODE_ONLY,
                   Cn0Config, Config, LockConfig, PullinConfig, SyncConfig, config_legal, s32,
                   wrap32)
from .code import split_pair
from .sync import SecondarySearch

STATE_IRQ = 1 << IRQ_STATE_CHANGE
LOCK_IRQ = 1 << IRQ_LOCK_CHANGE


class NotBuiltError(Exception):
    """A scenario selects a unit that is not built yet."""


class Component:
    """NH sync progress of one secondary code component."""

    def __init__(self, code, length, inverted=False):
        self.search = SecondarySearch(code, length)
        self.accepted = False
        self.taken = False
        self.inverted = inverted

    @property
    def done(self):
        return self.accepted and self.taken


class Channel:

    def __init__(self, index, engine_built=True):
        self.index = index
        self.engine_built = engine_built
        self.request = None
        self.requested = False
        self.start_pullin = False
        self.regs = {offset: reset for offset, (_, reset) in CHANNEL_STORAGE.items()}
        self.state = IDLE
        self.generation = 0
        self.advances = 0
        self.missed_arm = False
        self.loop_late = False
        self.loop = LoopState()
        self.lock = LockDetector()
        self.cn0 = Cn0()
        self.cusum = Cusum()
        self.lane = None
        self.config = None
        self.mode = 0
        self.arm_position = 0
        self.arm_period = 0
        self.init_carrier = 0
        self.init_code = 0
        self.status_rates = (0, 0)
        self.reacquire_carrier = 0
        self.coast_jobs = 0
        self.job_samples = None
        self.clear_sync()
        self.clear_interval()
        self.jobs = 0

    def clear_interval(self):
        """Coherent sums, soft symbols and the pull-in and NH sync progress."""
        self.aligned = False
        self.interval_count = 0
        self.coherent = [0] * 12
        self.symbol_sum = 0
        self.symbol_next = None
        self.symbol_records = 0
        self.pullin_jobs = 0
        self.half = None
        self.components = None
        self.skip_period = False
        self.in_flight = None
        self.in_flight_emitted = False

    def clear_sync(self):
        self.inverted = False
        self.pilot_synced = False
        self.data_synced = False

    def _advance(self):
        """Advances the generation; advances counts every one, so a wrap is never missed."""
        self.generation = (self.generation + 1) & 0xF
        self.advances += 1

    def status_word(self):
        return (self.state | self.generation << 4 | int(self.lock.locked) << 8
                | int(self.missed_arm) << 9 | int(self.loop_late) << 10
                | int(self.inverted) << 11 | int(self.pilot_synced) << 12
                | int(self.data_synced) << 13)

    def status_record(self, carrier_rate, code_rate, period=None):
        """A status record of the current state; its rates are kept for a later Idle."""
        self.status_rates = (carrier_rate & MASK32, code_rate & MASK32)
        return records.status(self.index, self.state, self.generation, carrier_rate,
                              code_rate, period=period, lock=self.lock.locked,
                              missed_arm=self.missed_arm, loop_late=self.loop_late,
                              cn0=self.cn0.estimate)

    def idle_record(self):
        return self.status_record(*self.status_rates)

    def coefficients(self):
        return [s32(self.regs[CARRIER_COEF0 + 4 * j]) for j in range(6)]

    def pending_rates(self):
        return self.lane.pending_carrier, self.lane.pending_code

    # host commands

    def handoff(self, block, code_setup, slow, pullin=False):
        """Carries out a handoff; returns the records it emits and the missed arm flag.

        An automatic handoff sets pullin, which starts the channel in Pull-in whatever
        START_PULLIN holds.
        """
        if not config_legal(self.regs[CONFIG]):
            raise ModelError("a handoff with an illegal CONFIG")
        config = Config(self.regs[CONFIG])
        self.start_pullin = pullin or config.start_pullin

        self._advance()
        self._drop_lane()
        self.clear_interval()
        self.clear_sync()
        self.jobs = 0
        self.lock = LockDetector()
        self.cn0 = Cn0()
        self.cusum.clear()
        self.config = config
        self.mode = config.track_mode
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
        self._advance()
        emitted = []
        self.lock.locked = False
        self.lock.clear_runs()
        if self.state != IDLE:
            self.state = IDLE
            emitted.append(self.idle_record())
        self._drop_lane()
        self.clear_interval()
        return emitted

    def mode_change(self):
        """COMMAND 3; returns (record, interrupt bits) pairs."""
        if self.state not in RUNNING:
            return []
        config = Config(self.regs[CONFIG])
        skip = self.lane.period_open
        if (self.in_flight is not None and self.job_samples is not None
                and self.lane.since_epoch <= self.job_samples):
            self._withdraw()
        self.config = config
        self.lane.spacing = config.spacing
        irq = self._restart()
        # the period under way mixes both modes, so its dumps are not used
        self.skip_period = skip
        if config.start_pullin:
            return self._enter_pullin(None, *self.pending_rates(), irq)
        self.mode = config.track_mode
        return self._enter(TRACK, None, *self.pending_rates(), irq)

    def jobs_ended(self):
        """The samples are held behind the latest epoch until its job has ended, so a
        fallback that the job decided comes before the next period, whose dumps are kept."""
        if self.lane is not None and self.skip_period and not self.lane.period_open:
            self.skip_period = False

    def rate_write(self, code_rate):
        """RATE_CODE; the written rates are the latest, so the next status record shows them."""
        if self.lane is not None:
            self.lane.set_pending(s32(self.regs[RATE_CARRIER]), code_rate)
            self.status_rates = (self.regs[RATE_CARRIER] & MASK32, code_rate & MASK32)

    def commit_aiding(self):
        self.loop.carrier_aiding = s32(self.regs[CARRIER_AIDING])
        self.loop.code_aiding = s32(self.regs[CODE_AIDING])

    # state changes

    def _drop_lane(self):
        if self.lane is not None:
            self.lane.running = False
        self.lane = None

    def _snapshot(self):
        """What a loop job and the handling of its result change."""
        loop = self.loop
        cn0 = self.cn0
        return ((loop.w1c, loop.w2c, loop.w1d), (cn0.estimate, cn0.s2, cn0.s4, cn0.count),
                self.pending_rates(), self.jobs, self.status_rates,
                (self.inverted, self.pilot_synced, self.data_synced))

    def _withdraw(self):
        """Undoes the job of the latest epoch, which a mode change finds still in flight;
        the job then never reaches the channel.

        The specification bounds a loop job's time only from above, so the model takes a
        job to be in flight only for a scenario that sets job_samples, the samples after the
        epoch within which its command is known to meet the job.
        """
        if self.in_flight_emitted:
            raise ModelError("a mode change meets a loop job whose result wrote a record")
        integrators, moments, rates, jobs, status_rates, flags = self.in_flight
        self.loop.w1c, self.loop.w2c, self.loop.w1d = integrators
        self.cn0.estimate, self.cn0.s2, self.cn0.s4, self.cn0.count = moments
        self.lane.set_pending(*rates)
        self.jobs = jobs
        self.status_rates = status_rates
        self.inverted, self.pilot_synced, self.data_synced = flags
        self.in_flight = None

    def _restart(self):
        """What a fallback and a mode change clear; returns LOCK_IRQ when lock was set."""
        self._advance()
        self.lane.generation = self.generation
        self.lane.next_data_index = None
        self.lane.next_pilot_index = None
        self.clear_interval()
        self.cusum.clear()
        self.cn0.restart()
        self.lock.clear_runs()
        if not self.lock.locked:
            return 0
        self.lock.locked = False
        return LOCK_IRQ

    def _enter(self, state, period, carrier_rate, code_rate, irq=0):
        self.state = state
        self.lane.half_dumps = state == PULLIN
        if state == NH_SYNC:
            code = self.lane.code
            self.components = (Component(code.sec_pilot, code.sec_pilot_length),
                               Component(code.sec_data, code.sec_data_length, self.inverted))
        return [(self.status_record(carrier_rate, code_rate, period), STATE_IRQ | irq)]

    def _enter_pullin(self, period, carrier_rate, code_rate, irq=0):
        if self.lock.locked:
            self.lock.locked = False
            irq = LOCK_IRQ
        self.clear_sync()
        self.pullin_jobs = 0
        self.half = None
        emitted = self._enter(PULLIN, period, carrier_rate, code_rate, irq)
        pullin = PullinConfig(self.regs[PULLIN_CONFIG])
        if pullin.fll_periods + pullin.costas_periods == 0:
            emitted += self._enter(NH_SYNC, period, carrier_rate, code_rate)
        return emitted

    def _fallback(self, period, irq=0):
        """Loss of lock or failed synchronization at the job of a dump.

        The job is taken to end after the next period has begun, so that period's dumps
        are dropped unless jobs_ended() is called before it begins.
        """
        fallback = PullinConfig(self.regs[PULLIN_CONFIG]).fallback
        if fallback == FALLBACK_REACQUIRE and self.state == NH_SYNC:
            # a failed NH sync leaves no valid pilot index for the job
            fallback = FALLBACK_PULLIN
        rates = self.pending_rates()
        irq |= self._restart()
        self.skip_period = True
        if fallback == FALLBACK_STOP:
            self.state = IDLE
            self._drop_lane()
            return [(self.idle_record(), STATE_IRQ | irq)]
        if fallback == FALLBACK_PULLIN:
            return self._enter_pullin(period, *rates, irq)
        if fallback == FALLBACK_CODE_ONLY:
            self.mode = TRACK_CODE_ONLY
            return self._enter(TRACK, period, *rates, irq)
        if not self.engine_built:
            raise NotBuiltError("aided reacquisition through the engine is not built")
        self.requested = False
        self.coast_jobs = 0
        emitted = self._enter(REACQUIRE, period, *rates, irq)
        self.reacquire_carrier = self.status_rates[0]
        return emitted

    def start(self, period):
        """The arm sample; returns (record, interrupt bits) pairs. The record carries the
        pending rates, which a RATE_CODE write while Armed sets."""
        if self.start_pullin:
            return self._enter_pullin(period, *self.pending_rates())
        return self._enter(TRACK, period, *self.pending_rates())

    # lane events

    def epoch(self, dump, code_nominal):
        """Sequencer work for one dump; returns (record, interrupt bits) pairs."""
        if dump.generation != self.generation or self.state not in RUNNING:
            return []
        if self.skip_period:
            if not dump.half:
                self.skip_period = False
            return []
        if dump.half:
            if self.state == PULLIN:
                self.half = dump
            return []
        if self.state == REACQUIRE:
            # the coast job: code-only on zero sums, so the lane runs on the aiding
            carrier_rate, code_rate, _, _ = self.loop.job(
                [0] * 12, self.coefficients(), code_nominal, self.config,
                track_mode=TRACK_CODE_ONLY)
            self.lane.set_pending(carrier_rate, code_rate)
            self.coast_jobs += 1
            if not self.requested:
                self._request(dump)
            return []
        sums = [-s for s in dump.sums] if self.inverted else list(dump.sums)
        self.in_flight = self._snapshot()
        if self.state == PULLIN:
            emitted = self._pullin(dump, sums, code_nominal)
        elif self.state == NH_SYNC:
            emitted = self._nh_sync(dump, sums, code_nominal)
        else:
            emitted = self._track(dump, sums, code_nominal)
        self.in_flight_emitted = bool(emitted)
        return emitted

    def _request(self, dump):
        """The reacquisition request of a full-period dump in Reacquire; the engine takes
        it only into a free request slot, and otherwise the next dump tries again."""
        code = self.lane.code
        self.request = Reacquisition(self.index, self.generation, dump.position, dump.period,
                                     dump.pilot_index, code.sec_pilot_length, code.length,
                                     s32(self.reacquire_carrier),
                                     split_pair(self.regs[INIT_DATA_STATES]),
                                     split_pair(self.regs[INIT_PILOT_STATES]), self.advances)

    def _periodic(self, carrier_rate, code_rate, period):
        """Counts a loop job; a count at or past a lowered interval reports at once."""
        self.jobs += 1
        interval = self.regs[STATUS_INTERVAL] & 0xFFFF
        if not interval:
            self.jobs = 0
        elif self.jobs >= interval:
            self.jobs = 0
            return [(self.status_record(carrier_rate, code_rate, period), 0)]
        return []

    def _pullin(self, dump, sums, code_nominal):
        if self.half is None or ((self.half.data_index, self.half.pilot_index)
                                 != (dump.data_index, dump.pilot_index)):
            raise ModelError("a pull-in period without its half dump")
        first = self.half.sums
        self.half = None
        pullin = PullinConfig(self.regs[PULLIN_CONFIG])
        coefficients = self.coefficients()
        if self.pullin_jobs < pullin.fll_periods:
            carrier_rate, code_rate, _, _ = self.loop.fll_job(
                first, sums, s32(self.regs[FLL_COEF]), coefficients, code_nominal, self.config)
        else:
            full = [a + b for a, b in zip(first, sums)]
            carrier_rate, code_rate, _, _ = self.loop.costas_job(
                full, s32(self.regs[PULLIN_COEF0]), s32(self.regs[PULLIN_COEF1]),
                coefficients, code_nominal, self.config)
        self.lane.set_pending(carrier_rate, code_rate)
        self.pullin_jobs += 1
        emitted = self._periodic(carrier_rate, code_rate, dump.period)
        if self.pullin_jobs >= pullin.fll_periods + pullin.costas_periods:
            emitted += self._enter(NH_SYNC, dump.period, carrier_rate, code_rate)
        return emitted

    def _nh_sync(self, dump, sums, code_nominal):
        carrier_rate, code_rate, _, _ = self.loop.costas_job(
            sums, s32(self.regs[PULLIN_COEF0]), s32(self.regs[PULLIN_COEF1]),
            self.coefficients(), code_nominal, self.config)
        self.lane.set_pending(carrier_rate, code_rate)
        emitted = self._periodic(carrier_rate, code_rate, dump.period)

        # an index sent at the last dump was taken at this epoch
        for component in self.components:
            if component.accepted:
                component.taken = True

        sync = SyncConfig(self.regs[SYNC_CONFIG])
        if not sync.windows:
            raise ModelError("NH sync with SYNC_CONFIG windows 0, outside 1 to 255")
        threshold = self.regs[SYNC_THRESHOLD]
        tries = PullinConfig(self.regs[PULLIN_CONFIG]).tries
        pilot, data = self.components
        # a data try keeps the inversion it began with
        data_prompt = -dump.sums[DPI] if data.inverted else dump.sums[DPI]
        for component, prompt, is_pilot in ((pilot, sums[PPI], True), (data, data_prompt, False)):
            if component.accepted:
                continue
            search = component.search
            decision = search.period(prompt, sync.windows, sync.shift, threshold, sync.margin)
            if decision is None:
                continue
            if not decision.accepted:
                component.inverted = self.inverted
            if decision.accepted:
                component.accepted = True
                index = decision.index_after_next_epoch(search.length)
                if is_pilot:
                    self.pilot_synced = True
                    self.inverted = decision.negative
                    self.lane.set_index(pilot_index=index)
                else:
                    self.data_synced = True
                    self.lane.set_index(data_index=index)
            elif tries and search.tries >= tries:
                return emitted + self._fallback(dump.period)

        if pilot.done and data.done:
            self.components = None
            self.mode = self.config.track_mode
            emitted += self._enter(TRACK, dump.period, carrier_rate, code_rate)
        return emitted

    def _symbol(self, dump, sums):
        """Soft symbol accumulation over whole symbols seen in track."""
        length = self.lane.code.sec_data_length
        value = dump.data_chip * sums[DPI]
        if dump.data_index == 0:
            self.symbol_sum = value
        elif dump.data_index == self.symbol_next:
            self.symbol_sum = wrap32(self.symbol_sum + value)
        else:
            self.symbol_next = None
            return []
        self.symbol_next = dump.data_index + 1
        if self.symbol_next < length:
            return []
        self.symbol_next = None
        if not self.config.symbols:
            return []
        count = self.symbol_records
        self.symbol_records = (count + 1) & 0xFFFF
        return [(records.symbol(self.index, dump.period, count, wrap32(self.symbol_sum)), 0)]

    def _track(self, dump, sums, code_nominal):
        config = self.config
        emitted = self._symbol(dump, sums)
        tp = config.tp
        data_periods = min(tp, 10)
        if not self.aligned:
            if dump.data_index % data_periods:
                self.in_flight = None
                return emitted
            self.aligned = True
            self.interval_count = 0
            self.coherent = [0] * 12

        self.interval_count += 1
        for j in range(6):
            self.coherent[j] = wrap32(self.coherent[j] + dump.pilot_chip * sums[j])
        if self.interval_count > tp - data_periods:
            for j in range(6, 12):
                self.coherent[j] = wrap32(self.coherent[j] + dump.data_chip * sums[j])
        if self.interval_count < tp:
            self.in_flight = None
            return emitted

        coherent = self.coherent
        self.coherent = [0] * 12
        self.interval_count = 0
        if config.records:
            emitted.append((records.correlation(self.index, dump.period, dump.position, tp,
                                                self.generation, dump.data_index,
                                                dump.pilot_index, coherent), 0))
        if not config.loop:
            self.in_flight = None
            return emitted

        carrier_rate, code_rate, _, _ = self.loop.job(
            coherent, self.coefficients(), code_nominal, config, track_mode=self.mode,
            cusum=self.cusum, cusum_drift=self.regs[CUSUM_DRIFT],
            cusum_threshold=self.regs[CUSUM_THRESHOLD])
        self.lane.set_pending(carrier_rate, code_rate)

        cn0 = Cn0Config(self.regs[CN0_CONFIG])
        self.cn0.job(coherent, cn0.intervals, cn0.shift, cn0.offset)
        lock = LockConfig(self.regs[LOCK_CONFIG])
        hit = (lock_hit(coherent, lock.threshold)
               and self.cn0.estimate >> 4 >= lock.cn0_minimum)
        changed = self.lock.job(hit, lock.hits, lock.misses)

        emitted += self._periodic(carrier_rate, code_rate, dump.period)
        if changed and self.lock.locked:
            emitted.append((self.status_record(carrier_rate, code_rate, dump.period), LOCK_IRQ))
        elif changed:
            # a loss of lock writes only the fallback's record
            emitted += self._fallback(dump.period, LOCK_IRQ)
        return emitted

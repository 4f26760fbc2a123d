import numpy as np

from . import records, regs
from .frontend import FrontEnd
from .host import HostPort
from .lane import CodeSetup
from .regs import MASK32, field
from .sequencer import STATE_IRQ, Channel, NotBuiltError
from .engine import ChannelStop, Engine


class SampleBlock:
    """Processed samples of one batch, with their position and period."""

    def __init__(self, i, q, tic, position, period):
        self.i = i
        self.q = q
        self.position = position
        self.period = period
        self.tic_index = np.nonzero(tic)[0]


class _Context:
    """What a handoff reads of the block."""

    def __init__(self, dgn):
        self.code_nominal = dgn.globals[regs.CODE_NOMINAL]
        self.dgn = dgn

    def arm_passed(self, position, period):
        dgn = self.dgn
        if not dgn.processed:
            # before the first sample the period is 0 and no position has passed
            behind = (0 - period) & 0xFFFF
            return 1 <= behind <= 32767
        behind = (dgn.last_period - period) & 0xFFFF
        if 1 <= behind <= 32767:
            return True
        return behind == 0 and dgn.last_position >= position


class Dgn:
    """Bit-exact model of dgn; a new instance is the state after a core reset."""

    def __init__(self, slow=False, batch=65536, engine=True):
        self.slow = slow
        self.engine_built = engine
        self.batch = batch
        self._produced = []
        self._reset_state()

    def _reset_state(self):
        self.globals = {offset: reset for offset, (_, reset) in regs.GLOBAL_STORAGE.items()}
        self.front_regs = {offset: reset for offset, (_, reset) in regs.FRONT_STORAGE.items()}
        self.front = FrontEnd()
        self.host = HostPort()
        self.channels = [Channel(c, self.engine_built) for c in range(regs.CHANNELS)]
        self.engine = Engine() if self.engine_built else None
        self.next_position = 0
        self.next_period = 0
        self.last_position = 0
        self.last_period = 0
        self.processed = 0
        self._pending_i = []
        self._pending_q = []
        self._pending_tic = []

    # resets

    def core_reset(self):
        """Clears every register, record and counter and drops held samples."""
        self.flush()
        self._reset_state()

    def fe_reset(self):
        """Front-end reset seen by the core between two samples.

        The samples held in the look-ahead stay and are processed once later
        samples push them out.
        """
        self.flush()
        self.host.set_irq(regs.IRQ_SAMPLE_GAP)

    # samples

    def sample(self, i, q, tic=False):
        """One sample arriving at the port; I and Q are -8 to 7."""
        self._pending_i.append(int(i))
        self._pending_q.append(int(q))
        self._pending_tic.append(bool(tic))
        if len(self._pending_i) >= self.batch:
            self.flush()

    def samples(self, i, q, tic=None):
        """Arriving samples as arrays."""
        self.flush()
        i = np.asarray(i, dtype=np.int64)
        q = np.asarray(q, dtype=np.int64)
        tic = np.zeros(len(i), dtype=bool) if tic is None else np.asarray(tic, dtype=bool)
        for start in range(0, len(i), self.batch):
            stop = start + self.batch
            self._process(i[start:stop], q[start:stop], tic[start:stop])

    def flush(self):
        """Processes every sample that has arrived so far."""
        if self._pending_i:
            i = np.array(self._pending_i, dtype=np.int64)
            q = np.array(self._pending_q, dtype=np.int64)
            tic = np.array(self._pending_tic, dtype=bool)
            self._pending_i, self._pending_q, self._pending_tic = [], [], []
            self._process(i, q, tic)

    def records(self):
        """Returns and clears the records produced so far."""
        self.flush()
        produced, self._produced = self._produced, []
        return produced

    @property
    def irq(self):
        self.flush()
        return self.host.irq

    def code_setup(self):
        data_sec = self.globals[regs.SEC_DATA]
        pilot_sec = self.globals[regs.SEC_PILOT]
        length = self.globals[regs.CODE_LENGTH]
        return CodeSetup(self.globals[regs.DATA_TAPS], self.globals[regs.PILOT_TAPS],
                         field(length, 13, 0), field(length, 29, 16), data_sec & 0xFFFFF,
                         field(data_sec, 28, 24), pilot_sec & 0xFFFFF,
                         field(pilot_sec, 28, 24))

    def period_samples(self):
        return 4 * field(self.globals[regs.CODE_LENGTH], 13, 0)

    def _process(self, i, q, tic):
        out_i, out_q, out_tic = self.front.push(i, q, tic)
        count = len(out_i)
        if not count:
            return
        n = self.period_samples()
        index = self.next_position + np.arange(count, dtype=np.int64)
        position = index % n
        period = (self.next_period + index // n) & MASK32
        block = SampleBlock(out_i, out_q, out_tic, position, period)
        self.processed += count
        self._events = []
        self._requests = []
        self._block = block
        self._code_nominal = self.globals[regs.CODE_NOMINAL]

        # with the engine the block is taken a period at a time, so that a request, job
        # end or handoff falls between the samples it meets
        bounds = [0, count]
        if self.engine is not None:
            starts = np.nonzero(position == 0)[0]
            bounds = [0] + [int(k) for k in starts if k] + [count]
        for begin, end in zip(bounds[:-1], bounds[1:]):
            self.last_position = int(position[end - 1])
            self.last_period = int(period[end - 1])
            self._process_part(block, begin, end)
        self._advance_counter()
        if len(block.tic_index):
            self.host.set_irq(regs.IRQ_TIC_LATCHED)
        self._block = None

    def _process_part(self, block, begin, end):
        position = block.position
        period = block.period
        for channel in self.channels:
            start = begin
            if channel.state == regs.ARMED:
                hits = np.nonzero((position[begin:end] == channel.arm_position)
                                  & ((period[begin:end] & 0xFFFF) == channel.arm_period))[0]
                if not len(hits):
                    continue
                start = begin + int(hits[0])
                for record, irq in channel.start(int(period[start])):
                    self._emit(start, channel.index, record, irq)
            if channel.state in regs.RUNNING and channel.lane is not None:
                channel.lane.code = self.code_setup()
                channel.lane.run(block, start, end, self)

        self._events.sort(key=lambda event: (event[0], event[1]))
        for _, _, record, irq in self._events:
            self._write_record(record, irq)
        self._events = []
        if self.engine is None:
            return

        requests, self._requests = self._requests, []
        for k, request in sorted(requests, key=lambda item: (item[0], item[1].channel)):
            if not self.engine.slot_free():
                continue
            self.channels[request.channel].requested = True
            self._engine_events(self.engine.request(request, int(period[k]),
                                                    self.code_setup()))
        self._engine_events(self.engine.frames(block.i[begin:end], block.q[begin:end],
                                               position[begin:end], period[begin:end],
                                               self.code_setup()))
        self._engine_actions()

    def _advance_counter(self):
        n = self.period_samples()
        self.next_position = self.last_position + 1
        self.next_period = self.last_period
        if self.next_position >= n:
            self.next_position = 0
            self.next_period = (self.next_period + 1) & MASK32

    def _emit(self, k, source, record, irq=0):
        self._events.append((k, source, record, irq))

    def _engine_events(self, events):
        for record, irq in events:
            if record is None:
                self.host.irq_status |= irq
            else:
                self._write_record(record, irq)

    def _engine_actions(self):
        """Carries out the handoffs and stops of ended jobs, dropping stale ones."""
        while True:
            actions = self.engine.take_actions()
            if not actions:
                return
            for action in actions:
                channel = self.channels[action.channel]
                if action.advances != channel.advances:
                    continue
                if isinstance(action, ChannelStop):
                    for record in channel.stop():
                        self._write_record(record, STATE_IRQ)
                else:
                    for offset, value in action.registers(self.globals[regs.CODE_NOMINAL]):
                        channel.regs[offset] = value
                    self._handoff(channel, pullin=True)
                self._retire(channel)

    def _handoff(self, channel, pullin=False):
        emitted, missed = channel.handoff(_Context(self), self.code_setup(), self.slow,
                                          pullin=pullin)
        for record in emitted:
            self._write_record(record, STATE_IRQ)
        if missed:
            self.host.set_irq(regs.IRQ_MISSED_ARM)

    def _retire(self, channel):
        """Drops what the engine holds of a channel from before its latest generation
        advance."""
        if self.engine is not None:
            self._engine_events(self.engine.retire(channel.index, channel.advances,
                                                   self.code_setup()))
            self._engine_actions()

    def jobs_ended(self):
        """The samples are held until the loop jobs of every dump so far have ended.

        A fallback decided by the job of a channel's latest epoch then takes effect before
        the channel's next period begins, so that period's dumps are kept. The scenario
        must hold the samples for longer than the design takes for the dump and its job.
        """
        self.flush()
        for channel in self.channels:
            channel.jobs_ended()

    def reacquisition_start(self, channel, period):
        """The channel's next reacquisition job takes its first capture in the given period.

        How soon the engine takes a request is the design's choice, so a case may place
        the job where the design's timing puts it.
        """
        self.engine.first_capture(channel, period)

    def _write_record(self, record, irq=0):
        """Writes a record and sets the interrupt status bits of its event."""
        self._produced.append(record)
        self.host.push(record)
        self.host.irq_status |= irq & regs.IRQ_MASK

    # lane listener

    def epoch(self, lane, k, dump):
        channel = lane.channel
        for record, irq in channel.epoch(dump, self._code_nominal):
            self._emit(k, channel.index, record, irq)
        if channel.request is not None:
            self._requests.append((k, channel.request))
            channel.request = None

    def tic(self, lane, k, fields):
        channel = lane.channel
        block = self._block
        self._emit(k, channel.index, records.observables(channel.index, int(block.period[k]),
                                                         int(block.position[k]), fields))

    # host port

    def write(self, addr, data, strobe=0xF):
        """APB write; returns True when the access returns an error."""
        addr &= 0xFFC
        data &= MASK32
        if regs.SEARCH_BASE <= addr < regs.SEARCH_END and self.engine is None:
            raise NotBuiltError("the acquisition engine is not built (search window)")
        self.flush()
        if strobe != 0xF:
            return True
        if addr < 0x100:
            return self._write_global(addr, data)
        if addr < 0x200:
            return self._write_front(addr, data)
        if addr < regs.SEARCH_END:
            generations = [(channel.generation, channel.advances) for channel in self.channels]
            error, events = self.engine.write(addr, data, self.code_setup(), generations)
            self._engine_events(events)
            self._engine_actions()
            return error
        if addr < regs.CHANNEL_BASE:
            return True
        channel = self.channels[(addr - regs.CHANNEL_BASE) // regs.CHANNEL_STRIDE]
        return self._write_channel(channel, addr & 0x7F, data)

    def read(self, addr):
        """APB read; returns (data, error)."""
        addr &= 0xFFC
        if regs.SEARCH_BASE <= addr < regs.SEARCH_END and self.engine is None:
            raise NotBuiltError("the acquisition engine is not built (search window)")
        self.flush()
        if addr < 0x100:
            return self._read_global(addr)
        if addr < 0x200:
            return self._read_front(addr)
        if addr < regs.SEARCH_END:
            return self.engine.read(addr)
        if addr < regs.CHANNEL_BASE:
            return 0, True
        channel = self.channels[(addr - regs.CHANNEL_BASE) // regs.CHANNEL_STRIDE]
        return self._read_channel(channel, addr & 0x7F)

    def _write_global(self, addr, data):
        host = self.host
        if addr in regs.GLOBAL_STORAGE:
            if addr == regs.CODE_LENGTH and not regs.code_length_legal(data):
                return True
            if addr in (regs.SEC_DATA, regs.SEC_PILOT) and not regs.secondary_legal(data):
                return True
            self.globals[addr] = data & regs.GLOBAL_STORAGE[addr][0]
            if addr == regs.IRQ_ENABLE:
                host.irq_enable = self.globals[addr]
            elif addr == regs.FIFO_THRESHOLD:
                host.threshold = self.globals[addr]
                host.update_level()
            elif addr == regs.CODE_LENGTH and self.next_position >= self.period_samples():
                self.next_position = 0
                self.next_period = (self.next_period + 1) & MASK32
            return False
        if addr == regs.IRQ_STATUS:
            host.clear_irq(data)
            return False
        if addr == regs.RECORD_DROPS:
            host.record_drops = 0
            return False
        if addr in (regs.SAMPLE_DROPS, regs.DUMP_LOSSES):
            return False
        return True

    def _read_global(self, addr):
        host = self.host
        values = {
            regs.ID: regs.ID_VALUE,
            regs.CAPABILITY: regs.CAPABILITY_VALUE | (regs.ENGINE_BUILT | regs.REACQUIRE_BUILT
                                                      if self.engine else 0),
            regs.SAMPLE_POS: self.last_position & 0xFFFF if self.processed else 0,
            regs.PERIOD_COUNT: self.last_period if self.processed else 0,
            regs.IRQ_STATUS: host.irq_status,
            regs.FIFO_LEVEL: len(host.fifo),
            regs.RECORD_DROPS: host.record_drops,
            regs.SAMPLE_DROPS: 0,
            regs.DUMP_LOSSES: 0,
        }
        if addr in self.globals:
            return self.globals[addr], False
        if addr == regs.FIFO_DATA:
            return host.pop()
        if addr in values:
            return values[addr], False
        return 0, True

    def _write_front(self, addr, data):
        front = self.front
        if addr in regs.FRONT_STORAGE:
            self.front_regs[addr] = data & regs.FRONT_STORAGE[addr][0]
            if addr == regs.BLANK_CONFIG:
                front.set_blank_config(self.front_regs[addr])
            else:
                front.set_window(self.front_regs[addr])
            return False
        if addr == regs.BLANK_COUNT:
            front.blank_count = 0
            return False
        return True

    def _read_front(self, addr):
        front = self.front
        if addr in self.front_regs:
            return self.front_regs[addr], False
        if addr == regs.BLANK_COUNT:
            return front.blank_count, False
        for base, counts in ((regs.HIST_I0, front.hist_i), (regs.HIST_Q0, front.hist_q)):
            bin_index = (addr - base) // 4
            if 0 <= bin_index < regs.HIST_BINS:
                return counts[bin_index], False
        return 0, True

    def _write_channel(self, channel, offset, data):
        if offset in regs.CHANNEL_STORAGE:
            legal = regs.CHANNEL_LEGAL.get(offset)
            if legal is not None and not legal(data):
                return True
            channel.regs[offset] = data & regs.CHANNEL_STORAGE[offset][0]
            return False
        if offset == regs.COMMAND:
            command = data & 3
            if command == regs.COMMAND_HANDOFF:
                self._handoff(channel)
            elif command == regs.COMMAND_STOP:
                for record in channel.stop():
                    self._write_record(record, STATE_IRQ)
            elif command == regs.COMMAND_MODE:
                for record, irq in channel.mode_change():
                    self._write_record(record, irq)
            else:
                return True
            self._retire(channel)
            return False
        if offset == regs.RATE_CODE:
            channel.rate_write(data)
            return False
        if offset == regs.AIDING_COMMIT:
            channel.commit_aiding()
            return False
        return True

    def _read_channel(self, channel, offset):
        if offset in regs.CHANNEL_STORAGE:
            return channel.regs[offset], False
        if offset == regs.CHANNEL_STATUS:
            return channel.status_word(), False
        return 0, True

import argparse
import copy
import random
import sys
from pathlib import Path

REPOSITORY = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPOSITORY / "dv" / "model"))

from dgnmodel import Dgn  # noqa: E402
from dgnmodel.signal import generate  # noqa: E402

# samples handed to the model at once
CHUNK = 2048

# global registers
ID = 0x000
CAPABILITY = 0x004
DATA_TAPS = 0x010
PILOT_TAPS = 0x014
CODE_LENGTH = 0x018
SEC_DATA = 0x01C
SEC_PILOT = 0x020
CODE_NOMINAL = 0x024
SAMPLE_POS = 0x030
PERIOD_COUNT = 0x034
IRQ_STATUS = 0x040
IRQ_ENABLE = 0x044
FIFO_THRESHOLD = 0x048
FIFO_DATA = 0x050
FIFO_LEVEL = 0x054
RECORD_DROPS = 0x058
SAMPLE_DROPS = 0x05C
DUMP_LOSSES = 0x060
BLANK_CONFIG = 0x100
BLANK_COUNT = 0x104
HIST_WINDOW = 0x108
HIST_I0 = 0x140
HIST_Q0 = 0x170

# channel registers, offsets in the channel window
COMMAND = 0x00
CONFIG = 0x04
STATUS_INTERVAL = 0x08
ARM_TIME = 0x0C
INIT_CARRIER_RATE = 0x10
INIT_CODE_RATE = 0x14
INIT_CODE_PHASE = 0x18
INIT_DATA_STATES = 0x1C
INIT_PILOT_STATES = 0x20
INIT_SECONDARY = 0x24
RATE_CARRIER = 0x28
RATE_CODE = 0x2C
CHANNEL_STATUS = 0x30
CARRIER_COEF0 = 0x40
CARRIER_COEF1 = 0x44
CARRIER_COEF2 = 0x48
CODE_COEF0 = 0x4C
CODE_COEF1 = 0x50
CODE_COEF2 = 0x54
CARRIER_AIDING = 0x58
CODE_AIDING = 0x5C
AIDING_COMMIT = 0x60
CUSUM_DRIFT = 0x64
CUSUM_THRESHOLD = 0x68
LOCK_CONFIG = 0x6C
PULLIN_CONFIG = 0x34
SYNC_CONFIG = 0x38
SYNC_THRESHOLD = 0x3C
FLL_COEF = 0x70
PULLIN_COEF0 = 0x74
PULLIN_COEF1 = 0x78
CN0_CONFIG = 0x7C

HANDOFF = 1
STOP = 2
MODE_CHANGE = 3

# CHANNEL_STATUS fields
COMMAND_PENDING = 1 << 14
COMMAND_OUTCOME = 0x2F7
COMMAND_CLOCKS = 1000

# fallbacks
FALLBACK_PULLIN = 0
FALLBACK_CODE_ONLY = 1
FALLBACK_STOP = 3

# interrupt bits
IRQ_FIFO_LEVEL = 1 << 0
IRQ_FIFO_OVERFLOW = 1 << 1
IRQ_TIC_LATCHED = 1 << 3
IRQ_LOCK_CHANGE = 1 << 4
IRQ_STATE_CHANGE = 1 << 5
IRQ_SAMPLE_GAP = 1 << 7
IRQ_DUMP_OVERRUN = 1 << 8
IRQ_LOOP_LATE = 1 << 9
IRQ_TIC_OVERRUN = 1 << 10
IRQ_MISSED_ARM = 1 << 11

# record types
CORRELATION = 1
SYMBOL = 2
OBSERVABLES = 3
STATUS = 4

# channel states
IDLE = 0
ARMED = 1
PULLIN = 2
NH_SYNC = 3
TRACK = 4

# L5 code structure
L5_TAPS_A = 0x1B00
L5_TAPS_B = 0x18ED
NH10 = 0x2B0
NH20 = 0x72B20

# lines a sample may take from the stream to its frame
LATENCY_LINES = 12

MASK32 = 0xFFFFFFFF
SAMPLE_RATE = 40.92e6


def channel_register(channel, offset):
    return 0x800 + 0x80 * channel + offset


def config_value(spacing=8, tp=1, track_mode=0, pullin=0, records=1, loop=0,
                 carrier_aided=0, carrier_order3=0, code_order2=0, symbols=0):
    return (spacing | tp << 8 | track_mode << 16 | pullin << 19 | records << 20
            | loop << 21 | carrier_aided << 22 | carrier_order3 << 23 | code_order2 << 24
            | symbols << 25)


def pullin_value(fll, costas, fallback=FALLBACK_PULLIN, tries=0):
    return fll | costas << 8 | fallback << 16 | tries << 20


def sync_value(windows, margin=0, shift=0):
    return windows | margin << 8 | shift << 16


def lock_value(threshold, hits, misses, cn0_minimum=0):
    return threshold | hits << 12 | misses << 18 | cn0_minimum << 24


def cn0_value(intervals, shift, offset):
    return intervals | shift << 8 | (offset & 0xFFFF) << 16


def signed32(word):
    word &= MASK32
    return word - (1 << 32) if word >> 31 else word


def rate_hz(word):
    """A carrier rate word in Hz."""
    return signed32(word) * SAMPLE_RATE / 2 ** 32


def loop_gains(period_samples, tp=1, fll_gain=0.2, costas_hz=100.0, pll_hz=20.0, dll_hz=2.0):
    """FLL, Costas, PLL and DLL coefficients as (offset, value) register writes.

    The Costas and PLL filters are the usual second-order loops of the given
    noise bandwidths, and the FLL takes fll_gain of the measured error per period.
    """
    period = period_samples / SAMPLE_RATE
    scale = 2 ** 40 / SAMPLE_RATE
    costas_w0 = costas_hz / 0.53
    pll_w0 = pll_hz / 0.53
    return (
        (FLL_COEF, int(fll_gain * 2 ** 41 / period_samples)),
        (PULLIN_COEF0, int(1.414 * costas_w0 * scale)),
        (PULLIN_COEF1, int(costas_w0 ** 2 * period * scale)),
        (CARRIER_COEF0, int(1.414 * pll_w0 * scale)),
        (CARRIER_COEF1, int(pll_w0 ** 2 * period * tp * scale)),
        (CODE_COEF0, int(4 * dll_hz * 2 ** 47 / SAMPLE_RATE)),
    )


class Case:
    """One scenario: the stream, the host operations and the model's records."""

    def __init__(self, reader="always", allow_drops=0, seed=None):
        parser = argparse.ArgumentParser()
        parser.add_argument("folder")
        parser.add_argument("--seed", type=int, default=seed if seed is not None else 1)
        arguments = parser.parse_args()
        self.folder = Path(arguments.folder)
        self.seed = arguments.seed
        self.rng = random.Random(self.seed)
        self.reader_mode = reader
        self.allow_drops = allow_drops
        self.model = Dgn()
        self.lines = []
        self.operations = []
        self.expected = []
        self.tic_rise = None
        self.tic_fall = -10
        self.tic_wanted = []
        self.pending = []
        self.signal_time = 0
        self.reader_on = True
        self.fed_lines = []
        self.fed_values = []
        self.commanded = set()

    # stream

    @property
    def line(self):
        return len(self.lines)

    def _tic_level(self):
        if self.tic_rise is None:
            return 0
        return 1 if self.tic_rise <= self.line < self.tic_fall else 0

    def _append(self, valid, i=0, q=0, fe_reset=False):
        control = (1 if valid else 0) | self._tic_level() << 1 | (4 if fe_reset else 0)
        self.lines.append("%x%x%x" % (control, i & 0xF if valid else 0, q & 0xF if valid else 0))

    def idle(self, count):
        for _ in range(count):
            self._append(False)

    def sample(self, i, q):
        tic = bool(self.tic_wanted) and self.line >= self.tic_wanted[0]
        if tic:
            self.tic_wanted.pop(0)
        self.fed_lines.append(self.line)
        self.fed_values.append((int(i), int(q)))
        self._append(True, i, q)
        self.pending.append((int(i), int(q), tic))
        if len(self.pending) >= CHUNK:
            self.sync()

    def samples(self, i_values, q_values):
        for i, q in zip(i_values, q_values):
            self.sample(i, q)

    def signal(self, count, signals, cn0, noise_sigma=2.0, cw=(), pulses=(), amplitude=None):
        """Samples of the given signals at cn0 dB-Hz, or at a fixed amplitude per component,
        from the running signal time."""
        i, q = generate(count, signals, start=self.signal_time, cn0=cn0, amplitude=amplitude,
                        noise_sigma=noise_sigma, cw=cw, pulses=pulses,
                        seed=self.rng.getrandbits(32))
        self.signal_time += count
        self.samples(i, q)

    def noise(self, count, sigma=2.0):
        i, q = generate(count, (), start=0, noise_sigma=sigma, seed=self.rng.getrandbits(32))
        self.signal_time += count
        self.samples(i, q)

    def sync(self):
        """Hands the buffered samples to the model and drains its FIFO like the reader."""
        if self.pending:
            i, q, tic = zip(*self.pending)
            self.pending = []
            self.model.samples(list(i), list(q), list(tic))
        self._collect()

    def tic(self, high=2, ignored=False):
        """Raise tic_in on the next line for `high` lines; an ignored pulse never reaches the model."""
        start = self.line
        if start < self.tic_fall + 2:
            raise ValueError("tic_in must stay low for two lines between pulses")
        self.tic_rise = start
        self.tic_fall = start + high
        if not ignored:
            self.tic_wanted.append(start + 3)

    def fe_reset(self, count, quiet_before=20, quiet_after=20):
        """Front-end reset with the sample port quiet on both sides."""
        self.idle(quiet_before)
        for _ in range(count):
            self._append(False, fe_reset=True)
        self.sync()
        self.model.fe_reset()
        self.tic_wanted = []
        self.idle(quiet_after)

    def fe_reset_flowing(self, count, values):
        """Front-end reset with samples flowing into it; `values` yields (i, q)."""
        for _ in range(count):
            i, q = next(values)
            control = 1 | 4 | self._tic_level() << 1
            self.lines.append("%x%x%x" % (control, i & 0xF, q & 0xF))

    # host operations

    def _op(self, text):
        self.sync()
        self.operations.append("%d %s" % (max(self.line - 1, 0), text))

    def write(self, address, data, expect_error=None):
        self.sync()
        error = self.model.write(address, data & MASK32)
        if expect_error is not None and bool(error) != expect_error:
            raise AssertionError("model disagrees with the case on write %03x %08x" % (address, data))
        self._op("%s %03x %08x" % ("WE" if error else "W", address, data & MASK32))
        self._collect()
        if address >= 0x800 and address & 0x7F == COMMAND and not error:
            self.commanded.add((address - 0x800) >> 7)
        return error

    def settle_commands(self):
        """Polls until every channel commanded since the last read has carried its commands
        out, because a read may show their outcome only then."""
        for channel in sorted(self.commanded):
            self.poll(channel_register(channel, CHANNEL_STATUS), COMMAND_PENDING,
                      COMMAND_CLOCKS)
        self.commanded = set()

    def read(self, address, mask=MASK32, expect_error=None, set_bits=0, clear_bits=0):
        """Reads and compares with the model; set_bits and clear_bits cover what the model
        cannot time, such as events that depend on how fast the block drains."""
        self.settle_commands()
        self.sync()
        data, error = self.model.read(address)
        data = (data | set_bits) & ~clear_bits & MASK32
        if expect_error is not None and bool(error) != expect_error:
            raise AssertionError("model disagrees with the case on read %03x" % address)
        if error:
            self._op("RE %03x" % address)
        else:
            self._op("R %03x %08x %08x" % (address, data & mask, mask))
        self._collect()
        return data

    def write_channel(self, channel, offset, data, expect_error=None):
        return self.write(channel_register(channel, offset), data, expect_error)

    def read_channel(self, channel, offset, mask=MASK32):
        return self.read(channel_register(channel, offset), mask)

    def poll(self, address, mask, clocks):
        """Reads until the model's value shows under the mask, each read starting within the
        given core clocks of the first."""
        self.sync()
        data, error = self.model.read(address)
        if error:
            raise AssertionError("a poll of %03x, which the model answers with an error" % address)
        self._op("POLL %03x %08x %08x %d" % (address, data & mask, mask, clocks))
        self._collect()
        if address >= 0x800 and address & 0x7F == CHANNEL_STATUS and mask & COMMAND_PENDING:
            self.commanded.discard((address - 0x800) >> 7)
        return data

    def limit(self, clocks):
        """Fails every later host access that takes more than the given core clocks."""
        self._op("LIMIT %d" % clocks)

    def core_reset(self, clocks=40):
        self._op("CORE_RESET %d" % clocks)
        self._restart()

    def core_reset_read(self, clocks, address, mask=MASK32):
        """A core reset whose release starts a read of the address, the first clock
        on which an APB master may begin a transfer."""
        self.sync()
        self._restart()
        data, error = self.model.read(address)
        if error:
            raise AssertionError("the model answers a read of %03x with an error" % address)
        self._op("CORE_RESET_READ %d %03x %08x %08x" % (clocks, address, data & mask, mask))
        self._collect()
        return data

    def _restart(self):
        self.commanded = set()
        self.model.core_reset()
        self.tic_wanted = []
        self.pending = []
        self.fed_lines = []
        self.fed_values = []
        self.signal_time = 0
        self.reader_on = True

    def reader(self, on):
        self._op("READER %s" % ("on" if on else "off"))
        self.reader_on = on

    def wait(self, clocks):
        self._op("WAIT %d" % clocks)

    # records

    def _collect(self):
        for record in self.model.records():
            words = record.words
            masks = record.masks
            self.expected.append([record.type, record.source,
                                  [word & MASK32 for word in words], list(masks)])
        if self.reader_on:
            self._drain()

    def _drain(self):
        while True:
            level, _ = self.model.read(FIFO_LEVEL)
            if not level:
                return
            for _ in range(level):
                self.model.read(FIFO_DATA)

    def expected_count(self, record_type=None, source=None):
        return len(self.expected_records(record_type, source))

    def expected_records(self, record_type=None, source=None):
        return [record for record in self.expected
                if (record_type is None or record[0] == record_type)
                and (source is None or record[1] == source)]

    def optional(self, records):
        """Marks expected records whose arrival the specification leaves open."""
        for record in records:
            if len(record) == 4:
                record.append(True)
            else:
                record[4] = True

    def join_branches(self, other, start, group):
        """Closes a fork at expected record `start`. other is a copy of this case that took
        another outcome under the same samples and host operations, and the records of
        each from `start` on become one branch of the group, this case's A and other's B."""
        self.sync()
        other.sync()
        for name in ("lines", "operations", "signal_time", "tic_wanted", "commanded",
                     "reader_on"):
            if getattr(self, name) != getattr(other, name):
                raise AssertionError("the branches of group %d differ in %s" % (group, name))
        if self.rng.getstate() != other.rng.getstate():
            raise AssertionError("the branches of group %d drew different samples" % group)
        if self.expected[:start] != other.expected[:start]:
            raise AssertionError("the branches of group %d differ before the fork" % group)
        branches = []
        for label, case in (("A", self), ("B", other)):
            for record in case.expected[start:]:
                if len(record) > 4 and record[4]:
                    raise AssertionError("branch %s of group %d holds an optional record"
                                         % (label, group))
                branches.append(record[:4] + [False, "%s:%d" % (label, group)])
        self.expected[start:] = branches

    @staticmethod
    def _format(record):
        record_type, source, words, masks = record[:4]
        text = []
        for word, mask in zip(words, masks):
            if mask == MASK32:
                text.append("%08x" % word)
            else:
                text.append("%08x/%08x" % (word & mask, mask))
        line = "%x %x %x %s" % (record_type, source, len(words), " ".join(text))
        if len(record) > 4 and record[4]:
            line = "?" + line
        if len(record) > 5:
            line = record[5] + " " + line
        return line

    # sample placement

    def quiet_point(self, channel, signals, cn0, **options):
        """Runs to a quarter period after the channel's next epoch, clear of its epochs
        and half dumps, so a host operation there cannot meet one."""
        epoch = self.next_epoch(channel)
        self.run_to(self.line_of(epoch) + self.period_samples // 4, signals, cn0, **options)

    def run_periods(self, count, signals, cn0, **options):
        self.run_to(self.line + count * self.period_samples, signals, cn0, **options)

    def state(self, channel):
        self.sync()
        return self.model.channels[channel].state

    def next_epoch(self, channel):
        """Index, among the samples handed to the model, of a running channel's next epoch."""
        self.sync()
        lane = self.model.channels[channel].lane
        if lane is None or not lane.code_rate:
            raise ValueError("channel %d has no coming epoch" % channel)
        need = (lane.code.length - lane.chip) * (1 << 32) - lane.fraction
        ahead = -(-need // lane.code_rate)
        return len(self.fed_lines) - len(self.model.front.held_i) + ahead - 1

    def line_of(self, index):
        """Stream line of a sample, counting on valid samples every line from now on."""
        if index < len(self.fed_lines):
            return self.fed_lines[index]
        return self.line + index - len(self.fed_lines)

    def run_to(self, line, signals, cn0, **options):
        """Signal samples on every line up to, not including, the given line."""
        if line < self.line:
            raise ValueError("line %d is already behind (now %d)" % (line, self.line))
        if line > self.line:
            self.signal(line - self.line, signals, cn0, **options)

    def tic_on(self, index, signals, cn0, **options):
        """A TIC attached to the sample of the given index, samples running meanwhile."""
        self.run_to(self.line_of(index) - 3, signals, cn0, **options)
        self.tic()

    def lost_sample(self, i, q):
        """A valid sample on the stream that the model never sees."""
        self._append(True, i, q)

    # global setup shared by most cases

    def setup_codes(self, length=1023, short_cycle=1000, taps_a=L5_TAPS_A, taps_b=L5_TAPS_B,
                    sec_data=NH10, sec_data_length=10, sec_pilot=NH20, sec_pilot_length=20):
        self.length = length
        self.period_samples = 4 * length
        self.write(DATA_TAPS, taps_a | taps_b << 16, expect_error=False)
        self.write(PILOT_TAPS, taps_a | taps_b << 16, expect_error=False)
        self.write(CODE_LENGTH, length | short_cycle << 16, expect_error=False)
        self.write(SEC_DATA, sec_data | sec_data_length << 24, expect_error=False)
        self.write(SEC_PILOT, sec_pilot | sec_pilot_length << 24, expect_error=False)

    def finish(self, minimum_records=1):
        if len(self.expected) < minimum_records:
            raise AssertionError("the scenario expects %d records, fewer than %d"
                                 % (len(self.expected), minimum_records))
        self.idle(200)
        self.sync()
        self.folder.mkdir(parents=True, exist_ok=True)
        (self.folder / "stream.hex").write_text("\n".join(self.lines) + "\n")
        (self.folder / "host.txt").write_text("\n".join(self.operations) + "\n")
        (self.folder / "expect.txt").write_text(
            "".join(self._format(record) + "\n" for record in self.expected))
        (self.folder / "case.cfg").write_text(
            "cycles=%d\nallow_drops=%d\nreader=%s\nseed=%d\n"
            % (len(self.lines), self.allow_drops, self.reader_mode, self.seed))


def random_signal(rng, length=1023, short_cycle=1000, doppler=None, doppler_limit=4000,
                  symbol_count=8):
    from dgnmodel.signal import Signal
    return Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                  length=length, short_cycle=short_cycle, code_phase=rng.uniform(0, length),
                  doppler=rng.uniform(-doppler_limit, doppler_limit) if doppler is None
                  else doppler,
                  carrier_phase=rng.random(), data_index=rng.randrange(10),
                  pilot_index=rng.randrange(20),
                  symbols=[rng.choice((-1, 1)) for _ in range(symbol_count)])


def command(case, channel, code, outcome=False):
    """A COMMAND write, then reads of CHANNEL_STATUS until the command is carried out and,
    with outcome set, its state, generation and missed arm show."""
    case.write_channel(channel, COMMAND, code, expect_error=False)
    mask = COMMAND_PENDING | (COMMAND_OUTCOME if outcome else 0)
    case.poll(channel_register(channel, CHANNEL_STATUS), mask, COMMAND_CLOCKS)


def commands(case, channel, code, count):
    """COMMAND writes back to back, waiting for the pending bit to clear after every second
    one, because a channel holds only two commands not yet carried out."""
    for index in range(count):
        case.write_channel(channel, COMMAND, code, expect_error=False)
        if index % 2:
            case.poll(channel_register(channel, CHANNEL_STATUS), COMMAND_PENDING,
                      COMMAND_CLOCKS)


def prepare_handoff(case, channel, satellite, earliest, config, status_interval=0,
                    coefficients=(), block_offset=0, doppler_error=0.0):
    """Writes a channel's start registers for a signal, leaving the command to the caller."""
    from dgnmodel.signal import handoff
    start = handoff(satellite, earliest, block_offset=block_offset,
                    doppler_error=doppler_error)
    for address, data in start.writes(channel):
        case.write(address, data, expect_error=False)
    case.write_channel(channel, CONFIG, config, expect_error=False)
    case.write_channel(channel, STATUS_INTERVAL, status_interval, expect_error=False)
    for offset, value in coefficients:
        case.write_channel(channel, offset, value, expect_error=False)
    return start


def hand_off(case, channel, satellite, earliest, config, status_interval=0, coefficients=(),
             block_offset=0, doppler_error=0.0):
    """Writes a channel's start registers for a signal and hands it off."""
    start = prepare_handoff(case, channel, satellite, earliest, config, status_interval,
                            coefficients, block_offset, doppler_error)
    command(case, channel, HANDOFF)
    return start


def short_code_signal(case, length, short_cycle):
    case.idle(30)
    case.setup_codes(length=length, short_cycle=short_cycle)
    return random_signal(case.rng, length, short_cycle, doppler_limit=300, symbol_count=80)


def track_until_locked(case, channel, satellite, samples, cn0, records, status_interval=0):
    from dgnmodel.signal import carrier_rate_word
    case.write_channel(channel, CARRIER_AIDING, carrier_rate_word(satellite.doppler),
                       expect_error=False)
    case.write_channel(channel, AIDING_COMMIT, 0, expect_error=False)
    setup = loop_gains(samples, tp=1, pll_hz=50.0) + (
        (PULLIN_CONFIG, pullin_value(0, 0, fallback=FALLBACK_CODE_ONLY)),
        (LOCK_CONFIG, lock_value(2048, 2, 2)),
    )
    config = config_value(spacing=8, tp=1, records=records, loop=1, carrier_aided=1)
    hand_off(case, channel, satellite, samples + 500, config, status_interval=status_interval,
             coefficients=setup)

    model = case.model.channels[channel]
    for _ in range(40):
        case.run_periods(1, [satellite], cn0)
        if case.state(channel) == TRACK and model.lock.locked:
            break
    assert model.lock.locked, "the channel never locks"
    case.quiet_point(channel, [satellite], cn0)


# mode changes behind an epoch
LOOK_AHEAD = 4
# a line is driven half an fe_clk period, five core clocks, before the edge that takes it
DRIVE_CLOCKS = 5
# lines held after a mode change, past the 1,000 clocks its outcome may take
COMMAND_LINES = 120


def uniform_until(case, index):
    """Samples drawn uniformly from the whole 4-bit range on every line up to the one of
    the sample of the given index."""
    count = case.line_of(index) - case.line
    case.samples([case.rng.randint(-8, 7) for _ in range(count)],
                 [case.rng.randint(-8, 7) for _ in range(count)])


def start_in_step(case, channels, arm_period, arm_position, config):
    """Hands channels off at the nominal code rate and chip fraction 0, so that channels
    with one arm time share every epoch. Carrier rates, LFSR states and secondary indices
    are drawn at random."""
    rng = case.rng
    for channel in channels:
        writes = (
            (ARM_TIME, arm_period << 16 | arm_position),
            (INIT_CARRIER_RATE, rng.randint(-60000, 60000) & MASK32),
            (INIT_CODE_RATE, 0x4000_0000),
            (INIT_CODE_PHASE, 0),
            (INIT_DATA_STATES, rng.randrange(1, 0x2000) | rng.randrange(1, 0x2000) << 16),
            (INIT_PILOT_STATES, rng.randrange(1, 0x2000) | rng.randrange(1, 0x2000) << 16),
            (INIT_SECONDARY, rng.randrange(10) | rng.randrange(20) << 8),
            (CONFIG, config),
            (STATUS_INTERVAL, 0),
        )
        for offset, value in writes:
            case.write_channel(channel, offset, value, expect_error=False)
        command(case, channel, HANDOFF)


def mode_change_behind_epoch(case, channel, config, delay):
    """Holds the samples behind the channel's next epoch with the blanker's look-ahead
    filled, and writes a mode change to the given CONFIG `delay` core clocks after the
    last of them is taken. Returns the index of the first expected record after the
    write of CONFIG, the epoch's sample index and the generation before the change."""
    model = case.model.channels[channel]
    case.write_channel(channel, CONFIG, config, expect_error=False)
    first = len(case.expected)
    epoch = case.next_epoch(channel)
    uniform_until(case, epoch + 1 + LOOK_AHEAD)
    case.sync()
    assert model.lane.since_epoch == 0
    generation = model.generation

    case.wait(DRIVE_CLOCKS + delay)
    command(case, channel, MODE_CHANGE, outcome=True)
    case.idle(COMMAND_LINES)
    assert model.generation == (generation + 1) & 0xF and model.state == TRACK
    return first, epoch, generation


def first_period_after(case, channel, change):
    """Checks that the period after the epoch gives the first correlation record of the
    new generation, and marks the record of the epoch's own period optional, because its
    dump may still be on its way when the change is carried out."""
    first, epoch, generation = change
    case.sync()
    samples = case.period_samples
    mine = [record for record in case.expected[first:]
            if record[0] == CORRELATION and record[1] == channel]
    old = [record for record in mine if record[2][1] >> 8 & 0xF == generation]
    new = [record for record in mine if record[2][1] >> 8 & 0xF == (generation + 1) & 0xF]
    assert [record[2][0] for record in old] == [
        (epoch // samples & 0xFFFF) << 16 | epoch % samples]
    assert new and new[0][2][0] >> 16 == (epoch // samples + 1) & 0xFFFF
    assert len(old) + len(new) == len(mine)
    case.optional(old)

    changes = [record[2][0] & 0xFF for record in case.expected[first:]
               if record[0] == STATUS and record[1] == channel]
    assert changes == [TRACK | ((generation + 1) & 0xF) << 4]


# commands across the commit of a loop job
LINE_CLOCKS = 10


class CommitSweep:
    """One channel in Track with closed loops, a second-order code loop, C/N0 over two
    jobs and a status record from every job, handed off afresh for every delay. The
    samples are held behind an epoch whose TRACK job closes an estimate, and the case's
    commands, written `delay` core clocks after that epoch's sample was taken, meet the
    job around its commit step. Each delay is a group whose branch A takes the whole job
    and branch B none of it."""

    CHANNEL = 9
    # A delay counts from the fe_clk edge that takes the epoch sample, and the wait before
    # the command starts as the last look-ahead sample is driven, 35 core clocks later.
    WAIT_START = LOOK_AHEAD * LINE_CLOCKS - LINE_CLOCKS // 2
    SEARCH_PERIODS = 40

    def __init__(self, case):
        self.length = case.rng.randint(100, 110)
        case.idle(30)
        case.setup_codes(length=self.length, short_cycle=self.length)
        self.samples = 4 * self.length
        self.nominal = random_signal(case.rng, self.length, self.length, doppler_limit=300)
        self.config = config_value(spacing=8, tp=1, records=0, loop=1, code_order2=1)
        self.setup = (
            (CARRIER_COEF0, 1 << 26),
            (CARRIER_COEF1, 1 << 24),
            (CODE_COEF0, 1 << 20),
            (CODE_COEF1, 1 << 18),
            (CN0_CONFIG, cn0_value(2, 4, 0)),
        )

    @staticmethod
    def uniform(case, count):
        values = [case.rng.randrange(-8, 8) for _ in range(2 * count)]
        case.samples(values[0::2], values[1::2])
        case.signal_time += count

    def run_to(self, case, line):
        self.uniform(case, line - case.line)

    def quiet_point(self, case):
        self.run_to(case, case.line_of(case.next_epoch(self.CHANNEL)) + self.samples // 4)

    def wait(self, case, delay):
        case.wait(delay - self.WAIT_START)

    def hold_behind_closing_epoch(self, case):
        """Runs to a TRACK job that closes a C/N0 estimate into a new value, and holds the
        samples behind its epoch."""
        channel = case.model.channels[self.CHANNEL]
        for _ in range(self.SEARCH_PERIODS):
            self.quiet_point(case)
            case.sync()
            if channel.state != TRACK or channel.cn0.count != 1 or not channel.cn0.estimate:
                continue
            before = channel.cn0.estimate
            epoch = case.next_epoch(self.CHANNEL)
            self.run_to(case, case.line_of(epoch) + 1 + LOOK_AHEAD)
            case.sync()
            assert channel.lane.since_epoch == 0 and channel.cn0.count == 0
            if channel.cn0.estimate != before:
                return epoch
        raise AssertionError("no job closed a new estimate in %d periods" % self.SEARCH_PERIODS)

    def withdraw_job(self, case):
        """The job of the held epoch never reaches the channel, nor does its periodic
        record."""
        channel = case.model.channels[self.CHANNEL]

        # The model refuses to withdraw a job that wrote a record, so the record is taken
        # back first. The mode change then finds the job within job_samples and undoes it.
        record = case.expected.pop()
        assert record[0] == STATUS and record[1] == self.CHANNEL
        channel.in_flight_emitted = False
        channel.job_samples = channel.lane.since_epoch

    def run(self, case, delays, commands, compare=None):
        """For every delay, commands(branch, delay) is written to both branches, and
        compare(stood, dropped, periodic, generation), where given, checks the words of
        the records from the job's periodic record on."""
        for delay in delays:
            start = hand_off(case, self.CHANNEL, self.nominal,
                             case.signal_time + self.samples + 500, self.config,
                             status_interval=1, coefficients=self.setup)
            self.run_to(case, case.line_of(start.arm_sample) + self.samples)
            epoch = self.hold_behind_closing_epoch(case)
            generation = case.model.channels[self.CHANNEL].generation

            job = len(case.expected) - 1
            periodic = case.expected[job]
            assert periodic[0] == STATUS and periodic[1] == self.CHANNEL
            assert periodic[2][0] >> 16 == (epoch // self.samples) & 0xFFFF
            assert periodic[2][0] & 0xFF == TRACK | generation << 4
            discarded = copy.deepcopy(case)
            self.withdraw_job(discarded)
            for branch in (case, discarded):
                commands(branch, delay)

            if compare is not None:
                compare([record[2] for record in case.expected[job:]],
                        [record[2] for record in discarded.expected[job:]], periodic, generation)
            case.join_branches(discarded, job, delay)


IRQ_ALL = 0x3FFF


def read_irq_status(case, open_bits=0):
    case.read(IRQ_STATUS, mask=MASK32 & ~open_bits, expect_error=False)


def irq_bits(case):
    case.sync()
    return case.model.host.irq_status


def exercise_interrupt(case, bit, settle=40, open_bits=0):
    """One set bit: kept by writes of zeros and of other ones, masked, then cleared.
    open_bits are left out of the reads, for events that a running load may raise again
    at a time the specification leaves open."""
    if not irq_bits(case) & bit:
        raise AssertionError("the scenario did not set %04x" % bit)
    case.write(IRQ_ENABLE, 0, expect_error=False)
    read_irq_status(case, open_bits)
    case.write(IRQ_STATUS, 0, expect_error=False)
    read_irq_status(case, open_bits)
    case.write(IRQ_STATUS, IRQ_ALL & ~bit, expect_error=False)
    read_irq_status(case, open_bits)
    if not irq_bits(case) & bit:
        raise AssertionError("writes to other bits cleared %04x" % bit)

    # the pin stays low while only other bits are enabled, and rises with its own
    case.write(IRQ_ENABLE, IRQ_ALL & ~bit, expect_error=False)
    read_irq_status(case, open_bits)
    case.wait(24)
    read_irq_status(case, open_bits)
    case.write(IRQ_ENABLE, bit, expect_error=False)
    read_irq_status(case, open_bits)
    case.wait(24)
    read_irq_status(case, open_bits)
    if not case.model.irq:
        raise AssertionError("irq is not expected high for %04x" % bit)

    case.write(IRQ_STATUS, bit, expect_error=False)
    read_irq_status(case, open_bits)
    case.wait(24)
    read_irq_status(case, open_bits)
    case.write(IRQ_ENABLE, 0, expect_error=False)
    if settle:
        case.idle(settle)



# aided reacquisition and automatic handoff
REACQ_CONFIG = 0x240
REACQ_THRESHOLD = 0x244
FALLBACK_REACQUIRE = 2
REACQUIRE = 5
PEAKS = 5
HOST = 31
AUTO_HANDOFF = 1 << 5
IRQ_SEARCH_DONE = 1 << 2
CODE_PER_CARRIER = 37347542


def reacq_value(blocks, terms, coherent, scale=0):
    return blocks | terms << 8 | coherent << 16 | scale << 24


def bin_rate(frequency):
    """Carrier rate of a bin in 2^-32 cycles per capture sample."""
    return signed32((frequency * 53740) >> 8)


def code_doppler(rate, length):
    return signed32((rate * 2 * length * CODE_PER_CARRIER) >> 31)


def peak_handoff(words, rate, reference, coherent, terms, length, code_nominal=0x4000_0000):
    """INIT_CARRIER_RATE, INIT_CODE_RATE and ARM_TIME that an automatic handoff writes
    for the best peak of a record, worked out apart from the model."""
    offset = words[4] & 0xFFFF
    arm_period = (words[1] + coherent * terms - 1 + 8) & MASK32
    elapsed = (arm_period - reference) & MASK32
    start = ((offset << 32) + (1 << 31) - elapsed * code_doppler(rate, length)) >> 32
    carrier = rate >> 1
    code = code_nominal + ((carrier * CODE_PER_CARRIER) >> 32)
    code = min(max(code, 0), MASK32)
    arm = (arm_period & 0xFFFF) << 16 | 2 * (start % (2 * length))
    return carrier & MASK32, code, arm


def epoch_signal(rng, length, doppler, position):
    """A signal whose code epochs fall close to the given sample position of the block's
    periods, so that the channel's dumps stay clear of the capture boundary."""
    from dgnmodel.signal import Signal
    chips = (10.23e6 + doppler / 115) * position / 40.92e6
    return Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                  length=length, short_cycle=min(1000, length), code_phase=-chips % length,
                  doppler=doppler, carrier_phase=rng.random(), data_index=rng.randrange(10),
                  pilot_index=rng.randrange(20),
                  symbols=[rng.choice((-1, 1)) for _ in range(40)])


def reacquiring_channel(case, channel, satellite, earliest, lock_misses=2):
    """Hands a channel off on a signal with fallback 2 and aiding at the signal's Doppler.

    Fallback 2 needs a synchronized pilot, so the channel starts in Pull-in with two Costas
    periods and goes through NH sync to Track.  Of the next sixteen epochs it takes
    the one where the signal's carrier phase is closest to the carrier NCO's start phase
    of 0, so the loops start in lock and can be narrow, and noise moves the rates little
    once the signal goes.  pull_in() sets the pull-in that follows an automatic handoff.
    """
    from dgnmodel.signal import carrier_rate_word, handoff
    samples = 4 * satellite.length

    def misalignment(start):
        phase = float(satellite.carrier_phase(start.arm_sample)) % 1
        return min(phase, 1 - phase)

    starts = [handoff(satellite, earliest + k * samples) for k in range(16)]
    earliest = min(starts, key=misalignment).arm_sample
    case.write_channel(channel, CARRIER_AIDING, carrier_rate_word(satellite.doppler),
                       expect_error=False)
    case.write_channel(channel, AIDING_COMMIT, 0, expect_error=False)
    setup = loop_gains(samples, tp=1, fll_gain=0.1, costas_hz=200.0, pll_hz=50.0) + (
        (PULLIN_CONFIG, pullin_value(0, 2, fallback=FALLBACK_REACQUIRE)),
        (SYNC_CONFIG, sync_value(1, margin=24, shift=4)),
        (SYNC_THRESHOLD, 1 << 12),
        (LOCK_CONFIG, lock_value(2048, 4, lock_misses)),
        (CN0_CONFIG, cn0_value(8, 4, 640)),
    )
    config = config_value(spacing=8, tp=1, pullin=1, records=0, loop=1, carrier_aided=1)
    return hand_off(case, channel, satellite, earliest, config, coefficients=setup)


def pull_in(case, channel, fll=4, costas=40):
    case.write_channel(channel, PULLIN_CONFIG,
                       pullin_value(fll, costas, fallback=FALLBACK_REACQUIRE, tries=2),
                       expect_error=False)


def settle(case, channel, start, signals, cn0):
    """Runs from a reacquiring channel's arm time until it tracks in lock, then sets the
    pull-in of its later handoffs."""
    model = case.model.channels[channel]
    case.run_to(start.arm_sample + 40 * 4 * model.lane.code.length, signals, cn0)
    for _ in range(30):
        if case.state(channel) == TRACK and model.lock.locked:
            break
        case.run_periods(1, signals, cn0)
    assert case.state(channel) == TRACK and model.lock.locked and model.pilot_synced
    case.quiet_point(channel, signals, cn0)
    pull_in(case, channel)



# C/N0 estimate kept through Reacquire
COAST_CHANNEL = 3
COAST_INTERVALS = 4
COAST_CN0 = 66.0
# the carrier NCO's wipe at phase 0 lies at 26.6 degrees
COAST_PHASE = 0.074


def coast_then_track(case, coasts, status_interval=0, cn0_minimum=False):
    """A channel on a strong signal with its true carrier aiding locks in Track and closes
    an estimate, loses lock to a LOCK_CONFIG that no job meets, and falls back to
    Reacquire, where a host job holds the engine so its request waits. After the given
    number of coast jobs a mode change returns it to Track. Checks that the kept estimate
    shows in every status record until N TRACK jobs of the new run close one, and that
    coast jobs change neither the moments nor the lock. With cn0_minimum the lock needs
    the kept estimate's whole dB-Hz."""
    from math import log10

    from dgnmodel import engine
    from dgnmodel.signal import carrier_rate_word, handoff
    channel = COAST_CHANNEL
    model = case.model.channels[channel]
    length = case.rng.randint(64, 100)
    satellite = short_code_signal(case, length, length)
    signals = [satellite]
    samples = 4 * length
    offset = round(-160 * log10(samples / SAMPLE_RATE))
    start = handoff(satellite, samples + 500)
    satellite.carrier_phase0 += COAST_PHASE - float(satellite.carrier_phase(start.arm_sample))

    case.write_channel(channel, CARRIER_AIDING, carrier_rate_word(satellite.doppler),
                       expect_error=False)
    case.write_channel(channel, AIDING_COMMIT, 0, expect_error=False)
    setup = loop_gains(samples, tp=1, pll_hz=50.0) + (
        (PULLIN_CONFIG, pullin_value(0, 0, fallback=FALLBACK_REACQUIRE)),
        (LOCK_CONFIG, lock_value(64, 2, 3)),
        (CN0_CONFIG, cn0_value(COAST_INTERVALS, 4, offset)),
    )
    config = config_value(spacing=8, tp=1, records=0, loop=1, carrier_aided=1)
    hand_off(case, channel, satellite, start.arm_sample, config,
             status_interval=status_interval, coefficients=setup)

    # locked, with an estimate just closed
    for _ in range(200):
        case.quiet_point(channel, signals, COAST_CN0)
        case.sync()
        if (case.state(channel) == TRACK and model.lock.locked and not model.cn0.count
                and 0 < model.cn0.estimate < 0xFFFF):
            break
    else:
        raise AssertionError("the channel never locked with an estimate")

    # the host job outlasts the coast jobs, so the request never reaches the engine
    for address, data in engine.job_writes(bin_count=1, block_count=2, replays=2,
                                           terms=coasts + 40, threshold=MASK32,
                                           reference=case.model.last_period + 1):
        case.write(address, data, expect_error=False)
    case.write(engine.JOB_PUSH, 0, expect_error=False)

    # lost lock, fallback 2
    case.write_channel(channel, LOCK_CONFIG, lock_value(0xFFF, 2, 2), expect_error=False)
    for _ in range(20):
        case.quiet_point(channel, signals, COAST_CN0)
        if case.state(channel) == REACQUIRE:
            break
    assert case.state(channel) == REACQUIRE, "the channel kept its lock"
    kept = model.cn0.estimate
    assert 0 < kept < 0xFFFF, "the kept estimate %04x cannot show a loss" % kept
    reacquire = len(case.expected_records(STATUS, channel)) - 1
    record = case.expected_records(STATUS, channel)[reacquire]
    assert record[2][0] & 7 == REACQUIRE and record[2][3] == kept
    minimum = kept >> 4 if cn0_minimum else 0
    assert minimum or not cn0_minimum
    case.write_channel(channel, LOCK_CONFIG, lock_value(0x100, 2, 2, minimum),
                       expect_error=False)

    # coast jobs add nothing to the estimate or the lock
    for _ in range(coasts + 4):
        if model.coast_jobs >= coasts:
            break
        case.quiet_point(channel, signals, COAST_CN0)
        assert (model.cn0.estimate, model.cn0.s2, model.cn0.s4, model.cn0.count) == (
            kept, 0, 0, 0)
        assert not (model.lock.locked or model.lock.hits or model.lock.misses)
    assert model.coast_jobs == coasts and case.state(channel) == REACQUIRE
    assert case.model.engine.run.job.source == HOST and model.requested
    assert len(case.expected_records(STATUS, channel)) == reacquire + 1

    # back to Track, the new run's TRACK jobs counted period by period
    before = len(case.expected_records(STATUS, channel))
    command(case, channel, MODE_CHANGE, outcome=True)
    assert case.state(channel) == TRACK
    counts = []
    shown = []
    locked_at = None
    for _ in range(COAST_INTERVALS + 1):
        case.quiet_point(channel, signals, COAST_CN0)
        case.sync()
        counts.append(model.cn0.count)
        shown.append([record[2] for record in case.expected_records(STATUS, channel)[before:]])
        before += len(shown[-1])
        if model.lock.locked and locked_at is None:
            locked_at = model.cn0.count
        if model.cn0.count == COAST_INTERVALS - 1 and not status_interval:
            # the closing job then reports
            case.write_channel(channel, STATUS_INTERVAL, 1, expect_error=False)
    assert counts == [0] + list(range(1, COAST_INTERVALS)) + [0], counts
    fresh = model.cn0.estimate
    assert fresh != kept, "the new run closed the kept value again"
    assert shown[-1] and {words[3] for words in shown[-1]} == {fresh}
    earlier = sum(shown[:-1], [])
    assert len(earlier) >= 2, "no status record between the mode change and the close"
    assert earlier[0][0] & 7 == TRACK and not earlier[0][0] >> 8 & 1
    assert {words[3] for words in earlier} == {kept}
    assert locked_at is not None and 0 < locked_at < COAST_INTERVALS, locked_at

    case.read_channel(channel, CHANNEL_STATUS, mask=0x3FF7)
    command(case, channel, STOP, outcome=True)
    case.write(engine.JOB_CANCEL, 0, expect_error=False)
    case.run_periods(2, signals, COAST_CN0)
    case.read(engine.JOB_STATUS)
    return kept, fresh

# resets of both domains
LINE_CLOCKS = 10
CORE_OPEN_EDGES = 4
FRONT_OPEN_EDGES = 3


def both_resets(case, fe_start, fe_lines, clocks):
    """A front-end reset of fe_lines lines and a core reset of `clocks` core clocks that
    overlap. Lines are counted from line 0, on whose drive edge the core reset falls, so
    fe_start is negative when the front end goes first. Samples are presented under both
    resets, the edges the specification leaves open stay quiet and the returned line is the
    first whose sample must be taken: the fifth fe_clk edge after the core's release or the
    fourth after the front end's, whichever is later."""
    if fe_start >= 0 and fe_start * LINE_CLOCKS >= clocks:
        raise ValueError("the front-end reset starts after the core reset ends")
    if fe_start < 0 and (fe_start + fe_lines) * LINE_CLOCKS <= 0:
        raise ValueError("the front-end reset ends before the core reset starts")

    # The core pin falls on the first falling core_clk edge after line 0 is driven and
    # rises `clocks` falling edges later, 0.5 to 1.5 clocks past the nominal point. Line m
    # is sampled 5 + 10 m clocks after the drive edge of line 0, so a length that puts an
    # edge inside that window is refused.
    if (clocks + 1 - LINE_CLOCKS // 2) % LINE_CLOCKS == 0:
        raise ValueError("a core reset of %d clocks ends on an unknown fe_clk edge" % clocks)
    core_edge = 0
    while LINE_CLOCKS // 2 + LINE_CLOCKS * core_edge < clocks + 1.5:
        core_edge += 1
    fe_end = fe_start + fe_lines
    first = max(core_edge + CORE_OPEN_EDGES, fe_end + FRONT_OPEN_EDGES)

    def present(line):
        value = (case.rng.randint(-8, 7), case.rng.randint(-8, 7))
        if fe_start <= line < fe_end:
            case.fe_reset_flowing(1, iter([value]))
        elif line < 0 or line < core_edge:
            case.lost_sample(*value)
        else:
            case.idle(1)

    case.idle(40)
    if fe_start < 0:
        case.sync()
        case.model.fe_reset()
    for line in range(min(fe_start, 0), 1):
        present(line)
    case.core_reset(clocks)
    for line in range(1, first):
        present(line)
    return first

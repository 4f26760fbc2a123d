MASK32 = 0xFFFF_FFFF

CHANNELS = 16
LANES = 2
FIFO_DEPTH = 1024

ID_VALUE = 0x4447_4E01
CAPABILITY_VALUE = CHANNELS | (LANES << 8)
ENGINE_BUILT = 1 << 16
REACQUIRE_BUILT = 1 << 17

# global window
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

# front-end window
BLANK_CONFIG = 0x100
BLANK_COUNT = 0x104
HIST_WINDOW = 0x108
HIST_I0 = 0x140
HIST_Q0 = 0x170
HIST_BINS = 9

# search window, owned by the acquisition engine
SEARCH_BASE = 0x200
SEARCH_END = 0x300

# channel window
CHANNEL_BASE = 0x800
CHANNEL_STRIDE = 0x80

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
PULLIN_CONFIG = 0x34
SYNC_CONFIG = 0x38
SYNC_THRESHOLD = 0x3C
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
FLL_COEF = 0x70
PULLIN_COEF0 = 0x74
PULLIN_COEF1 = 0x78
CN0_CONFIG = 0x7C

COMMAND_HANDOFF = 1
COMMAND_STOP = 2
COMMAND_MODE = 3

CONFIG_RESET = 0x0000_0110

# fallbacks
FALLBACK_PULLIN = 0
FALLBACK_CODE_ONLY = 1
FALLBACK_REACQUIRE = 2
FALLBACK_STOP = 3

# channel states
IDLE = 0
ARMED = 1
PULLIN = 2
NH_SYNC = 3
TRACK = 4
REACQUIRE = 5
RUNNING = (PULLIN, NH_SYNC, TRACK, REACQUIRE)

# track modes
TRACK_PILOT_PLL = 0
TRACK_DUAL_CUSUM = 1
TRACK_CODE_ONLY = 2

# interrupt status bits
IRQ_FIFO_LEVEL = 0
IRQ_FIFO_OVERFLOW = 1
IRQ_SEARCH_DONE = 2
IRQ_TIC_LATCHED = 3
IRQ_LOCK_CHANGE = 4
IRQ_STATE_CHANGE = 5
IRQ_SAMPLE_OVERFLOW = 6
IRQ_SAMPLE_GAP = 7
IRQ_DUMP_OVERRUN = 8
IRQ_LOOP_LATE = 9
IRQ_TIC_OVERRUN = 10
IRQ_MISSED_ARM = 11
IRQ_SEARCH_SKIP = 12
IRQ_JOB_REFUSED = 13
IRQ_MASK = 0x3FFF

# record types and lengths
RECORD_CORRELATION = 1
RECORD_SYMBOL = 2
RECORD_OBSERVABLES = 3
RECORD_STATUS = 4
RECORD_PEAKS = 5
LENGTH = {1: 14, 2: 2, 3: 6, 4: 4, 5: 12}

# reset values of the code registers: the L5 codes
L5_TAPS = 0x18ED_1B00
L5_CODE_LENGTH = 0x1FFE_27F6
L5_SEC_DATA = 0x0A00_02B0
L5_SEC_PILOT = 0x1407_2B20

# storage registers: offset -> (writable bits, reset value)
GLOBAL_STORAGE = {
    DATA_TAPS: (0x1FFF_1FFF, L5_TAPS),
    PILOT_TAPS: (0x1FFF_1FFF, L5_TAPS),
    CODE_LENGTH: (0x3FFF_3FFF, L5_CODE_LENGTH),
    SEC_DATA: (0x1F0F_FFFF, L5_SEC_DATA),
    SEC_PILOT: (0x1F0F_FFFF, L5_SEC_PILOT),
    CODE_NOMINAL: (MASK32, 0x4000_0000),
    IRQ_ENABLE: (IRQ_MASK, 0),
    FIFO_THRESHOLD: (0xFFF, 512),
}

FRONT_STORAGE = {
    BLANK_CONFIG: (0x00FF_FF0F, 0),
    HIST_WINDOW: (MASK32, 0),
}

CHANNEL_STORAGE = {
    CONFIG: (0x03FB_7F1F, CONFIG_RESET),
    STATUS_INTERVAL: (0xFFFF, 0),
    ARM_TIME: (MASK32, 0),
    INIT_CARRIER_RATE: (MASK32, 0),
    INIT_CODE_RATE: (MASK32, 0),
    INIT_CODE_PHASE: (MASK32, 0),
    INIT_DATA_STATES: (0x1FFF_1FFF, 0),
    INIT_PILOT_STATES: (0x1FFF_1FFF, 0),
    INIT_SECONDARY: (0x1F1F, 0),
    RATE_CARRIER: (MASK32, 0),
    PULLIN_CONFIG: (0x00F3_FFFF, 0),
    SYNC_CONFIG: (0x000F_FFFF, 0),
    SYNC_THRESHOLD: (MASK32, 0),
    CARRIER_COEF0: (MASK32, 0),
    CARRIER_COEF1: (MASK32, 0),
    CARRIER_COEF2: (MASK32, 0),
    CODE_COEF0: (MASK32, 0),
    CODE_COEF1: (MASK32, 0),
    CODE_COEF2: (MASK32, 0),
    CARRIER_AIDING: (MASK32, 0),
    CODE_AIDING: (MASK32, 0),
    CUSUM_DRIFT: (0xFF_FFFF, 0),
    CUSUM_THRESHOLD: (0x7FFF_FFFF, 0),
    LOCK_CONFIG: (MASK32, 0),
    FLL_COEF: (MASK32, 0),
    PULLIN_COEF0: (MASK32, 0),
    PULLIN_COEF1: (MASK32, 0),
    CN0_CONFIG: (0xFFFF_0FFF, 0),
}

CHANNEL_WRITE_ONLY = (COMMAND, RATE_CODE, AIDING_COMMIT)

LEGAL_TP = frozenset([1, 2, 5] + list(range(10, 101, 10)))


def s32(value):
    value &= MASK32
    return value - (1 << 32) if value & 0x8000_0000 else value


def u32(value):
    return value & MASK32


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def code_length_legal(value):
    length = field(value, 13, 0)
    short_cycle = field(value, 29, 16)
    return 16 <= length <= 10230 and short_cycle >= 1


def secondary_legal(value):
    return 1 <= field(value, 28, 24) <= 20


def config_legal(value):
    spacing = field(value, 4, 0)
    tp = field(value, 14, 8)
    mode = field(value, 17, 16)
    return 4 <= spacing <= 16 and tp in LEGAL_TP and mode != 3


def sync_config_legal(value):
    return field(value, 7, 0) != 0


CHANNEL_LEGAL = {
    CONFIG: config_legal,
    SYNC_CONFIG: sync_config_legal,
}


class Config:
    """CONFIG fields as read by a handoff."""

    def __init__(self, value):
        self.value = value
        self.spacing = field(value, 4, 0)
        self.tp = field(value, 14, 8)
        self.track_mode = field(value, 17, 16)
        self.start_pullin = bool(value >> 19 & 1)
        self.records = bool(value >> 20 & 1)
        self.loop = bool(value >> 21 & 1)
        self.carrier_aided = bool(value >> 22 & 1)
        self.carrier_order3 = bool(value >> 23 & 1)
        self.code_order2 = bool(value >> 24 & 1)
        self.symbols = bool(value >> 25 & 1)


def make_config(spacing=8, tp=1, track_mode=TRACK_PILOT_PLL, start_pullin=False,
                records=True, loop=False, carrier_aided=False, carrier_order3=False,
                code_order2=False, symbols=False):
    return (spacing | tp << 8 | track_mode << 16 | int(start_pullin) << 19
            | int(records) << 20 | int(loop) << 21 | int(carrier_aided) << 22
            | int(carrier_order3) << 23 | int(code_order2) << 24 | int(symbols) << 25)


class PullinConfig:
    """PULLIN_CONFIG fields."""

    def __init__(self, value):
        self.fll_periods = field(value, 7, 0)
        self.costas_periods = field(value, 15, 8)
        self.fallback = field(value, 17, 16)
        self.tries = field(value, 23, 20)


def make_pullin_config(fll_periods=0, costas_periods=0, fallback=FALLBACK_PULLIN, tries=1):
    return fll_periods | costas_periods << 8 | fallback << 16 | tries << 20


class SyncConfig:
    """SYNC_CONFIG fields."""

    def __init__(self, value):
        self.windows = field(value, 7, 0)
        self.margin = field(value, 15, 8)
        self.shift = field(value, 19, 16)


def make_sync_config(windows=1, margin=0, shift=0):
    return windows | margin << 8 | shift << 16


class LockConfig:
    """LOCK_CONFIG fields."""

    def __init__(self, value):
        self.threshold = field(value, 11, 0)
        self.hits = field(value, 17, 12)
        self.misses = field(value, 23, 18)
        self.cn0_minimum = field(value, 31, 24)


def make_lock_config(threshold=0, hits=1, misses=1, cn0_minimum=0):
    return threshold | hits << 12 | misses << 18 | cn0_minimum << 24


class Cn0Config:
    """CN0_CONFIG fields."""

    def __init__(self, value):
        self.intervals = field(value, 7, 0)
        self.shift = field(value, 11, 8)
        offset = field(value, 31, 16)
        self.offset = offset - (1 << 16) if offset >> 15 else offset


def make_cn0_config(intervals=0, shift=0, offset=0):
    return intervals | shift << 8 | (offset & 0xFFFF) << 16


def channel_address(channel, offset):
    return CHANNEL_BASE + CHANNEL_STRIDE * channel + offset


def wrap32(value):
    return s32(value)

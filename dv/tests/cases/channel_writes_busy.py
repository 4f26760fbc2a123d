from common import (ARM_TIME, CARRIER_AIDING, CARRIER_COEF0, CARRIER_COEF1, CARRIER_COEF2,
                    CHANNEL_STATUS, CN0_CONFIG, CODE_AIDING, CODE_COEF0, CODE_COEF1,
                    CODE_COEF2, CONFIG, CUSUM_DRIFT, CUSUM_THRESHOLD, FLL_COEF, HANDOFF,
                    INIT_CARRIER_RATE, INIT_CODE_PHASE, INIT_CODE_RATE, INIT_DATA_STATES,
                    INIT_PILOT_STATES, INIT_SECONDARY, LOCK_CONFIG, PULLIN_COEF0, PULLIN_COEF1,
                    PULLIN_CONFIG, RATE_CARRIER, STATUS, STATUS_INTERVAL, SYNC_CONFIG,
                    SYNC_THRESHOLD, TRACK, Case, command, config_value, loop_gains,
                    prepare_handoff)
from dgnmodel.signal import Signal

# 430 chips and more keep every loop result of sixteen channels on time
LENGTH = 450
SHORT_CYCLE = 440
SAMPLES = 4 * LENGTH
CN0 = 50.0
ROUNDS = 48
MODEL_LINES = 5
ANSWER_CLOCKS = 48
COMMAND_LINES = 120
LEGAL_TP = [1, 2, 5] + list(range(10, 101, 10))

case = Case(seed=23)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=SHORT_CYCLE)
case.limit(ANSWER_CLOCKS)

# one code phase for every satellite, so every channel dumps on the same sample
phase = rng.uniform(0, LENGTH)
satellites = [Signal((0x1FFF, rng.randrange(1, 0x2000)), (0x1FFF, rng.randrange(1, 0x2000)),
                     length=LENGTH, short_cycle=SHORT_CYCLE, code_phase=phase,
                     doppler=rng.uniform(-500, 500), carrier_phase=rng.random(),
                     data_index=rng.randrange(10), pilot_index=rng.randrange(20),
                     symbols=[rng.choice((-1, 1)) for _ in range(8)])
              for _ in range(16)]
CONFIG_TRACK = config_value(tp=1, records=1, loop=1, carrier_aided=1)
gains = loop_gains(SAMPLES, tp=1, pll_hz=50.0)


def start(channel, earliest):
    arm = prepare_handoff(case, channel, satellites[channel], earliest, CONFIG_TRACK,
                          status_interval=1, coefficients=gains)
    return arm.arm_sample


arms = {start(channel, SAMPLES + 100) for channel in range(16)}
assert len(arms) == 1, arms
for channel in range(16):
    command(case, channel, HANDOFF)
case.idle(300)
case.run_to(case.line + 4 * SAMPLES, satellites, CN0)


def legal_config():
    return config_value(spacing=rng.randint(4, 16), tp=rng.choice(LEGAL_TP),
                        track_mode=rng.randrange(3), pullin=rng.randrange(2),
                        records=rng.randrange(2), loop=rng.randrange(2),
                        carrier_aided=rng.randrange(2), carrier_order3=rng.randrange(2),
                        code_order2=rng.randrange(2), symbols=rng.randrange(2))


def word():
    return rng.getrandbits(32)


# registers that a channel in Track with second-order filters in TRACK_MODE 0 never reads,
# so writes to them leave its records as they are
UNUSED = {
    PULLIN_CONFIG: word,
    SYNC_CONFIG: lambda: rng.randint(1, 255) | rng.getrandbits(12) << 8,
    SYNC_THRESHOLD: word,
    CARRIER_COEF2: word,
    CODE_COEF2: word,
    CUSUM_DRIFT: word,
    CUSUM_THRESHOLD: word,
    FLL_COEF: word,
    PULLIN_COEF0: word,
    PULLIN_COEF1: word,
    RATE_CARRIER: word,
    CARRIER_AIDING: word,
    CODE_AIDING: word,
}
# registers read only by a handoff
HANDOFF_ONLY = {
    CONFIG: legal_config,
    ARM_TIME: word,
    INIT_CARRIER_RATE: word,
    INIT_CODE_RATE: word,
    INIT_CODE_PHASE: word,
    INIT_DATA_STATES: word,
    INIT_PILOT_STATES: word,
    INIT_SECONDARY: lambda: rng.randrange(10) | rng.randrange(20) << 8,
}

# registers that every loop job reads, written again with the value they hold
READ_BY_JOBS = (CARRIER_COEF0, CARRIER_COEF1, CODE_COEF0, CODE_COEF1, STATUS_INTERVAL,
                LOCK_CONFIG, CN0_CONFIG)

final_earliest = None
for index in range(ROUNDS):
    target = index % 16
    neighbour = (target + 1 + index // 16) % 16
    epoch = case.next_epoch(0)
    if case.line_of(epoch) - 20 < case.line:
        case.run_to(case.line_of(epoch) + 40, satellites, CN0)
        epoch = case.next_epoch(0)
    for channel in range(16):
        assert case.state(channel) == TRACK and abs(case.next_epoch(channel) - epoch) <= 2

    # a sweep over the sixteen dumps and their loop jobs, to 6,000 clocks after the epoch
    # sample
    offset = 127 * index % 6000
    case.run_to(case.line_of(epoch) + MODEL_LINES + offset // 10, satellites, CN0)
    case.sync()
    if offset % 10:
        case.wait(offset % 10)

    # The last sixteen rounds stage each channel's next handoff in place of the random
    # values, so the stored values are used after the sweep.
    if index >= ROUNDS - 16:
        if final_earliest is None:
            final_earliest = epoch + 24 * SAMPLES
        start(target, final_earliest)
        written = dict(UNUSED)
    else:
        written = {**UNUSED, **HANDOFF_ONLY}
    for register in rng.sample(sorted(written), 8):
        case.write_channel(target, register, written[register](), expect_error=False)
        case.read_channel(target, register)
        case.read_channel(neighbour, register)
    for register in rng.sample(READ_BY_JOBS, 3):
        case.write_channel(target, register, case.model.channels[target].regs[register],
                           expect_error=False)
        case.read_channel(target, register)
        case.read_channel(neighbour, register)
    case.write_channel(target, CONFIG, legal_config() | 3 << 16, expect_error=True)
    case.read_channel(target, CONFIG)
    case.read_channel(target, CHANNEL_STATUS)
    case.read_channel(neighbour, CHANNEL_STATUS)
    case.run_to(case.line + SAMPLES // 2, satellites, CN0)

# the staged handoffs, carried out with the samples held
case.idle(20)
for channel in range(16):
    command(case, channel, HANDOFF)
case.idle(16 * COMMAND_LINES)
case.sync()
assert all(case.model.channels[channel].state == 1 for channel in range(16))
case.run_to(case.line_of(final_earliest) + 6 * SAMPLES, satellites, CN0)
case.sync()
assert all(case.state(channel) == TRACK for channel in range(16))
for channel in range(16):
    case.read_channel(channel, CHANNEL_STATUS)
    case.read_channel(channel, INIT_CODE_RATE)
case.run_to(case.line + 300, satellites, CN0)

assert case.expected_count(STATUS) > 16 * ROUNDS
case.finish()

from dgnmodel import Dgn, regs


def setup_code(dgn, length=16, short_cycle=None, data_taps=0, pilot_taps=0, sec_data=(0, 1),
               sec_pilot=(0, 1)):
    short_cycle = length if short_cycle is None else short_cycle
    writes = [
        (regs.DATA_TAPS, data_taps),
        (regs.PILOT_TAPS, pilot_taps),
        (regs.CODE_LENGTH, length | short_cycle << 16),
        (regs.SEC_DATA, sec_data[0] | sec_data[1] << 24),
        (regs.SEC_PILOT, sec_pilot[0] | sec_pilot[1] << 24),
    ]
    for address, data in writes:
        assert not dgn.write(address, data)


def channel_write(dgn, channel, offset, data):
    return dgn.write(regs.channel_address(channel, offset), data)


def channel_read(dgn, channel, offset):
    return dgn.read(regs.channel_address(channel, offset))


def start_channel(dgn, channel, config, arm_time=0, carrier_rate=0, code_rate=0x4000_0000,
                  code_phase=0, data_states=0, pilot_states=0, secondary=0):
    writes = [
        (regs.CONFIG, config),
        (regs.ARM_TIME, arm_time),
        (regs.INIT_CARRIER_RATE, carrier_rate & regs.MASK32),
        (regs.INIT_CODE_RATE, code_rate),
        (regs.INIT_CODE_PHASE, code_phase),
        (regs.INIT_DATA_STATES, data_states),
        (regs.INIT_PILOT_STATES, pilot_states),
        (regs.INIT_SECONDARY, secondary),
        (regs.COMMAND, regs.COMMAND_HANDOFF),
    ]
    for offset, data in writes:
        assert not channel_write(dgn, channel, offset, data)


def lead_in(dgn, periods=1):
    """Zero samples up to the start of a later period; returns that period's arm time.

    Before the first sample the current position is position 0 of period 0, so a
    handoff of a new block can't arm on its first sample.
    """
    push(dgn, periods * dgn.period_samples(), i=0, q=0)
    return periods << 16


def push(dgn, count, i=1, q=0, tics=()):
    tics = set(tics)
    for k in range(count):
        dgn.sample(i, q, k in tics)


def signed(word):
    return word - (1 << 32) if word >> 31 else word


def by_type(records, record_type):
    return [r for r in records if r.type == record_type]


def new_block(slow=False):
    return Dgn(slow=slow)

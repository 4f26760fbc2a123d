from common import (ARM_TIME, BLANK_COUNT, CHANNEL_STATUS, CODE_LENGTH, COMMAND, CONFIG,
                    CORRELATION, HANDOFF, HIST_I0, HIST_WINDOW, ID, INIT_CODE_RATE,
                    IRQ_SAMPLE_GAP, IRQ_STATUS, PERIOD_COUNT, RATE_CARRIER, RATE_CODE,
                    SAMPLE_POS, STATUS, STOP, Case, config_value, hand_off, prepare_handoff,
                    random_signal)
from dgnmodel.signal import carrier_rate_word, code_rate_word

LENGTH = 1023
SAMPLES = 4 * LENGTH
CN0 = 45.0
SILENCE = 3000

case = Case()
rng = case.rng

case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=1000)
channels = (1, 4, 8, 15)
satellites = {channel: random_signal(rng, LENGTH) for channel in channels}
signals = list(satellites.values())
for channel in channels[:3]:
    hand_off(case, channel, satellites[channel], SAMPLES + 300 * channel,
             config_value(spacing=rng.randint(4, 16), tp=1, records=1))
case.idle(400)
case.run_to(case.line + 3 * SAMPLES, signals, CN0)


def clear_of_epochs(margin=60):
    """Runs on until no running channel has an epoch near the held samples."""
    while True:
        case.sync()
        index = len(case.fed_lines)
        near = [channel for channel in channels if case.model.channels[channel].state == 4
                and case.next_epoch(channel) - index < margin]
        if not near:
            return
        case.run_to(case.line + 2 * margin, signals, CN0)


def silent_traffic(rated, stopped, started, earliest, step):
    """Host traffic while no sample reaches the core; `step` emits each stretch of silence."""
    step(100)
    for address in (ID, SAMPLE_POS, PERIOD_COUNT, CODE_LENGTH, BLANK_COUNT, HIST_WINDOW,
                    HIST_I0):
        case.read(address, expect_error=False)
    step(200)
    doppler = satellites[rated].doppler + rng.uniform(-300, 300)
    case.write_channel(rated, RATE_CARRIER, carrier_rate_word(doppler) & 0xFFFFFFFF,
                       expect_error=False)
    case.write_channel(rated, RATE_CODE, code_rate_word(doppler), expect_error=False)
    step(200)
    case.write_channel(stopped, COMMAND, STOP, expect_error=False)
    case.read_channel(stopped, CHANNEL_STATUS)
    step(200)
    prepare_handoff(case, started, satellites[started], earliest,
                    config_value(spacing=rng.randint(4, 16), tp=1, records=1))
    case.write_channel(started, COMMAND, HANDOFF, expect_error=False)
    step(100)
    for channel in channels:
        for offset in (CHANNEL_STATUS, CONFIG, ARM_TIME, INIT_CODE_RATE):
            case.read_channel(channel, offset)
    step(SILENCE - 800)


def held_in_reset(count):
    for _ in range(count):
        case._append(False, fe_reset=True)


# rate change, stop and handoff with the front end held in reset
clear_of_epochs()
case.idle(20)
case.sync()
case.model.fe_reset()
held_in_reset(10)
silent_traffic(1, 4, 15, case.signal_time + SAMPLES // 2, held_in_reset)
case.idle(20)
case.read(IRQ_STATUS, mask=IRQ_SAMPLE_GAP)
case.write(IRQ_STATUS, IRQ_SAMPLE_GAP, expect_error=False)
case.read(IRQ_STATUS, mask=IRQ_SAMPLE_GAP)
case.run_to(case.line + 3 * SAMPLES, signals, CN0)

# the same on other channels with the port idle and no reset
clear_of_epochs()
silent_traffic(15, 8, 4, case.signal_time + SAMPLES // 2, case.idle)
case.read(IRQ_STATUS, mask=IRQ_SAMPLE_GAP)
case.run_to(case.line + 5 * SAMPLES, signals, CN0)
for channel in channels:
    case.read_channel(channel, CHANNEL_STATUS, mask=0x7F7)

for channel, generation in ((15, 1), (4, 3), (1, 1)):
    records = [record for record in case.expected_records(CORRELATION, channel)
               if record[2][1] >> 8 & 0xF == generation]
    assert len(records) >= 3, (channel, len(records))
assert case.expected_count(STATUS) >= 12
case.finish()

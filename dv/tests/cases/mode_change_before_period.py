from common import (CHANNEL_STATUS, CONFIG, CORRELATION, MODE_CHANGE, STATUS, TRACK, Case,
                    command, config_value, hand_off, loop_gains, short_code_signal)

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 50.0
CHANNEL = 11
STATUS_MASK = 0x3FF7
# the four samples after the epoch stay in the blanker's look-ahead, so the epoch sample
# is processed and the next period has not begun
LOOK_AHEAD = 4
# a quarter period for the epoch's dump and loop job, then the command's 1,000 clocks
JOB_LINES = SAMPLES // 4
COMMAND_LINES = 120

case = Case(seed=37)
satellite = short_code_signal(case, LENGTH, 290)
model = case.model.channels[CHANNEL]

# track with closed loops, a correlation and a status record every period
config = config_value(spacing=8, tp=1, records=1, loop=1, carrier_aided=1)
setup = loop_gains(SAMPLES, tp=1, pll_hz=50.0)
hand_off(case, CHANNEL, satellite, SAMPLES + 500, config, status_interval=1,
         coefficients=setup)
case.run_periods(6, [satellite], CN0)
assert case.state(CHANNEL) == TRACK
case.quiet_point(CHANNEL, [satellite], CN0)
case.write_channel(CHANNEL, CONFIG, config_value(spacing=12, tp=1, records=1, loop=1,
                                                 carrier_aided=1), expect_error=False)

# the samples stop behind epoch e and the mode change comes before they resume
epoch = case.next_epoch(CHANNEL)
case.run_to(case.line_of(epoch) + 1 + LOOK_AHEAD, [satellite], CN0)
case.sync()
assert model.lane.since_epoch == 0
epoch_period = epoch // SAMPLES
epoch_position = epoch % SAMPLES
generation = model.generation
case.idle(JOB_LINES)
command(case, CHANNEL, MODE_CHANGE, outcome=True)
case.idle(COMMAND_LINES)
case.run_periods(3, [satellite], CN0)
case.quiet_point(CHANNEL, [satellite], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.sync()

# the period after e began after the mode change, so its dump gives the first record
periods = {}
for record in case.expected_records(CORRELATION, CHANNEL):
    words = record[2]
    periods.setdefault(words[1] >> 8 & 0xF, []).append((words[0] >> 16, words[0] & 0xFFFF))
assert periods[generation][-1] == (epoch_period, epoch_position)
assert [period for period, _ in periods[generation + 1][:3]] == [
    epoch_period + 1, epoch_period + 2, epoch_period + 3]

status = [record[2][0] for record in case.expected_records(STATUS, CHANNEL)]
new = [word for word in status if word >> 4 & 0xF == generation + 1]
assert new[0] & 0xFF == TRACK | (generation + 1) << 4
assert [word >> 16 for word in new[1:3]] == [epoch_period + 1, epoch_period + 2]
case.finish()

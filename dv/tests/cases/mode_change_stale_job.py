from common import (CHANNEL_STATUS, CN0_CONFIG, CODE_COEF1, CONFIG, MODE_CHANGE, STATUS, TRACK,
                    Case, cn0_value, command, config_value, hand_off, loop_gains,
                    short_code_signal)

LENGTH = 300
SAMPLES = 4 * LENGTH
CN0 = 50.0
CHANNEL = 7
STATUS_MASK = 0x3FF7
# the command follows the epoch's line by more than a sample's way to its frame, and
# comes while that epoch's loop job is still running
COMMAND_LINES = 16

case = Case(seed=31)
satellite = short_code_signal(case, LENGTH, 290)
model = case.model.channels[CHANNEL]

config = config_value(spacing=8, tp=1, records=0, loop=1, carrier_aided=1, code_order2=1)
setup = loop_gains(SAMPLES, tp=1, pll_hz=50.0, dll_hz=5.0) + (
    (CODE_COEF1, 1 << 22),
    (CN0_CONFIG, cn0_value(2, 4, 0)),
)
hand_off(case, CHANNEL, satellite, SAMPLES + 500, config, status_interval=2,
         coefficients=setup)
case.run_periods(8, [satellite], CN0)
assert case.state(CHANNEL) == TRACK and model.cn0.estimate

# an epoch whose job starts a new pair of C/N0 terms and writes no periodic record
case.quiet_point(CHANNEL, [satellite], CN0)
case.write_channel(CHANNEL, CONFIG, config, expect_error=False)
case.sync()
while model.jobs or model.cn0.count:
    case.quiet_point(CHANNEL, [satellite], CN0)
    case.sync()
epoch = case.next_epoch(CHANNEL)
case.run_to(case.line_of(epoch) + COMMAND_LINES, [satellite], CN0)
case.sync()
assert model.jobs == 1 and model.cn0.count == 1
model.job_samples = model.lane.since_epoch
generation = model.generation
command(case, CHANNEL, MODE_CHANGE, outcome=True)
assert model.jobs == 0 and model.cn0.count == 0
case.run_periods(4, [satellite], CN0)
case.quiet_point(CHANNEL, [satellite], CN0)
case.read_channel(CHANNEL, CHANNEL_STATUS, mask=STATUS_MASK)
case.sync()

# the mode change record keeps the rates of the job before the discarded one, and the
# period under way is dropped, so the first pair of jobs ends two periods after it
status = [record[2] for record in case.expected_records(STATUS, CHANNEL)]
change = [k for k, words in enumerate(status) if words[0] >> 4 & 0xF == generation + 1][0]
assert status[change][0] & 0xFF == TRACK | (generation + 1) << 4
assert status[change][1:3] == status[change - 1][1:3]
assert status[change + 1][0] >> 16 == (status[change - 1][0] >> 16) + 4
case.finish()

from fractions import Fraction
from math import floor

import numpy as np

from dgnmodel import Dgn, regs
from dgnmodel import engine as eng
from dgnmodel.lane import CodeSetup
from dgnmodel.regs import (make_cn0_config, make_config, make_lock_config,
                           make_pullin_config, make_sync_config)
from dgnmodel.signal import SAMPLE_RATE, Signal, generate, global_writes, handoff

TWO32 = 1 << 32
DATA_STATES = (0x1FFF, 0x0A51)
PILOT_STATES = (0x1FFF, 0x1234)
PILOT_CODE = (0b0110, 4)
DONE = 1 << regs.IRQ_SEARCH_DONE
REFUSED = 1 << regs.IRQ_JOB_REFUSED
# the lane's wipe at phase 0 is (2, 1), 26.6 degrees, so a pilot at this phase is locked
LOCKED_PHASE = 0.074


def signed(value):
    value %= TWO32
    return value - TWO32 if value >= 1 << 31 else value


class Scene:
    """A channel that synchronizes to a strong signal, tracks it and locks, and loses lock
    when the carrier turns by a quarter cycle; its fallback is aided reacquisition."""

    def __init__(self, length=64, channel=2, doppler=3000.0, threshold=1_000_000,
                 config=eng.reacq_config(), seed=1, slow=False, code_phase=None, symbols=None):
        self.dgn = Dgn(slow=slow)
        self.code_phase = length / 2 if code_phase is None else code_phase
        self.symbols = symbols
        self.length = length
        self.samples = 4 * length
        self.channel = channel
        self.rng = np.random.default_rng(seed)
        self.time = 0
        self.turned = False
        self.dumps = []
        probe = self._signal(doppler, 0.0)
        for address, data in global_writes(probe):
            assert not self.dgn.write(address, data)
        arm_sample = handoff(probe, self.samples).arm_sample
        self.phase = LOCKED_PHASE - doppler * arm_sample / SAMPLE_RATE
        self.satellite = self._signal(doppler, self.phase)
        self.start = handoff(self.satellite, self.samples)
        assert not self.dgn.write(eng.REACQ_THRESHOLD, threshold)
        assert not self.dgn.write(eng.REACQ_CONFIG, config)
        for offset, value in ((regs.LOCK_CONFIG, make_lock_config(2048, hits=2, misses=1)),
                              (regs.PULLIN_CONFIG, make_pullin_config(1, 1, fallback=2)),
                              (regs.SYNC_CONFIG, make_sync_config(windows=1)),
                              (regs.STATUS_INTERVAL, 1)):
            assert not self.write(offset, value)

    def _signal(self, doppler, phase):
        return Signal(DATA_STATES, PILOT_STATES, length=self.length, short_cycle=self.length,
                      data_secondary=(0, 1), pilot_secondary=PILOT_CODE,
                      code_phase=self.code_phase, doppler=doppler, carrier_phase=phase,
                      symbols=self.symbols)

    def write(self, offset, value, channel=None):
        channel = self.channel if channel is None else channel
        return self.dgn.write(regs.channel_address(channel, offset), value)

    def read(self, offset, channel=None):
        channel = self.channel if channel is None else channel
        value, error = self.dgn.read(regs.channel_address(channel, offset))
        assert not error
        return value

    def run(self, periods):
        satellite = self.satellite
        if self.turned:
            satellite = self._signal(satellite.doppler, self.phase + 0.25)
        count = periods * self.samples
        i, q = generate(count, [satellite], start=self.time, amplitude=2.0, noise_sigma=1.5,
                        seed=int(self.rng.integers(1 << 31)))
        self.time += count
        self.dgn.samples(i, q)

    def hand_off(self, start_pullin=True):
        """Starts the channel on the signal at period 1, and spies on its full dumps."""
        self.run(1)
        for address, data in self.start.writes(self.channel):
            assert not self.dgn.write(address, data)
        # the chip's fraction is left out, so the replica lags the signal by it
        assert not self.write(regs.INIT_CODE_PHASE, 0)
        assert not self.write(regs.CONFIG, make_config(tp=1, loop=True, records=True,
                                                       start_pullin=start_pullin))
        assert not self.write(regs.COMMAND, regs.COMMAND_HANDOFF)
        channel = self.dgn.channels[self.channel]
        original = channel.epoch

        def spy(dump, code_nominal):
            if not dump.half:
                self.dumps.append((dump, channel.state))
            return original(dump, code_nominal)

        channel.epoch = spy

    def lock(self):
        """Runs to the end of the period in which the channel locks; returns that period."""
        channel = self.dgn.channels[self.channel]
        for _ in range(40):
            self.run(1)
            if channel.lock.locked:
                assert channel.state == regs.TRACK
                return self.time // self.samples - 1
        raise AssertionError("the channel never locked")

    def lose_lock(self):
        """Locks, then turns the carrier until the channel is in Reacquire."""
        self.hand_off()
        self.lock()
        assert self.dgn.channels[self.channel].pilot_synced
        self.run(1)
        self.turned = True
        self.run(2)
        assert self.dgn.channels[self.channel].state == regs.REACQUIRE

    def request_dump(self):
        """The first full-period dump used in Reacquire. The fallback drops the dumps of
        the period under way, which is the first to end in Reacquire."""
        return [d for d, state in self.dumps if state == regs.REACQUIRE][1]

    def records(self, record_type=None, source=None):
        return [r for r in self.dgn.records()
                if (record_type is None or r.type == record_type)
                and (source is None or r.source == source)]


def by(records, record_type, source):
    return [r for r in records if r.type == record_type and r.source == source]


def state_of(record):
    return record.words[0] & 7


def generation_of(record):
    return record.words[0] >> 4 & 0xF


def expected_request(dump, length, pilot_length, blocks):
    """Reference period, NH phase, offset and block walk of a dump, worked out afresh."""
    samples = 4 * length
    next_sample = dump.position + 1
    reference = dump.period + next_sample // samples
    next_sample %= samples
    offset = next_sample // 2
    count = min(blocks, -(-2 * length // 64))
    first = floor(Fraction(offset + 32 - 32 * count, 64))
    walk = list(range(first, first + count))
    return reference % TWO32, (dump.pilot_index + 1) % pilot_length, offset, walk


def expected_arm(offset, rate, last_period, reference, length):
    doppler = signed(floor(Fraction(rate * 2 * length * 37347542, 1 << 31)))
    arm_period = last_period + 8
    t = (arm_period - reference) % TWO32
    position = floor(offset + Fraction(1, 2) - Fraction(t * doppler, TWO32)) % (2 * length)
    return (arm_period & 0xFFFF) << 16 | 2 * position


# aided reacquisition

def test_fallback_reacquires_and_hands_off_into_pull_in():
    scene = Scene()
    scene.lose_lock()
    scene.run(24)
    dgn = scene.dgn
    records = dgn.records()
    status = by(records, regs.RECORD_STATUS, scene.channel)
    states = [(state_of(r), generation_of(r)) for r in status]
    # Armed and Track of the host's handoff, the lost lock, Reacquire, then the automatic
    # handoff through Armed into Pull-in
    lost = [state for state, _ in states].index(regs.REACQUIRE) - 1
    assert status[lost].words[0] & 0x1FF == 0x014 and status[lost - 2].words[0] & 0x100
    assert states[lost + 1:lost + 4] == [(5, 2), (1, 3), (2, 3)]
    reacquire, armed, pullin = status[lost + 1:lost + 4]
    assert reacquire.words[0] >> 16 == status[lost].words[0] >> 16
    assert reacquire.words[1:3] == status[lost].words[1:3]

    # the request of the first full dump in Reacquire
    dump = scene.request_dump()
    (run,) = dgn.engine.finished_runs
    job = run.job
    reference, nh_phase, offset, walk = expected_request(dump, scene.length, 4, 2)
    assert (job.reference, job.nh_phase, job.request.offset) == (reference, nh_phase, offset)
    assert [block for _, block in run.groups[0]] == walk
    carrier = signed(reacquire.words[1])
    assert carrier == scene.start.carrier_rate != 0
    assert job.rate(0) == 2 * carrier
    assert (job.terms, job.coherent, job.replays, job.mode) == (1, 10, 2, 1)

    # the peak record: SOURCE the channel, word 1 the generation, one group of K M captures
    (record,) = by(records, regs.RECORD_PEAKS, scene.channel)
    assert not by(records, regs.RECORD_PEAKS, eng.HOST_SOURCE)
    assert record.words[0] == 0x10 | 2
    assert record.words[1] == dump.period + 1
    assert record.words[3] == 10
    peak = record.words[4] & 0xFFFF
    assert record.words[4] >> 16 == 0 and abs(peak - offset) <= 1

    # the handoff's registers, read back
    last_period = record.words[1] + 10 - 1
    arm = expected_arm(peak, 2 * carrier, last_period, reference, scene.length)
    code_rate = 0x4000_0000 + floor(Fraction(carrier * 37347542, TWO32))
    assert scene.read(regs.INIT_CARRIER_RATE) == carrier % TWO32
    assert scene.read(regs.INIT_CODE_RATE) == code_rate
    assert scene.read(regs.INIT_CODE_PHASE) == 0
    assert scene.read(regs.ARM_TIME) == arm
    assert scene.read(regs.INIT_DATA_STATES) == DATA_STATES[0] | DATA_STATES[1] << 16
    assert scene.read(regs.INIT_PILOT_STATES) == PILOT_STATES[0] | PILOT_STATES[1] << 16
    assert scene.read(regs.INIT_SECONDARY) == (scene.start.data_index
                                               | scene.start.pilot_index << 8)
    assert scene.read(regs.CONFIG) == make_config(tp=1, loop=True, records=True,
                                                  start_pullin=True)

    # Armed with the new start rates, then Pull-in from the arm sample
    assert armed.words[1:3] == [carrier % TWO32, code_rate]
    assert pullin.words[0] >> 16 == arm >> 16
    assert pullin.words[1:3] == armed.words[1:3]
    assert dgn.read(regs.IRQ_STATUS)[0] & DONE
    assert not dgn.read(regs.IRQ_STATUS)[0] & 1 << regs.IRQ_MISSED_ARM

    # nothing from the channel's loops while it coasts
    quiet = range((reacquire.words[0] >> 16) + 1, arm >> 16)
    assert not [r for r in by(records, regs.RECORD_CORRELATION, scene.channel)
                if r.words[0] >> 16 in quiet]
    coasting = [d for d, state in scene.dumps if state == regs.REACQUIRE]
    assert len(coasting) >= 10


def test_fast_path_matches_reference_through_reacquisition():
    lines = []
    for slow in (False, True):
        scene = Scene(slow=slow, config=eng.reacq_config(blocks=1, terms=2, coherent=4))
        scene.lose_lock()
        scene.run(16)
        lines.append([r.expect_line() for r in scene.dgn.records()])
    assert lines[0] == lines[1]
    states = {int(line.split()[3][7], 16) & 7 for line in lines[0] if line[0] == "4"}
    assert states == {1, 2, 3, 4, 5}


def test_first_capture_of_a_reacquisition_job_can_be_set():
    scene = Scene()
    scene.hand_off()
    first = scene.lock() + 8
    scene.dgn.reacquisition_start(scene.channel, first)
    scene.run(1)
    scene.turned = True
    scene.run(30)
    assert scene.request_dump().period < first - 1
    (record,) = scene.records(regs.RECORD_PEAKS, scene.channel)
    assert record.words[1] == first
    assert scene.read(regs.ARM_TIME) >> 16 == first + 10 - 1 + 8


def test_track_without_nh_sync_takes_fallback_2():
    scene = Scene()
    scene.hand_off(start_pullin=False)
    scene.lock()
    # handed off straight into Track, the pilot index is the host's INIT_SECONDARY
    assert not scene.read(regs.CHANNEL_STATUS) & 1 << 12
    scene.run(1)
    scene.turned = True
    scene.run(3)
    status = scene.records(regs.RECORD_STATUS, scene.channel)
    assert regs.PULLIN not in [state_of(r) for r in status]
    lost = [k for k, r in enumerate(status) if r.words[0] & 0x1FF == 0x014][-1]
    assert state_of(status[lost + 1]) == regs.REACQUIRE
    assert scene.dgn.engine.run is not None or scene.dgn.engine.requests


def test_failed_nh_sync_takes_fallback_0_for_2():
    # no data, so the data search fails its eight tries after the pilot is accepted
    scene = Scene(symbols=[0])
    assert not scene.write(regs.SYNC_THRESHOLD, 1_000_000)
    assert not scene.write(regs.PULLIN_CONFIG, make_pullin_config(1, 1, fallback=2, tries=8))
    scene.hand_off()
    synced = False
    for _ in range(30):
        scene.run(1)
        channel = scene.dgn.channels[scene.channel]
        if channel.state == regs.NH_SYNC:
            synced = synced or bool(scene.read(regs.CHANNEL_STATUS) & 1 << 12)
        elif synced:
            break
    assert synced
    states = [state_of(r) for r in scene.records(regs.RECORD_STATUS, scene.channel)]
    changes = [s for k, s in enumerate(states) if k == 0 or s != states[k - 1]]
    assert changes == [regs.ARMED, regs.PULLIN, regs.NH_SYNC, regs.PULLIN]
    assert regs.REACQUIRE not in states and regs.TRACK not in states
    assert not scene.dgn.engine.requests and scene.dgn.engine.run is None


def test_job_takes_the_lfsr_states_at_the_request():
    scene = Scene(threshold=0xFFFF_FFFF)
    scene.hand_off()
    scene.lock()
    # staged while the channel tracks, so the request takes them
    assert not scene.write(regs.INIT_DATA_STATES, 0x0777_1FFF)
    scene.run(1)
    scene.turned = True
    scene.run(3)
    assert scene.dgn.engine.run is not None
    assert not scene.write(regs.INIT_PILOT_STATES, 0x0555_1FFF)
    scene.run(14)
    (run,) = scene.dgn.engine.finished_runs
    assert run.job.data_states == (0x1FFF, 0x0777)
    assert run.job.pilot_states == PILOT_STATES


def test_window_across_the_code_end_keeps_the_nh_index():
    # the lane's epochs fall on the last sample of a period, so o = 0 in period P + 1, and
    # the signal leads the replica by one half chip, at pair 2L - 1 of the capture before
    scene = Scene(code_phase=0.5)
    scene.lose_lock()
    scene.run(24)
    dump = scene.request_dump()
    assert dump.position == 4 * scene.length - 1
    (run,) = scene.dgn.engine.finished_runs
    assert (run.job.reference, run.job.request.offset) == (dump.period + 1, 0)
    assert run.groups == [[(0, -1), (0, 0)]]
    (record,) = scene.records(regs.RECORD_PEAKS, scene.channel)
    assert record.words[4] == 2 * scene.length - 1
    # the cell before pair 0, wiped with the NH chip of the period before, is the best, and
    # its two neighbours, the cell at 0 among them, come next
    assert {record.words[6], record.words[8]} == {0, 2 * scene.length - 2}
    assert min(record.words[7], record.words[9]) > 4 * record.words[11]
    assert scene.read(regs.ARM_TIME) & 0xFFFF == 2 * (2 * scene.length - 1)


def test_coherent_sums_and_walk_of_a_longer_job():
    config = eng.reacq_config(blocks=3, terms=2, coherent=3, scale=1)
    scene = Scene(length=100, config=config, threshold=200_000)
    scene.lose_lock()
    scene.run(12)
    dump = scene.request_dump()
    (run,) = scene.dgn.engine.finished_runs
    reference, nh_phase, offset, walk = expected_request(dump, 100, 4, 3)
    # 200 half chips in four blocks, the walk centred on the offset
    assert [block for _, block in run.groups[0]] == walk
    assert (run.job.reference, run.job.nh_phase) == (reference, nh_phase)
    (record,) = scene.records(regs.RECORD_PEAKS, scene.channel)
    assert record.words[3] == 6 and record.words[0] & 0x10
    assert (run.job.terms, run.job.coherent, run.job.scale) == (2, 3, 1)


def test_undetected_job_stops_the_channel():
    scene = Scene(threshold=0xFFFF_FFFF)
    scene.lose_lock()
    scene.run(14)
    records = scene.records()
    (record,) = by(records, regs.RECORD_PEAKS, scene.channel)
    assert record.words[0] == 2 and record.words[4:] == [0] * 8
    status = by(records, regs.RECORD_STATUS, scene.channel)
    assert [(state_of(r), generation_of(r)) for r in status[-2:]] == [(5, 2), (0, 3)]
    idle = status[-1]
    assert idle.masks[0] == 0xFFFF and idle.words[1:3] == status[-2].words[1:3]
    assert scene.read(regs.CHANNEL_STATUS) & 0xFF == 0x30
    assert scene.read(regs.ARM_TIME) == scene.start.arm_time
    assert scene.dgn.read(regs.IRQ_STATUS)[0] & DONE


def test_short_code_takes_one_block():
    # at L = 16 there is one block, so c = 5 gives R = 1, which fits the period budget
    scene = Scene(length=16, config=eng.reacq_config(blocks=5))
    scene.lose_lock()
    scene.run(30)
    (run,) = scene.dgn.engine.finished_runs
    assert run.groups == [[(0, 0)]] and run.job.replays == 1
    records = scene.records()
    (record,) = by(records, regs.RECORD_PEAKS, scene.channel)
    assert record.words[0] == 0x12 and record.words[4] & 0xFFFF < 32
    assert not scene.dgn.read(regs.IRQ_STATUS)[0] & REFUSED
    status = by(records, regs.RECORD_STATUS, scene.channel)
    states = [(state_of(r), generation_of(r)) for r in status]
    assert states[states.index((5, 2)):][:3] == [(5, 2), (1, 3), (2, 3)]


# generations

def test_stop_in_reacquire_drops_the_running_job():
    scene = Scene()
    scene.lose_lock()
    scene.run(1)
    assert scene.dgn.engine.run is not None
    status, _ = scene.dgn.read(eng.JOB_STATUS)
    assert status == eng.STATUS_BUSY
    assert not scene.write(regs.COMMAND, regs.COMMAND_STOP)
    assert scene.dgn.engine.run is None
    scene.run(14)
    records = scene.records()
    assert not [r for r in records if r.type == regs.RECORD_PEAKS]
    assert not scene.dgn.read(regs.IRQ_STATUS)[0] & DONE
    status = by(records, regs.RECORD_STATUS, scene.channel)
    assert [(state_of(r), generation_of(r)) for r in status[-2:]] == [(5, 2), (0, 3)]
    assert scene.read(regs.ARM_TIME) == scene.start.arm_time


def test_mode_change_in_reacquire_drops_the_job():
    scene = Scene()
    scene.lose_lock()
    assert not scene.write(regs.COMMAND, regs.COMMAND_MODE)
    assert scene.dgn.engine.run is None
    scene.run(14)
    records = scene.records()
    assert not [r for r in records if r.type == regs.RECORD_PEAKS]
    status = by(records, regs.RECORD_STATUS, scene.channel)
    # CONFIG has START_PULLIN set, so the channel goes to Pull-in
    states = [(state_of(r), generation_of(r)) for r in status]
    assert states[states.index((5, 2)):][:2] == [(5, 2), (2, 3)]


def push_host_job(dgn, terms, reference=0):
    for address, data in eng.job_writes(block_count=2, replays=2, terms=terms, threshold=0,
                                        reference=reference, data_states=DATA_STATES,
                                        pilot_states=PILOT_STATES):
        assert not dgn.write(address, data)
    assert not dgn.write(eng.JOB_PUSH, 0)


def test_request_goes_ahead_of_queued_host_jobs_and_survives_a_cancel():
    scene = Scene()
    dgn = scene.dgn
    scene.hand_off()
    locked = scene.lock()
    # a host job captures the eight periods after the lock, and two more wait behind it
    for _ in range(3):
        push_host_job(dgn, 8)
    assert dgn.read(eng.JOB_STATUS)[0] == eng.STATUS_BUSY | 2
    scene.run(1)
    scene.turned = True
    scene.run(3)
    assert scene.dgn.channels[scene.channel].state == regs.REACQUIRE
    assert dgn.engine.requests
    scene.run(5)
    # the channel's job took the engine as the host job ended, and the queue holds two
    assert dgn.engine.run.job.source == scene.channel
    assert dgn.read(eng.JOB_STATUS)[0] == eng.STATUS_BUSY | 2
    assert not dgn.write(eng.JOB_CANCEL, 0)
    assert dgn.engine.run.job.source == scene.channel
    assert dgn.read(eng.JOB_STATUS)[0] == eng.STATUS_BUSY
    scene.run(24)
    records = dgn.records()
    host = by(records, regs.RECORD_PEAKS, eng.HOST_SOURCE)
    (channel,) = by(records, regs.RECORD_PEAKS, scene.channel)
    assert [(r.words[0] & 0xF, r.words[1]) for r in host] == [(0, locked + 1)]
    assert channel.words[1] == locked + 10
    states = [state_of(r) for r in by(records, regs.RECORD_STATUS, scene.channel)]
    assert states[states.index(regs.REACQUIRE):][:3] == [5, 1, 2]

    # job numbers count host pushes only
    push_host_job(dgn, 1)
    scene.run(3)
    (late,) = scene.records(regs.RECORD_PEAKS, eng.HOST_SOURCE)
    assert late.words[0] & 0xF == 3


def test_request_keeps_c_and_the_take_reads_k_m_scale_and_threshold():
    scene = Scene()
    dgn = scene.dgn
    scene.hand_off()
    scene.lock()
    push_host_job(dgn, 8)
    scene.run(1)
    scene.turned = True
    scene.run(3)
    assert dgn.engine.requests and dgn.engine.run.job.request is None
    # written while the request waits behind the host job
    assert not dgn.write(eng.REACQ_CONFIG, eng.reacq_config(blocks=1, terms=3, coherent=5,
                                                            scale=2))
    assert not dgn.write(eng.REACQ_THRESHOLD, 12345)
    scene.run(5)
    job = dgn.engine.run.job
    assert job.source == scene.channel
    # c = 2 at the request and B = 128 / 64 = 2 at L = 64
    assert (job.replays, job.block_count) == (2, 2)
    assert (job.terms, job.coherent, job.scale, job.threshold) == (3, 5, 2, 12345)


def test_rotation_starts_at_channel_0_after_a_core_reset():
    dgn = Dgn()
    code = CodeSetup(0, 0, 1023, 1023, 0, 1, 0, 20)

    def served(channels):
        engine = dgn.engine
        # a busy engine holds the requests until they are taken one by one
        engine.run = object()
        for channel in channels:
            engine.request(waiting_request(channel), 7, code)
        order = []
        while engine.requests:
            engine.run = None
            engine._start_next(10, code, [])
            order.append(engine.run.job.source)
        engine.run = None
        return order

    assert served([15, 1]) == [1, 15]
    assert served([14]) == [14]
    assert served([15, 1]) == [15, 1]
    assert served([14]) == [14]
    dgn.core_reset()
    assert served([15, 1]) == [1, 15]


def test_stop_drops_a_request_that_waits():
    scene = Scene()
    dgn = scene.dgn
    scene.hand_off()
    scene.lock()
    push_host_job(dgn, 10)
    scene.run(1)
    scene.turned = True
    scene.run(3)
    assert dgn.engine.requests
    assert not scene.write(regs.COMMAND, regs.COMMAND_STOP)
    assert not dgn.engine.requests
    scene.run(10)
    records = dgn.records()
    assert not by(records, regs.RECORD_PEAKS, scene.channel)
    assert len(by(records, regs.RECORD_PEAKS, eng.HOST_SOURCE)) == 1
    assert dgn.engine.run is None


def waiting_request(channel, period=7):
    made = eng.Reacquisition(channel, 1, 100, period, 0, 20, 1023, 0, (1, 1), (1, 1), 0)
    return made


def test_channels_in_rotation_and_the_queue_head_after_one_channel_job():
    engine = eng.Engine()
    code = CodeSetup(0, 0, 1023, 1023, 0, 1, 0, 20)
    generations = [(0, 0)] * regs.CHANNELS

    def push():
        for address, data in eng.job_writes(block_count=1, replays=1, terms=50):
            assert not engine.write(address, data, code, generations)[0]
        assert not engine.write(eng.JOB_PUSH, 0, code, generations)[0]

    def next_job():
        engine.run = None
        engine._start_next(10, code, [])
        job = engine.run.job
        return job.number if job.request is None else "c%d" % job.source

    push()
    push()
    for channel in (9, 3):
        engine.request(waiting_request(channel), 7, code)
    # channel 3 follows channel 15 in rotation, and host job 1 waited at the head
    assert [next_job(), next_job(), next_job()] == ["c3", 1, "c9"]
    for channel in (3, 12):
        engine.request(waiting_request(channel), 8, code)
    push()
    push()
    # host job 2 waited at the head while channel 9's job ran
    assert [next_job(), next_job(), next_job(), next_job()] == [2, "c12", 3, "c3"]


def test_request_that_waits_past_a_16_bit_wrap_keeps_its_reference():
    engine = eng.Engine()
    code = CodeSetup(0, 0, 16, 16, 0, 1, 0b0110, 4)
    carrier = 419_838
    # the dump is the last sample of its period, so Q is the next period
    request = eng.Reacquisition(3, 1, 63, 0x1_FFFF, 2, 4, 16, carrier, (1, 1), (1, 1), 0)
    assert (request.reference, request.offset, request.nh_phase) == (0x2_0000, 0, 3)
    engine.run = "host job"
    engine.request(request, 0x1_FFFF, code)
    assert engine.requests

    # taken 70,000 periods later, past a wrap of the low 16 bits
    taken = 0x2_0000 + 70_000
    engine.run = None
    engine._start_next(taken, code, [])
    run = engine.run
    assert run.job.source == 3 and run.job.reference == 0x2_0000
    assert run.first_period == taken + 1
    t = run.first_period - 0x2_0000
    doppler = signed(floor(Fraction(2 * carrier * 2 * 16 * 37347542, 1 << 31)))
    start = floor(Fraction(1, 2) - Fraction(t * doppler, TWO32))
    first = eng.Request(None, t, 16, 0, 3, 4, rate=2 * carrier)
    assert first.start == start < -6
    assert first.nh_index == (3 + t - floor(Fraction(start, 32))) % 4

    # the handoff projects the peak from Q, not from a reference 65,536 periods later
    run.peaks = [(1000, 0, 5)]
    run.last_group_first_period = run.first_period
    last = run.first_period + run.group_periods - 1
    handoff_made = run.outcome()
    assert handoff_made.arm_time == expected_arm(5, 2 * carrier, last, 0x2_0000, 16)
    assert handoff_made.arm_time != expected_arm(5, 2 * carrier, last, 0x3_0000, 16)


# automatic handoff of a host job

def host_scene(auto=True, threshold=1_000_000, stops=0):
    scene = Scene(channel=5, doppler=30000.0)
    dgn = scene.dgn
    scene.run(2)
    # a period lasts 6.26 us, so bins 62 kHz apart are told apart; the signal is in bin 1
    for address, data in eng.job_writes(first_bin=-32000, bin_count=3, bin_step=62000,
                                        block_count=2, replays=6, terms=3, threshold=threshold,
                                        reference=2, data_states=DATA_STATES,
                                        pilot_states=PILOT_STATES, auto_handoff=auto,
                                        channel=5):
        assert not dgn.write(address, data)
    assert not scene.write(regs.INIT_SECONDARY, 0x0203)
    assert not dgn.write(eng.JOB_PUSH, 0)
    for _ in range(stops):
        assert not scene.write(regs.COMMAND, regs.COMMAND_STOP)
    scene.run(12)
    return scene, scene.records()


def test_host_job_hands_its_channel_off_from_the_best_peak():
    scene, records = host_scene()
    (record,) = by(records, regs.RECORD_PEAKS, eng.HOST_SOURCE)
    assert record.words[0] == 0x10 and record.words[1] == 2 and record.words[3] == 3
    best_bin = record.words[4] >> 16
    offset = record.words[4] & 0xFFFF
    assert best_bin == 1
    rate = signed(floor(Fraction((-32000 + 62000 * best_bin) * 53740, 256)))
    carrier = floor(Fraction(rate, 2))
    arm = expected_arm(offset, rate, record.words[1] + 3 - 1, 2, scene.length)
    assert scene.read(regs.INIT_CARRIER_RATE) == carrier % TWO32
    assert scene.read(regs.INIT_CODE_RATE) == (0x4000_0000
                                               + floor(Fraction(carrier * 37347542, TWO32)))
    assert scene.read(regs.INIT_CODE_PHASE) == 0
    assert scene.read(regs.ARM_TIME) == arm
    assert scene.read(regs.INIT_SECONDARY) == 0x0203
    assert scene.read(regs.CONFIG) == regs.CONFIG_RESET
    status = by(records, regs.RECORD_STATUS, 5)
    assert [(state_of(r), generation_of(r)) for r in status[:2]] == [(1, 1), (2, 1)]
    assert status[1].words[0] >> 16 == arm >> 16


def test_host_handoff_is_dropped_after_any_generation_advance():
    # sixteen stops bring the 4-bit generation back to its value at the push
    for stops, status in ((1, 0x10), (16, 0)):
        scene, records = host_scene(stops=stops)
        assert len(by(records, regs.RECORD_PEAKS, eng.HOST_SOURCE)) == 1
        assert not by(records, regs.RECORD_STATUS, 5)
        assert scene.read(regs.ARM_TIME) == 0 and scene.read(regs.INIT_CARRIER_RATE) == 0
        assert scene.read(regs.CHANNEL_STATUS) == status


def test_host_job_without_detection_or_auto_handoff_hands_nothing_off():
    for auto, threshold in ((True, 0xFFFF_FFFF), (False, 1_000_000)):
        scene, records = host_scene(auto=auto, threshold=threshold)
        (record,) = by(records, regs.RECORD_PEAKS, eng.HOST_SOURCE)
        assert bool(record.words[0] & 0x10) == (threshold != 0xFFFF_FFFF)
        assert not by(records, regs.RECORD_STATUS, 5)
        assert scene.read(regs.CHANNEL_STATUS) == 0


def test_late_handoff_misses_its_arm_and_a_stale_one_is_dropped():
    scene = Scene(channel=7)
    dgn = scene.dgn
    scene.run(12)
    # armed in period 8, which has passed
    past = eng.Handoff(7, 0, 0, 10, 0, 0, scene.length, DATA_STATES, PILOT_STATES, 0)
    stale = eng.Handoff(7, 0, 0, 10, 20, 0, scene.length, DATA_STATES, PILOT_STATES, 16)
    dgn.engine.actions += [past, stale]
    dgn._engine_actions()
    status = by(dgn.records(), regs.RECORD_STATUS, 7)
    assert [r.words[0] & 0x2FF for r in status] == [0x11, 0x210]
    assert dgn.read(regs.IRQ_STATUS)[0] & 1 << regs.IRQ_MISSED_ARM
    assert scene.read(regs.ARM_TIME) == 8 << 16 | 20


# coasting on the aiding

def test_reacquire_coasts_on_the_aiding_and_takes_a_commit():
    scene = Scene(threshold=0xFFFF_FFFF, config=eng.reacq_config(coherent=40))
    dgn = scene.dgn
    assert not scene.write(regs.CARRIER_AIDING, 1000)
    assert not scene.write(regs.CODE_AIDING, -700 & regs.MASK32)
    assert not scene.write(regs.AIDING_COMMIT, 0)
    scene.lose_lock()
    channel = dgn.channels[scene.channel]
    reacquire = [r for r in scene.records(regs.RECORD_STATUS, scene.channel)][-1]
    assert state_of(reacquire) == regs.REACQUIRE
    scene.run(2)
    lane = channel.lane
    w1d = channel.loop.w1d

    # code only on zero sums: the carrier is the aiding, the code loop holds w1d
    aid = (1000 * 37347542) >> 32 if channel.config.carrier_aided else 0
    assert lane.carrier_rate == 1000
    assert lane.code_rate == 0x4000_0000 - 700 + aid + w1d
    assert [r.words[1:3] for r in by(dgn.records(), regs.RECORD_STATUS, scene.channel)] == []

    # a commit applies from the next coast job, which the following epoch takes
    assert not scene.write(regs.CARRIER_AIDING, -2500 & regs.MASK32)
    assert not scene.write(regs.CODE_AIDING, 300)
    assert not scene.write(regs.AIDING_COMMIT, 0)
    assert lane.carrier_rate == 1000
    scene.run(2)
    aid = (-2500 * 37347542) >> 32 if channel.config.carrier_aided else 0
    assert (signed(lane.carrier_rate), lane.code_rate) == (-2500, 0x4000_0000 + 300 + aid + w1d)
    assert channel.loop.w1d == w1d
    # the job keeps the rate of the Reacquire record, doubled by the request arithmetic
    assert dgn.engine.run.job.request.rate == 2 * signed(reacquire.words[1])


def test_rate_write_in_reacquire_holds_until_the_next_coast_job():
    scene = Scene(threshold=0xFFFF_FFFF, config=eng.reacq_config(coherent=40))
    dgn = scene.dgn
    scene.lose_lock()
    scene.run(1)
    channel = dgn.channels[scene.channel]
    coast = (channel.lane.pending_carrier, channel.lane.pending_code)
    assert not scene.write(regs.RATE_CARRIER, 77)
    assert not scene.write(regs.RATE_CODE, 0x4000_1000)
    assert (channel.lane.pending_carrier, channel.lane.pending_code) == (77, 0x4000_1000)
    # the period's epoch takes the write, and its dump's coast job writes the aiding again
    scene.run(1)
    assert (channel.lane.carrier_rate, channel.lane.code_rate) == (77, 0x4000_1000)
    assert (channel.lane.pending_carrier, channel.lane.pending_code) == coast


def test_coast_jobs_leave_the_estimate_until_the_new_run_closes_one():
    scene = Scene(threshold=0xFFFF_FFFF, config=eng.reacq_config(coherent=40))
    dgn = scene.dgn
    intervals = 4
    assert not scene.write(regs.CN0_CONFIG, make_cn0_config(intervals, 4, 0))
    scene.hand_off()
    scene.lock()
    channel = dgn.channels[scene.channel]
    for _ in range(2 * intervals):
        if channel.cn0.estimate:
            break
        scene.run(1)
    scene.run(1)
    scene.turned = True
    scene.run(2)
    assert channel.state == regs.REACQUIRE
    kept = channel.cn0.estimate
    assert kept
    reacquire = scene.records(regs.RECORD_STATUS, scene.channel)[-1]
    assert state_of(reacquire) == regs.REACQUIRE and reacquire.words[3] == kept

    # three estimates' worth of coast jobs add nothing and write no record
    scene.turned = False
    for _ in range(3 * intervals + 1):
        scene.run(1)
        assert (channel.cn0.estimate, channel.cn0.s2, channel.cn0.s4,
                channel.cn0.count) == (kept, 0, 0, 0)
        assert not channel.lock.locked and not channel.lock.hits and not channel.lock.misses
    assert channel.coast_jobs >= 3 * intervals
    assert not scene.records(regs.RECORD_STATUS, scene.channel)

    # a mode change to Track keeps the estimate until its own N TRACK jobs close one
    assert not scene.write(regs.CONFIG, make_config(tp=1, loop=True, records=True))
    assert not scene.write(regs.COMMAND, regs.COMMAND_MODE)
    counts = []
    shown = []
    for _ in range(intervals + 1):
        scene.run(1)
        counts.append(channel.cn0.count)
        shown.append([r.words[3] for r in scene.records(regs.RECORD_STATUS, scene.channel)])
    assert channel.state == regs.TRACK and channel.cn0.estimate != kept
    # the period under way at the change is dropped, then one TRACK job a period
    assert counts == [0, 1, 2, 3, 0]
    assert shown[0] == [kept] and all(shown)
    assert set(sum(shown[:-1], [])) == {kept}
    assert set(shown[-1]) == {channel.cn0.estimate}


def test_a_taken_request_slot_leaves_the_request_to_a_later_dump():
    # two channels on one signal, the second dumping a quarter period after the first
    scene = Scene(threshold=0xFFFF_FFFF, config=eng.reacq_config(coherent=3))
    dgn = scene.dgn
    other = 6
    for offset in (regs.LOCK_CONFIG, regs.PULLIN_CONFIG, regs.SYNC_CONFIG,
                   regs.STATUS_INTERVAL):
        assert not scene.write(offset, scene.read(offset), channel=other)
    push_host_job(dgn, 40)
    scene.hand_off()
    for address, data in scene.start.writes(other):
        assert not dgn.write(address, data)
    assert not scene.write(regs.ARM_TIME, scene.read(regs.ARM_TIME) + scene.samples // 4,
                           channel=other)
    assert not scene.write(regs.INIT_CODE_PHASE, 0, channel=other)
    assert not scene.write(regs.CONFIG, scene.read(regs.CONFIG), channel=other)
    assert not scene.write(regs.COMMAND, regs.COMMAND_HANDOFF, channel=other)
    scene.lock()
    scene.run(1)
    scene.turned = True
    scene.run(3)
    channels = [dgn.channels[c] for c in (scene.channel, other)]
    assert [c.state for c in channels] == [regs.REACQUIRE] * 2
    # the host job still runs, the first channel holds the slot, the second waits for it
    assert len(dgn.engine.requests) == 1
    assert [c.requested for c in channels] == [True, False]
    waiting = dgn.engine.requests[0]
    scene.run(60)
    records = dgn.records()
    peaks = [by(records, regs.RECORD_PEAKS, c) for c in (scene.channel, other)]
    assert [len(p) for p in peaks] == [1, 1]
    first, second = (runs[0] for runs in ([r for r in dgn.engine.finished_runs
                                           if r.job.request is not None
                                           and r.job.source == c]
                                          for c in (scene.channel, other)))
    assert first.job.request is waiting
    # the second request comes from the dump that found the slot free, after the first
    # channel's job was taken
    assert second.job.request.reference > first.job.request.reference + 10
    assert peaks[1][0].words[1] > peaks[0][0].words[1]

import pytest

from dgnmodel import ModelError, Stream, regs
from dgnmodel.regs import make_config

from scenario import lead_in, new_block, setup_code


class Recorder:
    """Stands in for a Dgn and keeps the calls a Stream makes."""

    def __init__(self):
        self.calls = []

    def sample(self, i, q, tic=False):
        self.calls.append(("sample", i, q, tic))

    def fe_reset(self):
        self.calls.append(("fe_reset",))

    def core_reset(self):
        self.calls.append(("core_reset",))

    def tic_samples(self):
        samples = [call for call in self.calls if call[0] == "sample"]
        return [k for k, call in enumerate(samples) if call[3]]


def run(lines, flushed=0):
    """lines: (valid, tic level, fe reset) per line; I counts the lines."""
    recorder = Recorder()
    stream = Stream(recorder, flushed)
    for number, (valid, tic, reset) in enumerate(lines):
        stream.feed(valid, number % 8, 0, tic, reset)
    stream.finish()
    return recorder


def pattern(count, valid=True, tics=(), resets=(), gaps=()):
    return [(valid and k not in gaps, k in tics, k in resets) for k in range(count)]


def test_tic_goes_to_the_sample_three_lines_after_the_rise():
    recorder = run(pattern(30, tics={10, 11}))
    assert recorder.tic_samples() == [13]


def test_tic_waits_for_the_next_valid_sample():
    recorder = run(pattern(30, tics={10}, gaps=set(range(11, 16))))
    assert recorder.tic_samples() == [11]
    assert recorder.calls[11][1] == 16 % 8


def test_tic_rise_needs_two_low_lines():
    with pytest.raises(ModelError):
        run(pattern(30, tics={10, 12}))
    assert run(pattern(30, tics={10, 13})).tic_samples() == [13, 16]


@pytest.mark.parametrize("first", [-1, 0, 1, 2])
def test_tic_meeting_a_front_end_reset_is_ignored(first):
    resets = set(range(20 + first, 20 + first + 8))
    recorder = run(pattern(50, tics={20}, resets=resets))
    assert recorder.tic_samples() == []
    assert recorder.calls.count(("fe_reset",)) == 1


def test_tic_clear_of_a_front_end_reset_is_kept():
    recorder = run(pattern(50, tics={20}, resets=set(range(11, 19))))
    assert recorder.tic_samples() == [20 - 8 + 3]


def test_tic_waiting_across_a_front_end_reset_is_undefined():
    with pytest.raises(ModelError):
        run(pattern(50, tics={20}, resets=set(range(23, 31))))


def test_front_end_reset_drops_its_samples_and_must_last_eight_lines():
    recorder = run(pattern(40, resets=set(range(10, 18))))
    kept = [call[1] for call in recorder.calls if call[0] == "sample"]
    assert kept == [k % 8 for k in range(40) if not 10 <= k < 18]
    assert recorder.calls[10] == ("fe_reset",)
    with pytest.raises(ModelError):
        run(pattern(40, resets=set(range(10, 17))))


def test_crossing_loses_the_samples_before_a_front_end_reset():
    recorder = run(pattern(40, resets=set(range(20, 28))), flushed=3)
    kept = [call[1] for call in recorder.calls if call[0] == "sample"]
    assert kept == [k % 8 for k in range(40) if not 17 <= k < 28]


def test_core_reset_drops_and_leaves_four_unsure_lines():
    recorder = Recorder()
    stream = Stream(recorder)
    for _ in range(5):
        stream.feed(True, 1, 1)
    stream.core_reset(lines=2)
    stream.feed(True, 2, 2)
    stream.feed(True, 2, 2)
    for _ in range(4):
        stream.feed(False)
    stream.feed(True, 3, 3)
    stream.finish()
    assert recorder.calls == [("sample", 1, 1, False)] * 5 + [("core_reset",),
                                                               ("sample", 3, 3, False)]
    with pytest.raises(ModelError):
        stream.core_reset()
        stream.feed(False)
        stream.feed(False)
        stream.feed(True, 4, 4)


def test_a_sample_on_the_fourth_line_after_a_core_reset_is_unsure():
    stream = Stream(Recorder())
    stream.core_reset()
    for _ in range(3):
        stream.feed(False)
    with pytest.raises(ModelError):
        stream.feed(True, 4, 4)


def test_stream_lines_drive_the_block_like_direct_calls():
    values = [((k * 5) % 16 - 8, (k * 3) % 16 - 8) for k in range(300)]
    text = "\n".join("%x%x%x" % (3 if k == 100 else 1, i & 0xF, q & 0xF)
                     for k, (i, q) in enumerate(values))
    direct = new_block()
    streamed = new_block()
    for dgn in (direct, streamed):
        setup_code(dgn, length=16, data_taps=0x0123_0456)
        dgn.write(regs.channel_address(0, regs.CONFIG), make_config(tp=2))
        dgn.write(regs.channel_address(0, regs.INIT_CODE_RATE), 0x4000_0000)
        dgn.write(regs.channel_address(0, regs.ARM_TIME), lead_in(dgn))
        dgn.write(regs.channel_address(0, regs.COMMAND), regs.COMMAND_HANDOFF)
    for k, (i, q) in enumerate(values):
        direct.sample(i, q, k == 103)
    stream = Stream(streamed)
    stream.lines(text)
    stream.finish()
    records = streamed.records()
    assert [r.type for r in records].count(regs.RECORD_OBSERVABLES) == 1
    assert records == direct.records()

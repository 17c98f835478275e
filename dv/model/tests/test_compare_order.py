# Order check of compare.py across locks

import functools

import pytest

from model import cases, compare, spec, stim

SIMPLE = {"menu_id": 0x5001, "jet_size": 1, "jet_seed_thr": 32, "jet_thr": 160, "eg_seed_thr": 48, "eg_thr": 96}
CTRL_RESYNC = ["0x0008", "0x1"]
ORIGIN = 500
SEQ_LSB = 72


def resync_case():
    """A new lock one crossing after the old lock's last, and a resync in a strobe cycle."""
    return {"seed": 9, "instance": 1, "orbit_length": 16, "crossings": 60, "menus": {"main": SIMPLE},
            "menu": "main", "traffic": [{"kind": "random", "mix": {"pileup_em": 0.5, "pileup_had": 0.5,
                                                                  "jets": 4, "egs": 2}}],
            "actions": [{"at": 20, "write": CTRL_RESYNC, "phase": 4},
                        {"at": 40, "write": CTRL_RESYNC, "phase": 9}]}


@functools.lru_cache(maxsize=None)
def generated():
    commands, prediction, _ = cases.generate(resync_case())
    return commands, prediction


def sent(prediction):
    """Frames as the testbench writes them when the design equals the model."""
    listed = sorted((c for c in prediction.crossings if not c.lost), key=lambda c: c.frame_time)
    frames = [stim.FrameLine(line.seq, list(line.beats), crossing.frame_time + ORIGIN)
              for line, crossing in zip(prediction.outputs.frames, listed)]
    return stim.Outputs(frames=frames)


def with_seq(frame, seq):
    beats = list(frame.beats)
    beats[0] = (beats[0] & ~(0xFF << SEQ_LSB)) | ((seq % 256) << SEQ_LSB)
    return stim.FrameLine(frame.seq, beats, frame.cycle)


def problems(actual):
    _, prediction = generated()
    report = compare.Report()
    compare.check_order(report, actual, prediction.crossings)
    print(f"order check: {len(report.problems)} problems: {report.problems[:3]}")
    return report.problems


def header_seq(frame):
    return compare.field(frame.beats[0], SEQ_LSB, 8)


def restarts(actual):
    """Indices of frames that open a lock right after the old lock's last frame."""
    return [index for index in range(1, len(actual.frames))
            if header_seq(actual.frames[index]) == 0 and not actual.frames[index - 1].dont_care
            and actual.frames[index].cycle - actual.frames[index - 1].cycle == spec.XING_CYCLES]


def inside_lock(actual):
    """A frame well inside the second lock, with defined frames on both sides."""
    first = restarts(actual)[0]
    return first + 5


def test_script_holds_both_relocks():
    commands, prediction = generated()
    unsequenced = [cmd for cmd in commands if cmd.kind == "X" and cmd.args[0] is None]
    epochs = {c.epoch for c in prediction.crossings}
    print(f"{len(epochs)} locks, {len(unsequenced)} strobes in no crossing")
    assert len(epochs) == 3 and len(unsequenced) == 1

    # A strobe in no crossing writes and reads back as '-'
    line = stim.format_command(unsequenced[0])
    assert line.split()[1] == stim.NO_SEQUENCE
    assert stim.parse_command(line).args[0] is None


def test_new_lock_after_the_last_crossing_passes():
    _, prediction = generated()
    actual = sent(prediction)
    print(f"{len(actual.frames)} frames, locks opening one crossing after the last: {restarts(actual)}")
    assert restarts(actual)
    assert problems(actual) == []


def test_lost_crossing_fails():
    _, prediction = generated()
    actual = sent(prediction)
    del actual.frames[inside_lock(actual)]
    found = problems(actual)
    assert any("crossing lost" in text for text in found)


def test_repeated_crossing_fails():
    _, prediction = generated()
    actual = sent(prediction)
    index = inside_lock(actual)
    actual.frames[index] = with_seq(actual.frames[index], header_seq(actual.frames[index - 1]))
    found = problems(actual)
    assert any("lost, repeated or reordered" in text for text in found)


def test_reordered_crossings_fail():
    _, prediction = generated()
    actual = sent(prediction)
    index = inside_lock(actual)
    first, second = header_seq(actual.frames[index]), header_seq(actual.frames[index + 1])
    actual.frames[index] = with_seq(actual.frames[index], second)
    actual.frames[index + 1] = with_seq(actual.frames[index + 1], first)
    found = problems(actual)
    assert any("lost, repeated or reordered" in text for text in found)


@pytest.mark.parametrize("shift", [3, spec.XING_CYCLES * 400])
def test_frame_of_an_unpredicted_lock_fails(shift):
    _, prediction = generated()
    actual = sent(prediction)
    index = inside_lock(actual)
    extra = with_seq(actual.frames[index], 0)
    extra.cycle += shift
    actual.frames.insert(index + 1 if shift < spec.XING_CYCLES else len(actual.frames), extra)
    found = problems(actual)
    assert any("belongs to no lock of the model" in text for text in found)


def test_lock_opening_at_another_sequence_fails():
    _, prediction = generated()
    actual = sent(prediction)
    for index in restarts(actual):
        actual.frames[index] = with_seq(actual.frames[index], 1)
    found = problems(actual)
    assert any("where the model's lock sends 0" in text for text in found)



def short_case():
    """A strobe step and a resync that make a lock 4 cycles after the last crossing start."""
    case = resync_case()
    case["actions"] = [{"at": 30, "step": 4}, {"at": 30, "write": CTRL_RESYNC, "phase": 7}]
    return case


@functools.lru_cache(maxsize=None)
def generated_short():
    commands, prediction, _ = cases.generate(short_case())
    return commands, prediction


def short_problems(actual):
    _, prediction = generated_short()
    report = compare.Report()
    compare.check_order(report, actual, prediction.crossings)
    print(f"order check: {len(report.problems)} problems: {report.problems[:3]}")
    return report.problems


def short_opening(actual):
    """Index of the first frame of the short lock, which carries sequence number 1."""
    _, prediction = generated_short()
    lost = next(c for c in prediction.crossings if c.short)
    first = next(c for c in prediction.crossings if c.epoch == lost.epoch and not c.lost)
    return next(index for index, frame in enumerate(actual.frames) if frame.cycle - ORIGIN == first.frame_time)


def test_short_lock_sends_from_sequence_one_and_passes():
    _, prediction = generated_short()
    actual = sent(prediction)
    index = short_opening(actual)
    print(f"{len(actual.frames)} frames, short lock opens at frame {index}")
    assert header_seq(actual.frames[index]) == 1 and header_seq(actual.frames[index - 1]) > 1
    assert actual.frames[index].cycle - actual.frames[index - 1].cycle == 14
    assert short_problems(actual) == []


@pytest.mark.parametrize("offset", [0, 4])
def test_crossing_lost_within_a_short_lock_fails(offset):
    _, prediction = generated_short()
    actual = sent(prediction)
    del actual.frames[short_opening(actual) + offset]
    found = short_problems(actual)
    assert any("crossing lost" in text for text in found)


def test_frame_of_the_lost_crossing_fails():
    _, prediction = generated_short()
    actual = sent(prediction)
    index = short_opening(actual)
    extra = with_seq(actual.frames[index], 0)
    extra.cycle -= spec.XING_CYCLES
    actual.frames.insert(index, extra)
    found = short_problems(actual)
    assert any("belongs to no lock of the model" in text for text in found)

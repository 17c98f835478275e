# Intent of the chip cases

import functools
from pathlib import Path

from model import cases, gen_chip, ring

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
INPUTS = 6
ALL_INPUTS = (1 << INPUTS) - 1


@functools.lru_cache(maxsize=None)
def plan(name):
    case = cases.load(CASES / f"{name}.json")
    sets = ring.generate({key: value for key, value in case.items() if key != "global"}, parallel=False)
    schedule, reads, expected, frame_delay, figures = gen_chip.plan(case, sets, name)
    frames = {index: beats for index, _, _, _, beats in expected}
    print(f"{name}: {len(frames)} global frames, {figures['skipped']} skipped")
    return case, sets, frames, figures


def field(beats, lsb, width):
    frame = sum(beat << (128 * number) for number, beat in enumerate(beats))
    return (frame >> lsb) & ((1 << width) - 1)


def absent(beats):
    return field(beats, 32, INPUTS)


def cut(beats):
    return field(beats, 40, INPUTS)


def menu_id(beats):
    return field(beats, 16, 16)


def first(beats):
    return field(beats, 13, 1)


def passed(beats, condition):
    return field(beats, 64 + condition, 1)


def accepted(beats, condition):
    return field(beats, 96 + condition, 1)


def test_basic_passes_and_fails_every_condition_it_enables():
    case, _, frames, _ = plan("chip_basic")
    conditions = case["global"]["menus"]["run"]["conditions"]
    after = [beats for index, beats in frames.items() if index >= 48]
    assert [index for index, beats in frames.items() if first(beats)] == [48]
    assert all(absent(beats) == 0 and cut(beats) == 0 for beats in frames.values())
    for number, condition in conditions.items():
        hits = sum(passed(beats, int(number)) for beats in after)
        print(f"condition {number} ({condition['kind']}): passes in {hits} of {len(after)} frames")
        if condition["kind"] == "anomaly":
            assert hits == 0
        else:
            assert 0 < hits < len(after)
        if condition["prescale"] == 0:
            assert not any(accepted(beats, int(number)) for beats in after)


def test_instance_reset_is_absent_until_its_run_menu_and_never_passes_met():
    case, sets, frames, _ = plan("chip_instance_reset")
    cut_at = [index for index, beats in frames.items() if cut(beats)]
    gone = [index for index, beats in frames.items() if absent(beats)]
    print(f"input 3 cut at {cut_at}, absent from {gone[0]} to {gone[-1]}")
    assert cut_at == [38] and cut(frames[38]) == 1 << 3
    assert gone == list(range(39, 128))
    assert all(absent(frames[index]) == 1 << 3 for index in gone)
    assert not any(passed(beats, 0) for beats in frames.values())

    # The reset instance is locked on menu ID 0 with saturated sums while the global stage waits
    _, prediction, _ = sets[3]
    waiting = [crossing for crossing in prediction.crossings
               if not crossing.lost and crossing.beats is not None and 64 * 10 <= crossing.start < 128 * 10]
    assert len(waiting) == 64
    for crossing in waiting:
        beat_zero, sums = crossing.beats[0], crossing.beats[6]
        assert (beat_zero >> 56) & 1 and (beat_zero >> 16) & 0xFFFF == 0 and (sums >> 31) & 1


def test_staggered_arm_leaves_the_late_inputs_absent_for_one_orbit():
    _, _, frames, figures = plan("chip_staggered_arm")
    gone = [index for index, beats in frames.items() if absent(beats)]
    assert gone == list(range(96, 128))
    assert all(absent(frames[index]) == 0b111000 for index in gone)
    assert figures["missed"] == [0, 0, 0, 32, 32, 32]
    assert [index for index, beats in frames.items() if first(beats)] == [32, 96]
    assert {menu_id(beats) for index, beats in frames.items() if 32 <= index < 96} == {831}
    assert {menu_id(beats) for index, beats in frames.items() if index >= 96} == {832}


def test_cut_inputs_cuts_every_other_input_once():
    _, _, frames, figures = plan("chip_cut_inputs")
    cuts = {}
    for index, beats in frames.items():
        for instance in range(INPUTS):
            if (cut(beats) >> instance) & 1:
                cuts.setdefault(instance, []).append(index)
    print(f"cuts by input: {cuts}")
    assert sorted(cuts) == [0, 1, 2, 4, 5]
    assert all(len(indices) == 1 for indices in cuts.values())
    assert all(absent(beats) != ALL_INPUTS for beats in frames.values())
    assert figures["skipped"] == 0


def test_random_raises_and_lowers_frame_delay_and_skips_one_crossing():
    case, _, frames, figures = plan("chip_random")
    gone = [index for index, beats in frames.items() if absent(beats)]
    print(f"absent at {gone}, {figures['skipped']} skipped, conditions passing {figures['passed']}")
    assert figures["skipped"] == 1 and 531 not in frames and 530 in frames and 532 in frames
    assert gone == list(range(521, 531))
    assert all(absent(frames[index]) == ALL_INPUTS for index in gone)
    assert [index for index, beats in frames.items() if first(beats)] == [384, 512]
    for number, condition in case["global"]["menus"]["first"]["conditions"].items():
        if condition.get("kind") == "anomaly":
            assert figures["passed"][int(number)] > 0


# Global slots of each list: first bit, slot width, count field and phi field within the slot
LISTS = {"jet": (128, 34, 48, 21), "eg": (536, 29, 52, 14), "tau": (768, 32, 56, 18), "lrj": (896, 34, 60, 17)}
# First instance beat of each list and of the sums
FIRST_BEAT = {"jet": 1, "eg": 4, "tau": 7, "lrj": 8, "sums": 6}


def inputs_listed(beats, kind):
    lsb, width, count_lsb, phi_lsb = LISTS[kind]
    count = field(beats, count_lsb, 3 if kind in ("tau", "lrj") else 4)
    return {field(beats, lsb + width * slot + phi_lsb, 7) // 16 for slot in range(count)}


def test_cut_beats_cuts_an_input_at_each_beat():
    case, sets, frames, figures = plan("chip_cut_beats")

    # Frame n starts in cycle 10 n + ALIGN_DELAY + FRAME_OFFSET, and the beat due in a reset's first
    # cycle is the last one sent
    offset = case["align_delay"] + 69
    resets = {}
    for instance, overrides in case["ring"]["instances"].items():
        for action in overrides["actions"]:
            start = 10 * action["at"] + action["reset"][1]
            crossing, beat = divmod(start - offset, 10)
            resets.setdefault(crossing, {})[int(instance)] = beat
    print(f"resets by crossing and input: {resets}")
    assert sorted(beat for row in resets.values() for beat in row.values()) == [0, 1, 1, 2, 3, 4, 5, 5, 6, 7, 8, 9]

    cut_at = {}
    for crossing, row in resets.items():
        beats = frames[crossing]
        expected = sum(1 << instance for instance, beat in row.items() if beat < 9)
        assert cut(beats) == expected, f"crossing {crossing}"
        assert absent(beats) & sum(1 << instance for instance in row) == 0
        for instance, beat in row.items():
            if beat < 9:
                cut_at.setdefault(beat + 1, []).append((crossing, instance))
    assert sorted(cut_at) == list(range(1, 10))
    assert sum(1 for beats in frames.values() if cut(beats)) == len(resets)

    # No later beat of a cut input adds to the lists or the ring ET
    for crossing, row in resets.items():
        beats = frames[crossing]
        for kind in LISTS:
            dropped = {instance for instance, beat in row.items() if beat + 1 <= FIRST_BEAT[kind]}
            assert not inputs_listed(beats, kind) & dropped, f"crossing {crossing} {kind}"
        ring_et = 0
        for instance, (_, prediction, _) in enumerate(sets):
            if absent(beats) >> instance & 1 or row.get(instance, 9) + 1 <= FIRST_BEAT["sums"]:
                continue
            sent = next(c for c in prediction.crossings if c.frame_time == 10 * crossing + offset)
            ring_et += sent.beats[6] & ((1 << 23) - 1)
        assert field(beats, 1032, 26) == ring_et, f"crossing {crossing}"

    # Each input is missed once per cut or absent frame, and the cut inputs come back
    assert figures["missed"] == [sum(1 for beats in frames.values() if (absent(beats) | cut(beats)) >> k & 1)
                                 for k in range(INPUTS)]
    assert all(absent(frames[index]) == 0 and cut(frames[index]) == 0 for index in range(96, 110))

# Taking of inputs

import random

from model import fixed
from model import global_stage as gs

BCID = 0x2A5
INST_MENU_ID = 0x1234


def good_input(index, rng):
    """An input frame with content in every beat, and the content each beat adds."""
    beats = [0] * 10
    flag = rng.random() < 0.5
    beats[0] = BCID | (index << 12) | (INST_MENU_ID << 16) | (1 << 56) | (int(flag) << 58)
    jets = sorted(rng.sample(range(1, 5000), 12), reverse=True)
    for slot, et in enumerate(jets):
        beats[1 + slot // 4] |= fixed.jet_slot(fixed.Jet(et=et, eta=slot, phi=slot, sat=False)) << (32 * (slot % 4))
    for slot, et in enumerate(sorted(rng.sample(range(1, 5000), 8), reverse=True)):
        eg = fixed.EGamma(et=et, eta=slot, phi=slot, iso=False, hoe=False, sat=False)
        beats[4 + slot // 4] |= fixed.eg_slot(eg) << (32 * (slot % 4))
    for slot, et in enumerate(sorted(rng.sample(range(1, 5000), 4), reverse=True)):
        beats[7] |= fixed.tau_slot(fixed.Tau(et=et, eta=slot, phi=slot, iso=False, sat=False)) << (32 * slot)
        beats[8] |= fixed.lrjet_slot(fixed.LargeJet(et=et, eta=slot, phi=slot, subjets=1, sat=False)) << (32 * slot)
    sums = {"et": rng.randrange(1 << 23), "ht": rng.randrange(1 << 30), "ex": rng.randrange(-(1 << 23), 1 << 23),
            "ey": rng.randrange(-(1 << 23), 1 << 23)}
    beats[6] = (sums["et"] | (sums["ht"] << 32) | ((sums["ex"] & 0x7FFFFFFF) << 64)
                | ((sums["ey"] & 0x7FFFFFFF) << 96))
    score = rng.randrange(1 << 16)
    beats[9] = score << 64
    content = {"flag": flag, "jets": jets, "eg": 8, "tau": 4, "lrj": 4, "sums": sums, "score": score}
    return beats, content


def expected_summary(contents, used_beats):
    """Counts, sums and anomaly summary from the beats each input uses, added up directly."""
    summary = {"jet": 0, "eg": 0, "tau": 0, "lrj": 0, "et": 0, "ht": 0, "ex": 0, "ey": 0, "score": 0,
               "flag": False}
    for content, used in zip(contents, used_beats):
        if used == 0:
            continue
        summary["flag"] |= content["flag"]
        summary["jet"] += sum(4 for beat in (1, 2, 3) if beat < used)
        summary["eg"] += sum(4 for beat in (4, 5) if beat < used)
        if used > 6:
            for name in ("et", "ht", "ex", "ey"):
                summary[name] += content["sums"][name]
        summary["tau"] += 4 if used > 7 else 0
        summary["lrj"] += 4 if used > 8 else 0
        summary["score"] = max(summary["score"], content["score"] if used > 9 else 0)
    for name, size in (("jet", 12), ("eg", 8), ("tau", 4), ("lrj", 4)):
        summary[name] = min(size, summary[name])
    return summary


def model_summary(result):
    return {"jet": result.counts["jet"], "eg": result.counts["eg"], "tau": result.counts["tau"],
            "lrj": result.counts["lrj"], "et": result.sum_et, "ht": result.sum_ht, "ex": result.sum_ex,
            "ey": result.sum_ey, "score": result.score, "flag": result.flag}


def frame_masks(beats):
    frame = sum(beat << (128 * number) for number, beat in enumerate(beats))
    return (frame >> 32) & 0x3F, (frame >> 40) & 0x3F


def break_header(beats, how):
    beats = list(beats)
    if how == "no frame":
        return None
    if how == "crossing ID":
        beats[0] ^= 1 << 3
    elif how == "not locked":
        beats[0] &= ~(1 << 56)
    elif how == "instance ID":
        beats[0] ^= 1 << 13
    elif how == "menu ID":
        beats[0] ^= 1 << 20
    return beats


FAILURES = ("no frame", "crossing ID", "not locked", "instance ID", "menu ID")


def run(frames, contents, used_beats):
    menu = gs.GlobalMenu(inst_menu_id=INST_MENU_ID)
    stage = gs.GlobalStage()
    stage.switch(menu)
    result = stage.crossing(frames, BCID, True)
    assert model_summary(result) == expected_summary(contents, used_beats)
    return stage, result


def test_all_taken():
    rng = random.Random(61)
    inputs = [good_input(index, rng) for index in range(6)]
    _, result = run([beats for beats, _ in inputs], [content for _, content in inputs], [10] * 6)
    assert frame_masks(result.beats) == (0, 0)
    print("taking: six good inputs are taken whole")


def test_each_failure_alone():
    rng = random.Random(62)
    for how in FAILURES:
        for index in range(6):
            inputs = [good_input(number, rng) for number in range(6)]
            frames = [beats for beats, _ in inputs]
            frames[index] = break_header(frames[index], how)
            used = [10] * 6
            used[index] = 0
            stage, result = run(frames, [content for _, content in inputs], used)
            assert frame_masks(result.beats) == (1 << index, 0), f"{how} on input {index}"
            assert stage.input_missed == [int(number == index) for number in range(6)]
    print("taking: each of the five header checks failing alone makes exactly its input absent")


def test_wrong_instance_in_every_position():
    # Give input 2 the frame of each other instance in turn
    rng = random.Random(63)
    for wrong in range(8):
        if wrong == 2:
            continue
        inputs = [good_input(number, rng) for number in range(6)]
        frames = [beats for beats, _ in inputs]
        frames[2] = list(frames[2])
        frames[2][0] = (frames[2][0] & ~(7 << 12)) | (wrong << 12)
        used = [10, 10, 0, 10, 10, 10]
        _, result = run(frames, [content for _, content in inputs], used)
        assert frame_masks(result.beats) == (1 << 2, 0)
    print("taking: input 2 refuses the instance IDs 0, 1 and 3 to 7")


def test_cut_at_each_beat():
    rng = random.Random(64)
    for cut in range(1, 10):
        for index in range(6):
            inputs = [good_input(number, rng) for number in range(6)]
            frames = [beats for beats, _ in inputs]
            frames[index] = frames[index][:cut]
            used = [10] * 6
            used[index] = cut
            stage, result = run(frames, [content for _, content in inputs], used)
            assert frame_masks(result.beats) == (0, 1 << index), f"cut at {cut} on input {index}"
            assert stage.input_missed[index] == 1

            # The used jets keep their place in the merge, the cut ones are gone
            sources = {obj.source for obj in result.lists["jet"]}
            assert not any(source[0] == index and 1 + source[1] // 4 >= cut for source in sources)
    print("taking: a cut at each of beats 1 to 9 removes exactly the later beats")


def test_absent_and_cut_together():
    rng = random.Random(65)
    for case in range(200):
        inputs = [good_input(number, rng) for number in range(6)]
        frames = []
        used = []
        absent = cut = 0
        for number, (beats, _) in enumerate(inputs):
            choice = rng.random()
            if choice < 0.25:
                frames.append(break_header(beats, rng.choice(FAILURES)))
                used.append(0)
                absent |= 1 << number
            elif choice < 0.5:
                length = rng.randrange(1, 10)
                frames.append(beats[:length])
                used.append(length)
                cut |= 1 << number
            else:
                frames.append(beats)
                used.append(10)
        stage, result = run(frames, [content for _, content in inputs], used)
        assert frame_masks(result.beats) == (absent, cut)
        assert stage.input_missed == [(absent | cut) >> number & 1 for number in range(6)]
    print("taking: 200 crossings with inputs absent and cut at random")


def test_menu_of_the_crossing_decides():
    # The switch crossing already takes inputs with the new INST_MENU_ID
    rng = random.Random(66)
    inputs = [good_input(number, rng) for number in range(6)]
    stage = gs.GlobalStage(gs.GlobalMenu(inst_menu_id=0x0001))
    assert frame_masks(stage.crossing([beats for beats, _ in inputs], BCID, True).beats) == (0x3F, 0)
    stage.switch(gs.GlobalMenu(inst_menu_id=INST_MENU_ID))
    assert frame_masks(stage.crossing([beats for beats, _ in inputs], BCID, True).beats) == (0, 0)
    print("taking: the new menu's INST_MENU_ID applies from the switch crossing")


def test_stimulus_builder():
    # The model's frame builder against frames built from the instance model's slots
    rng = random.Random(67)
    for case in range(100):
        index = rng.randrange(6)
        beats, content = good_input(index, rng)
        slots = {"jet": [], "eg": [], "tau": [], "lrj": []}
        for slot in range(12):
            word = (beats[1 + slot // 4] >> (32 * (slot % 4))) & 0xFFFFFFFF
            slots["jet"].append(gs.instance_slot("jet", et=word >> 1 & 0x1FFFFF, phi=slot, eta=slot))
        for slot in range(8):
            word = (beats[4 + slot // 4] >> (32 * (slot % 4))) & 0xFFFFFFFF
            slots["eg"].append(gs.instance_slot("eg", et=word >> 1 & 0x3FFF, phi=slot, eta=slot))
        for slot in range(4):
            word = (beats[7] >> (32 * slot)) & 0xFFFFFFFF
            slots["tau"].append(gs.instance_slot("tau", et=word >> 1 & 0x3FFFF, phi=slot, eta=slot))
            word = (beats[8] >> (32 * slot)) & 0xFFFFFFFF
            slots["lrj"].append(gs.instance_slot("lrj", et=word >> 1 & 0x1FFFF, phi=slot, eta=slot, subjets=1))
        built = gs.input_frame(index, BCID, INST_MENU_ID, slots=slots, sums=content["sums"], flag=content["flag"],
                               score=content["score"])
        assert built == beats, f"case {case}"
    print("taking: the model's input frame builder matches frames built from the instance slots")

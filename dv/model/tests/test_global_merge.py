# Global lists against a plain sort

import random

from model import fixed
from model import global_stage as gs

SIZES = {"jet": 12, "eg": 8, "tau": 4, "lrj": 4}
FIRST_BEAT = {"jet": 1, "eg": 4, "tau": 7, "lrj": 8}
ET_BITS = {"jet": 21, "eg": 14, "tau": 18, "lrj": 17}

# Global slot layout: first bit of the list, slot width and fields from bit 0
GLOBAL_LAYOUT = {
    "jet": (128, 34, (("et", 21), ("phi", 7), ("eta", 5), ("sat", 1))),
    "eg": (536, 29, (("et", 14), ("phi", 7), ("eta", 5), ("iso", 1), ("hoe", 1), ("sat", 1))),
    "tau": (768, 32, (("et", 18), ("phi", 7), ("eta", 5), ("iso", 1), ("sat", 1))),
    "lrj": (896, 34, (("et", 17), ("phi", 7), ("eta", 5), ("subjets", 4), ("sat", 1))),
}
COUNT_FIELDS = {"jet": (48, 4), "eg": (52, 4), "tau": (56, 3), "lrj": (60, 3)}


def make_object(kind, rng, et):
    eta, phi, sat = rng.randrange(32), rng.randrange(16), rng.random() < 0.1
    if kind == "jet":
        return fixed.Jet(et=et, eta=eta, phi=phi, sat=sat)
    if kind == "eg":
        return fixed.EGamma(et=et, eta=eta, phi=phi, iso=rng.random() < 0.5, hoe=rng.random() < 0.5, sat=sat)
    if kind == "tau":
        return fixed.Tau(et=et, eta=eta, phi=phi, iso=rng.random() < 0.5, sat=sat)
    return fixed.LargeJet(et=et, eta=eta, phi=phi, subjets=rng.randrange(1, 16), sat=sat)


SLOT_WORD = {"jet": fixed.jet_slot, "eg": fixed.eg_slot, "tau": fixed.tau_slot, "lrj": fixed.lrjet_slot}


def random_list(kind, rng, style):
    size = SIZES[kind]
    top = (1 << ET_BITS[kind]) - 1
    if style == "full":
        count = size
    elif style == "empty":
        count = 0
    else:
        count = rng.randrange(size + 1)
    if style == "ties" or rng.random() < 0.3:
        values = [rng.randrange(4) for _ in range(count)]
    elif rng.random() < 0.2:
        values = [rng.choice((0, top, top - 1)) for _ in range(count)]
    else:
        values = [rng.randrange(top + 1) for _ in range(count)]

    # Order as an instance sends: larger ET first, equal ET in the order drawn
    return [make_object(kind, rng, et) for et in sorted(values, reverse=True)]


def beats_of(index, bcid, lists):
    beats = [0] * 10
    beats[0] = bcid | (index << 12) | (1 << 56)
    for kind, objects in lists.items():
        for slot, obj in enumerate(objects):
            beats[FIRST_BEAT[kind] + slot // 4] |= SLOT_WORD[kind](obj) << (32 * (slot % 4))
    return beats


def expected_list(kind, inputs):
    """Every valid object of the used beats, sorted by ET, then input, then slot."""
    entries = []
    for index, (objects, cut) in enumerate(inputs):
        if objects is None:
            continue
        for slot, obj in enumerate(objects):
            if FIRST_BEAT[kind] + slot // 4 < cut:
                entries.append((-obj.et, index, slot, obj))
    entries.sort(key=lambda entry: entry[:3])
    return [(index, obj) for _, index, _, obj in entries[:SIZES[kind]]], len(entries)


def frame_int(beats):
    return sum(beat << (128 * number) for number, beat in enumerate(beats))


def read_slot(kind, frame, slot):
    first, width, fields = GLOBAL_LAYOUT[kind]
    word = (frame >> (first + width * slot)) & ((1 << width) - 1)
    values = {}
    lsb = 0
    for name, bits in fields:
        values[name] = (word >> lsb) & ((1 << bits) - 1)
        lsb += bits
    return word, values


def slot_expected(kind, index, obj):
    values = {"et": obj.et, "phi": 16 * index + obj.phi, "eta": obj.eta, "sat": int(obj.sat)}
    if kind in ("eg", "tau"):
        values["iso"] = int(obj.iso)
    if kind == "eg":
        values["hoe"] = int(obj.hoe)
    if kind == "lrj":
        values["subjets"] = obj.subjets
    return values


def run_case(rng, styles, absent_chance=0.0, cut_chance=0.0):
    bcid = rng.randrange(4096)
    inputs = {kind: [] for kind in SIZES}
    frames = []
    for index in range(6):
        lists = {kind: random_list(kind, rng, styles[index]) for kind in SIZES}
        beats = beats_of(index, bcid, lists)
        cut = 10
        if rng.random() < absent_chance:
            frames.append(None)
            for kind in SIZES:
                inputs[kind].append((None, 0))
            continue
        if rng.random() < cut_chance:
            cut = rng.randrange(1, 10)
        frames.append(beats[:cut])
        for kind in SIZES:
            inputs[kind].append((lists[kind], cut))

    result = gs.compute(frames, bcid, True, gs.GlobalMenu())
    gs.finish(result)
    frame = frame_int(result.beats)
    for kind in SIZES:
        expected, valid = expected_list(kind, inputs[kind])
        lsb, width = COUNT_FIELDS[kind]
        count = (frame >> lsb) & ((1 << width) - 1)
        assert count == min(SIZES[kind], valid), f"{kind} count {count}, expected {min(SIZES[kind], valid)}"
        for slot in range(SIZES[kind]):
            word, values = read_slot(kind, frame, slot)
            if slot < len(expected):
                index, obj = expected[slot]
                assert values == slot_expected(kind, index, obj), f"{kind} slot {slot}: {values}"
            else:
                assert word == 0, f"{kind} slot {slot} beyond the count is {word:#x}"
    return frame


def test_random_lists_with_ties():
    rng = random.Random(11)
    styles = ("random", "ties", "full", "empty")
    for case in range(1500):
        run_case(rng, [rng.choice(styles) for _ in range(6)], absent_chance=0.1, cut_chance=0.1)
    print("merge: 1500 random crossings match the plain sort")


def test_every_input_full():
    rng = random.Random(12)
    for case in range(200):
        run_case(rng, ["full"] * 6)
    print("merge: 200 crossings with full lists from every input match")


def test_all_ties_at_zero_et():
    # Fill every slot with ET 0, so the order falls to input and slot alone
    rng = random.Random(13)
    bcid = 7
    lists = {kind: [make_object(kind, rng, 0) for _ in range(size)] for kind, size in SIZES.items()}
    frames = [beats_of(index, bcid, lists) for index in range(6)]
    result = gs.compute(frames, bcid, True, gs.GlobalMenu())
    gs.finish(result)
    frame = frame_int(result.beats)
    for kind, size in SIZES.items():
        for slot in range(size):
            _, values = read_slot(kind, frame, slot)
            assert values == slot_expected(kind, 0, lists[kind][slot]), f"{kind} slot {slot}"
    print("merge: ET 0 objects of input 0 fill every list in slot order")


def test_zero_et_beats_empty_slot():
    # Place one ET 0 jet in input 5 and nothing elsewhere
    jet = fixed.Jet(et=0, eta=31, phi=15, sat=False)
    frames = [beats_of(index, 0, {"jet": [jet] if index == 5 else []}) for index in range(6)]
    result = gs.compute(frames, 0, True, gs.GlobalMenu())
    gs.finish(result)
    frame = frame_int(result.beats)
    assert (frame >> 48) & 0xF == 1
    _, values = read_slot("jet", frame, 0)
    assert values == {"et": 0, "phi": 95, "eta": 31, "sat": 0}
    print("merge: a lone ET 0 jet of input 5 is sent in slot 0 with global phi 95")


def test_rank_formula_on_small_lists():
    # Check the rank of each object by the formula, written out for two inputs
    rng = random.Random(14)
    for case in range(300):
        lists = [sorted((rng.randrange(3) for _ in range(rng.randrange(5))), reverse=True) for _ in range(2)]
        frames = [beats_of(index, 1, {"tau": [fixed.Tau(et=et, eta=0, phi=slot, iso=False, sat=False)
                                               for slot, et in enumerate(lists[index])]} if index < 2 else {})
                  for index in range(6)]
        result = gs.compute(frames, 1, True, gs.GlobalMenu())
        ranks = {}
        for index in range(2):
            other = lists[1 - index]
            for slot, et in enumerate(lists[index]):
                beaten_by = sum(1 for value in other if value > et or (value == et and 1 - index < index))
                ranks[(index, slot)] = slot + beaten_by
        for position, obj in enumerate(result.lists["tau"]):
            index, slot = obj.phi // 16, obj.phi % 16
            assert ranks[(index, slot)] == position, f"lists {lists}: tau {index}/{slot} at {position}"
    print("merge: 300 pairs of tau lists follow the rank formula")

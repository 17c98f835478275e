# Large-radius jet rule, second implementation

import numpy as np
import pytest

from model import accuracy, compare, events, fixed, float_model, spec, stim
from model.menu import Menu

SLOTS = spec.OUT_JETS
ET_FULL = (1 << spec.WSUM_BITS) - 1


# Rule written out with plain loops over the 12 jet slots
def loop_rule(slots, menu):
    """slots: 12 tuples (valid, et, eta, phi, sat). Return the four list slots as 32-bit words."""
    def near(i, j):
        deta2 = menu.lrj_deta2[abs(slots[i][2] - slots[j][2])]
        dphi2 = menu.dphi2[abs(slots[i][3] - slots[j][3])]
        return deta2 + dphi2 <= menu.lrj_cut

    subjet = []
    cand = []
    for valid, et, _, _, _ in slots:
        subjet.append(bool(valid) and et >= menu.lrj_subjet_thr)
        cand.append(subjet[-1] and et >= menu.lrj_seed_thr)

    seed = []
    for j in range(SLOTS):
        is_seed = cand[j]
        for i in range(j):
            if seed[i] and near(i, j):
                is_seed = False
        seed.append(is_seed)

    owner = [None] * SLOTS
    for j in range(SLOTS):
        if not subjet[j]:
            continue
        for i in range(SLOTS):
            if seed[i] and (i == j or near(i, j)):
                owner[j] = i
                break

    found = []
    for s in range(SLOTS):
        if not seed[s]:
            continue
        total = 0
        count = 0
        saturated = False
        for j in range(SLOTS):
            if owner[j] == s:
                total += slots[j][1]
                count += 1
                saturated = saturated or bool(slots[j][4])
        if total >= menu.lrj_thr:
            found.append(((total << 4) | (11 - s), s, total, count, saturated))
    found.sort(reverse=True)

    words = []
    for _, s, total, count, saturated in found[:4]:
        rounded = (total + 2) >> 2
        et = min((1 << 17) - 1, rounded)
        saturated = saturated or rounded > (1 << 17) - 1
        words.append(1 | (et << 1) | (slots[s][3] << 18) | (slots[s][2] << 22) | (count << 27)
                     | (int(saturated) << 31))
    return words + [0] * (4 - len(words))


def loop_beat8(words, count):
    beat = 0
    for lane in range(4):
        if lane < count:
            beat |= words[lane] << (32 * lane)
    return beat


# Vectorised model on the same slots
def model_beat8(jets, menu):
    result = fixed.Result(jets_sent=list(jets), sums=fixed.Sums())
    fixed.large_radius(result, menu)
    return result, fixed.frame_beats(result, 0, 0, 0, 0, False, False, 0)[8]


def slots_of(jets, rng=None):
    """Pad the jets to 12 slots; an invalid slot carries random fields, which must be ignored."""
    slots = [(1, jet.et, jet.eta, jet.phi, int(jet.sat)) for jet in jets]
    while len(slots) < SLOTS:
        if rng is None:
            slots.append((0, 0, 0, 0, 0))
        else:
            slots.append((0, int(rng.integers(0, ET_FULL + 1)), int(rng.integers(32)), int(rng.integers(16)),
                          int(rng.integers(2))))
    return slots


def table(rng, entries):
    shape = int(rng.integers(4))
    if shape == 0:
        return [0] * entries
    if shape == 1:
        return [int(v) for v in rng.integers(0, 256, entries)]
    scale = int(rng.integers(1, 9))
    return [min(255, scale * d * d) for d in range(entries)]


def random_menu(rng):
    et_scale = int(rng.choice([64, 4096, ET_FULL + 1]))
    return Menu(lrj_subjet_thr=int(rng.integers(0, et_scale)) if rng.integers(3) else 0,
                lrj_seed_thr=int(rng.integers(0, et_scale)) if rng.integers(3) else 0,
                lrj_thr=min(ET_FULL, int(rng.integers(0, 4 * et_scale))) if rng.integers(3) else 0,
                lrj_cut=int(rng.integers(0, 512)),
                lrj_deta2=table(rng, spec.LRJ_DETA_ENTRIES), dphi2=table(rng, spec.CORE_COLS),
                lrj_count=int(rng.integers(0, spec.OUT_LRJETS + 1)))


def random_jets(rng):
    count = int(rng.integers(0, SLOTS + 1))
    grid_eta = int(rng.choice([2, 4, 32]))
    grid_phi = int(rng.choice([2, 4, 16]))
    high = int(rng.choice([64, 4096, ET_FULL + 1]))
    jets = []
    for _ in range(count):
        # Equal ETs from a few values, so that sums tie
        et = int(rng.integers(0, high)) if rng.integers(2) else int(rng.choice([high // 2, high // 4, high - 1]))
        jets.append(fixed.Jet(et=et, eta=int(rng.integers(grid_eta)), phi=int(rng.integers(grid_phi)),
                              sat=bool(rng.integers(8) == 0)))
    if rng.integers(2):
        jets.sort(key=lambda jet: jet.et, reverse=True)
    return jets


def test_random_lists_match_the_loop_rule():
    rng = np.random.default_rng(31)
    trials = 4000
    seen = {"empty": 0, "suppressed": 0, "multi-member": 0, "clipped": 0, "tie": 0, "count cut": 0}
    for trial in range(trials):
        menu = random_menu(rng)
        jets = random_jets(rng)
        slots = slots_of(jets, rng)
        words = loop_rule(slots, menu)
        result, beat = model_beat8(jets, menu)
        model_words = [fixed.lrjet_slot(lrjet) for lrjet in result.lrjets_sorted]
        model_words += [0] * (4 - len(model_words))
        assert model_words == words, (trial, jets, vars(menu))
        assert beat == loop_beat8(words, menu.lrj_count), trial

        seeds = fixed.lrjet_members(jets, menu)[0] if jets else []
        cands = [j for j, jet in enumerate(jets)
                 if jet.et >= menu.lrj_subjet_thr and jet.et >= menu.lrj_seed_thr]
        totals = [lrjet.total for lrjet in result.lrjets_all]
        seen["empty"] += not jets
        seen["suppressed"] += any(not seeds[j] for j in cands)
        seen["multi-member"] += any(lrjet.subjets > 1 for lrjet in result.lrjets_all)
        seen["clipped"] += any(fixed.lrjet_slot_et(total)[1] for total in totals)
        seen["tie"] += len(set(totals)) < len(totals)
        seen["count cut"] += len(result.lrjets_sorted) > menu.lrj_count
    print(f"{trials} random jet lists agree with the loop rule: "
          + ", ".join(f"{name} {count}" for name, count in seen.items()))
    assert all(count >= 50 for count in seen.values()), seen


def test_whole_crossings_match_the_loop_rule():
    rng = np.random.default_rng(32)
    checked = 0
    for trial in range(100):
        menu = random_menu(rng)
        menu.lrj_subjet_thr = int(rng.integers(0, 640))
        menu.lrj_seed_thr = int(rng.integers(0, 1600))
        menu.lrj_thr = int(rng.integers(0, 3200))
        menu.jet_size = int(rng.integers(4))
        menu.jet_count = int(rng.integers(0, spec.OUT_JETS + 1))
        menu.olr_enable = int(rng.integers(2))
        menu.olr_cut = int(rng.integers(0, 40))
        deta = [[min(255, 2 * (a - b) ** 2) for b in range(spec.NUM_ROWS)] for a in range(spec.NUM_ROWS)]
        instance = int(rng.integers(spec.NUM_INSTANCES))
        ring = events.random_ring(rng, {"pileup_em": 0.5, "pileup_had": 0.5, "jets": 60, "egs": 12,
                                        "jet_gev": [5, 80]})
        em, had = ring.instance(instance)
        result = fixed.run(em, had, menu, instance, 0, deta)
        assert len(result.jets_sent) <= menu.jet_count
        beats = fixed.frame_beats(result, 0, instance, 0, 0, False, False, 0)
        assert beats[8] == loop_beat8(loop_rule(slots_of(result.jets_sent), menu), menu.lrj_count), trial
        assert beats[9] == 0
        checked += len(result.lrjets_sent)
    print(f"100 crossings agree with the loop rule, {checked} large-radius jets sent")
    assert checked >= 60


# Worked examples, slot words built by hand from the field positions
def hand_slot(et, phi, eta, subjets, sat=0):
    return 1 | (et << 1) | (phi << 18) | (eta << 22) | (subjets << 27) | (sat << 31)


def both(jets, menu):
    """Run both implementations and return the list slots, which must agree."""
    words = loop_rule(slots_of(jets), menu)
    _, beat = model_beat8(jets, menu)
    assert beat == loop_beat8(words, menu.lrj_count)
    return words


PAIR = [fixed.Jet(et=800, eta=10, phi=4, sat=False), fixed.Jet(et=400, eta=12, phi=5, sat=False)]
PAIR_TABLES = {"lrj_deta2": [0, 1, 8] + [255] * 29, "dphi2": [0, 2] + [255] * 14}


def test_pair_on_the_cut_merges():
    # dR2 = 8 + 2 = 10, SUM = 1200, ET = 1202 >> 2 = 300
    words = both(PAIR, Menu(lrj_cut=10, **PAIR_TABLES))
    assert words == [0x12900259, 0, 0, 0]
    assert words[0] == hand_slot(300, 4, 10, 2)


def test_pair_one_count_beyond_the_cut_splits():
    # ET = 802 >> 2 = 200 and 402 >> 2 = 100
    words = both(PAIR, Menu(lrj_cut=9, **PAIR_TABLES))
    assert words == [hand_slot(200, 4, 10, 1), hand_slot(100, 5, 12, 1), 0, 0]
    assert words[1] == 0x0B1400C9


def test_chain_suppresses_the_middle_and_seeds_the_far_end():
    # A-B and B-C are within R (dR2 = 4), A-C is not (16). B is suppressed by A and joins it,
    # and C has no seed above it within R, so it seeds
    jets = [fixed.Jet(et=640, eta=0, phi=0, sat=False), fixed.Jet(et=320, eta=2, phi=0, sat=True),
            fixed.Jet(et=480, eta=4, phi=0, sat=False)]
    menu = Menu(lrj_cut=4, lrj_deta2=[min(255, d * d) for d in range(32)])
    words = both(jets, menu)
    assert words == [hand_slot(240, 0, 0, 2, 1), hand_slot(120, 0, 4, 1), 0, 0]
    # C above the seed threshold, B below it: B is a subjet only and still joins A
    menu.lrj_seed_thr = 400
    assert both(jets, menu) == words
    # B below the subjet threshold joins nothing
    menu.lrj_subjet_thr = 321
    assert both(jets, menu) == [hand_slot(160, 0, 0, 1), hand_slot(120, 0, 4, 1), 0, 0]


def test_subjet_joins_the_lowest_seed_index():
    # Jet 2 lies within R of seeds 0 and 1, which are not within R of each other
    jets = [fixed.Jet(et=100, eta=0, phi=0, sat=False), fixed.Jet(et=90, eta=4, phi=0, sat=False),
            fixed.Jet(et=80, eta=2, phi=0, sat=False)]
    menu = Menu(lrj_cut=4, lrj_deta2=[min(255, d * d) for d in range(32)], lrj_seed_thr=85)
    assert both(jets, menu) == [hand_slot(45, 0, 0, 2), hand_slot(23, 0, 4, 1), 0, 0]


@pytest.mark.parametrize("total, et", [(1000, 250), (1001, 250), (1002, 251), (1003, 251)])
def test_rounding_is_half_up(total, et):
    words = both([fixed.Jet(et=total - 500, eta=3, phi=2, sat=False), fixed.Jet(et=500, eta=3, phi=3, sat=False)],
                 Menu())
    assert words == [hand_slot(et, 2, 3, 2), 0, 0, 0]


@pytest.mark.parametrize("total, et, sat", [(524285, 131071, 0), (524286, 131071, 1), (12 * ET_FULL, 131071, 1)])
def test_clip_sets_the_saturated_bit(total, et, sat):
    jets = [fixed.Jet(et=total // 12 + (total % 12 if j == 0 else 0), eta=j, phi=j, sat=False) for j in range(12)]
    assert sum(jet.et for jet in jets) == total
    words = both(jets, Menu())
    assert words == [hand_slot(et, 0, 0, 12, sat), 0, 0, 0]


def test_equal_sums_keep_the_lower_seed_first_and_the_count_cuts_the_beat():
    jets = [fixed.Jet(et=200, eta=e, phi=0, sat=False) for e in (1, 9, 17, 25)] \
        + [fixed.Jet(et=300, eta=30, phi=15, sat=False)]
    menu = Menu(lrj_cut=10, lrj_deta2=[min(255, 4 * d * d) for d in range(32)], lrj_count=2)
    words = both(jets, menu)
    assert words == [hand_slot(75, 15, 30, 1), hand_slot(50, 0, 1, 1), hand_slot(50, 0, 9, 1),
                     hand_slot(50, 0, 17, 1)]
    _, beat = model_beat8(jets, menu)
    assert beat == words[0] | (words[1] << 32)


def test_lrj_threshold_is_inclusive_and_compares_the_sum():
    jets = [fixed.Jet(et=300, eta=5, phi=5, sat=False), fixed.Jet(et=200, eta=5, phi=6, sat=False)]
    assert both(jets, Menu(lrj_thr=500)) == [hand_slot(125, 5, 5, 2), 0, 0, 0]
    assert both(jets, Menu(lrj_thr=501)) == [0, 0, 0, 0]


def test_empty_list_gives_an_empty_beat():
    assert both([], Menu()) == [0, 0, 0, 0]
    _, beat = model_beat8([], Menu())
    assert beat == 0


# Invariants of compare.py on the model's own frames and on broken ones
def frame_of(jets, menu):
    result, _ = model_beat8(jets, menu)
    return fixed.frame_beats(result, 0, 0, 0, 0, False, False, 0)


def test_invariants_pass_on_model_frames():
    rng = np.random.default_rng(33)
    for trial in range(500):
        menu = random_menu(rng)
        # Keep distinct positions, like the jets of a crossing
        jets = []
        for jet in random_jets(rng):
            if (jet.eta, jet.phi) not in {(other.eta, other.phi) for other in jets}:
                jets.append(jet)
        beats = frame_of(jets, menu)
        assert compare.lrjet_problems(jets, compare.decode_lrjets(beats), menu) == [], trial


def replace_lane(beats, lane, word):
    beats = list(beats)
    beats[8] = (beats[8] & ~(0xFFFFFFFF << (32 * lane))) | (word << (32 * lane))
    return beats


@pytest.mark.parametrize("fault, word, message", [
    ("swap", None, "above"),
    ("subjets", hand_slot(120, 0, 4, 2), "counts 2 subjets"),
    ("suppressed seed", hand_slot(80, 0, 2, 1), "within R of the seed"),
    ("below seed ET", hand_slot(119, 0, 4, 1), "below its seed jet"),
    ("no jet", hand_slot(120, 0, 5, 1), "no sent jet"),
])
def test_invariants_catch_broken_frames(fault, word, message):
    jets = [fixed.Jet(et=640, eta=0, phi=0, sat=False), fixed.Jet(et=320, eta=2, phi=0, sat=False),
            fixed.Jet(et=480, eta=4, phi=0, sat=False)]
    menu = Menu(lrj_cut=4, lrj_deta2=[min(255, d * d) for d in range(32)])
    beats = frame_of(jets, menu)
    assert compare.lrjet_problems(jets, compare.decode_lrjets(beats), menu) == []
    if fault == "swap":
        broken = replace_lane(replace_lane(beats, 0, (beats[8] >> 32) & 0xFFFFFFFF), 1, beats[8] & 0xFFFFFFFF)
    else:
        broken = replace_lane(beats, 1, word)
    problems = compare.lrjet_problems(jets, compare.decode_lrjets(broken), menu)
    print(f"{fault}: {problems}")
    assert any(message in problem for problem in problems)


def test_invariants_catch_a_jet_counted_twice_and_a_lane_beyond_the_count():
    jets = [fixed.Jet(et=640, eta=0, phi=0, sat=False), fixed.Jet(et=480, eta=4, phi=0, sat=False)]
    menu = Menu(lrj_cut=4, lrj_deta2=[min(255, d * d) for d in range(32)])
    beats = frame_of(jets, menu)
    assert beats[8] == hand_slot(160, 0, 0, 1) | (hand_slot(120, 0, 4, 1) << 32)
    assert compare.lrjet_problems(jets, compare.decode_lrjets(beats), menu) == []
    twice = replace_lane(beats, 0, hand_slot(280, 0, 0, 2))
    problems = compare.lrjet_problems(jets, compare.decode_lrjets(twice), menu)
    assert any("counts 2 subjets" in problem for problem in problems)
    assert any("count 3 subjets among 2 sent subjets" in problem for problem in problems)

    menu.lrj_count = 1
    beats = frame_of(jets, menu)
    assert compare.lrjet_problems(jets, compare.decode_lrjets(beats), menu) == []
    extra = replace_lane(beats, 1, hand_slot(120, 0, 4, 1))
    problems = compare.lrjet_problems(jets, compare.decode_lrjets(extra), menu)
    assert any("OBJ_COUNTS.lrjets 1" in problem for problem in problems)


def test_mismatch_report_names_the_large_radius_slot():
    expected = hand_slot(240, 0, 0, 2, 1) | (hand_slot(120, 0, 4, 1) << 32)
    actual = hand_slot(240, 0, 0, 2, 1) | (hand_slot(121, 0, 4, 1) << 32)
    text = compare.describe_beat(8, expected, actual)
    assert text == ("large-radius jet 1 (et 120 eta 4 phi 0 subjets 1 sat 0) != "
                    "(et 121 eta 4 phi 0 subjets 1 sat 0)")

    # The event carries beat 8 in words 17 and 18
    want, got = stim.Outputs(), stim.Outputs()
    want.events = [[0] * 17 + [expected & (2 ** 64 - 1), expected >> 64, 0, 0]]
    got.events = [[0] * 17 + [actual & (2 ** 64 - 1), actual >> 64, 0, 0]]
    report = compare.Report()
    compare.compare_events(report, want, got)
    assert report.problems == [f"event 0 word 17: expected {expected:016x} actual {actual:016x} (beat 8: {text})"]


# Float against fixed point
def jet_bound(result, menu, row):
    """Bound of |fixed - float| jet ET at a centre of row, in 1/32 GeV: each tower part is rounded
    by at most half an LSB, and the pileup by its densities' errors and its own rounding."""
    size = menu.window
    half = (size - 1) // 2
    rows = min(spec.NUM_ROWS - 1, row + half) - max(0, row - half) + 1
    bound = float(size * rows)
    if menu.pu_enable:
        core_et = result.et[:, fixed.CORE]
        core_below = result.below[:, fixed.CORE]
        for other in range(max(0, row - half), min(spec.NUM_ROWS, row + half + 1)):
            count = int(core_below[other].sum())
            if count:
                total = int(np.where(core_below[other], core_et[other], 0).sum())
                recip_error = abs(spec.RECIP[count] / 2 ** 20 - 1 / count)
                bound += size * (1 + total * recip_error + 2 ** -9)
        bound += 0.5
    return bound


@pytest.mark.parametrize("size_code", range(4))
def test_lrjet_float_within_the_members_bounds(size_code):
    rng = np.random.default_rng(950 + size_code)
    checked = 0
    largest = 0.0
    use = 0.0
    for crossing in range(40):
        menu = accuracy.lrjet_menu(rng, size_code)
        menu.pu_enable = int(crossing % 4 != 0)
        instance = int(rng.integers(spec.NUM_INSTANCES))
        ring = events.random_ring(rng, accuracy.LRJET_MIX[size_code])
        em, had = ring.instance(instance)
        result = fixed.run(em, had, menu, instance)
        values = float_model.jet_et(em, had, menu)
        exact = float_model.lrjet_et(result.jets_sent, result.lrjets_all, values)
        for lrjet, value in zip(result.lrjets_all, exact):
            bound = sum(jet_bound(result, menu, result.jets_sent[j].eta) for j in lrjet.members) / 32
            assert abs(lrjet.total / 32 - value) <= bound + 1e-9, (crossing, lrjet)
            if not fixed.lrjet_slot_et(lrjet.total)[1]:
                assert abs(lrjet.et / 8 - value) <= bound + 1 / 16 + 1e-9, (crossing, lrjet)
            largest = max(largest, abs(lrjet.total / 32 - value))
            use = max(use, abs(lrjet.total / 32 - value) / bound)
            checked += 1
    print(f"N = {spec.window_size(size_code)}: {checked} large-radius jets, largest sum difference "
          f"{largest:.4f} GeV ({100 * use:.0f} % of its bound)")
    assert checked >= 150

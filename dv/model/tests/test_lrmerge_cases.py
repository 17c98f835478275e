# Intent of the jet merging cases

import functools
from pathlib import Path
from types import SimpleNamespace

import pytest

from model import cases, ring, spec, system
from model.menu import Menu

import test_lrmerge_rule as loops

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
LRJ_CASES = sorted(path.stem for path in CASES.glob("lrj_*.json"))
ABSENT_LOW_BIT, ABSENT_HIGH_BIT = 96, 97
KNOWN = {"lrm_ring_boundaries", "lrm_abc", "lrm_dropped_whole", "lrm_unassigned", "lrm_tie", "lrm_phi_7_8",
         "lrm_reach", "lrm_clips", "lrm_saturated_ring", "lrm_neighbour_reset", "lrm_align_mismatch",
         "lrm_staggered_switch", "lrm_latency_skew", "lrm_random", "lrm_short_lock", "lrm_reset_beats",
         "lrm_reset_one_cycle"}
MIN_CROSSINGS = 8
REG_LOW_ABSENT, REG_HIGH_ABSENT = 0x005C, 0x0060


@functools.lru_cache(maxsize=None)
def generate(name):
    case = cases.load(CASES / f"{name}.json")
    commands, prediction, builder = cases.generate(case)
    print(f"{name}: {len(prediction.crossings)} crossings played")
    return case, prediction, builder


def framed(prediction):
    return [c for c in prediction.crossings if c.beats is not None and c.result is not None]


# Local rule alone with merging off
@pytest.mark.parametrize("name", LRJ_CASES)
def test_lrj_case_with_merging_off_matches_the_local_rule(name):
    case, prediction, _ = generate(name)
    instance = case["instance"]
    checked = 0
    filled = 0
    for crossing in framed(prediction):
        menu = crossing.menu
        assert not loops.merging(menu), f"{name} crossing {crossing.index} merges"
        jet_lists = [[] for _ in range(loops.INSTANCES)]
        menus = [Menu() for _ in range(loops.INSTANCES)]
        jet_lists[instance] = list(crossing.result.jets_sent)
        menus[instance] = menu
        pieces, _ = loops.ring_rule(jet_lists, menus)
        expected = loops.beat8(loops.slots(pieces[instance], menu), menu.lrj_count)
        assert crossing.beats[8] == expected, f"{name} crossing {crossing.index}"
        assert (crossing.beats[9] >> ABSENT_LOW_BIT) & 3 == 0, f"{name} crossing {crossing.index}"
        checked += 1
        filled += expected != 0
    print(f"{name}: beat 8 of {checked} crossings equals the local rule, {filled} of them filled")
    assert checked >= 8 and filled >= 1


# Ring cases
@functools.lru_cache(maxsize=None)
def play_ring(name):
    case = cases.load(CASES / f"{name}.json")
    outcome = ring.generate(case)
    print(f"{name}: {len(outcome[0][1].crossings)} crossings played by each of six instances")
    return case, outcome


def crossings(name, instance, keep=lambda crossing: True):
    case, outcome = play_ring(name)
    _, prediction, _ = outcome[instance]
    return [c for c in framed(prediction) if c.index < case["crossings"] and keep(c)]


def merging_in(name, instance, first=0, last=1 << 30):
    chosen = crossings(name, instance, lambda c: c.menu.lrj_merge and first <= c.index < last)
    print(f"{name}: instance {instance} merges in {len(chosen)} crossings from {first}")
    assert len(chosen) >= MIN_CROSSINGS
    return chosen


def local_in(name, instance, first=0):
    chosen = crossings(name, instance, lambda c: c.menu.lrj_cut and not c.menu.lrj_merge and c.index >= first)
    print(f"{name}: instance {instance} has merging off in {len(chosen)} crossings")
    assert len(chosen) >= MIN_CROSSINGS
    return chosen


def lanes(beat):
    """Filled large-radius slots as (ET, phi, eta, subjets, saturated), in lane order."""
    found = []
    for lane in range(4):
        slot = (beat >> (32 * lane)) & 0xFFFFFFFF
        if slot & 1:
            found.append(((slot >> 1) & 0x1FFFF, (slot >> 18) & 0xF, (slot >> 22) & 0x1F, (slot >> 27) & 0xF,
                          slot >> 31))
    return found


def et(*raw):
    """Large-radius ET at 1/8 GeV of towers given as EM + HAD raw counts, at unit gain."""
    return (16 * sum(raw) + 2) >> 2


def absent_bits(crossing):
    return ((crossing.beats[9] >> ABSENT_LOW_BIT) & 1, (crossing.beats[9] >> ABSENT_HIGH_BIT) & 1)


def expect(name, instance, wanted, chosen):
    for crossing in chosen:
        assert sorted(lanes(crossing.beats[8])) == sorted(wanted), f"{name} instance {instance} crossing {crossing.index}"
    print(f"{name}: instance {instance} reports {sorted(wanted)} in {len(chosen)} crossings")


def slot_of(word, rank):
    return (word >> (32 + 32 * rank)) & 0xFFFFFFFF


def rank_at(crossing, eta, phi):
    found = [r for r, jet in enumerate(crossing.result.jets_sent) if (jet.eta, jet.phi) == (eta, phi)]
    assert len(found) == 1, f"no sent jet at eta {eta} phi {phi}"
    return found[0]


def reads(name, instance, address):
    _, outcome = play_ring(name)
    commands, _, _ = outcome[instance]
    return [cmd.args[1] for cmd in commands if cmd.kind == "R" and cmd.args[0] == address]


def test_every_lrm_case_is_checked_and_generated_as_a_ring():
    files = {path.stem for path in CASES.glob("lrm_*.json")}
    print(f"merging cases: {sorted(files)}")
    assert files == KNOWN
    for name in sorted(files):
        assert "ring" in cases.load(CASES / f"{name}.json"), name

    # List every case on the single-instance testbench and on the ring testbench
    def listed(*lists):
        lines = [line for path in lists for line in (ROOT / "dv" / "tb" / path).read_text().splitlines()]
        return {line.split()[0] for line in lines if line.strip() and not line.startswith("#")}
    assert KNOWN <= listed("tests.txt")
    assert {f"{name}_ring" for name in KNOWN} <= listed("tests_ring.txt", "tests_ring_long.txt")


def test_ring_boundaries_each_reported_once():
    for k in range(6):
        eta = 2 + 5 * k
        for first, last, larger in ((0, 32, 0), (32, 1 << 30, 1)):
            owner = k if (k % 2 == 0) != bool(larger) else (k + 1) % 6
            other = (k + 1) % 6 if owner == k else k
            phi = 13 if owner == k else 2
            for crossing in merging_in("lrm_ring_boundaries", owner, first, last):
                assert (et(200, 120), phi, eta, 2, 0) in lanes(crossing.beats[8]), (k, crossing.index)
                assert crossing.absent == (False, False) and absent_bits(crossing) == (0, 0)
            for crossing in merging_in("lrm_ring_boundaries", other, first, last):
                assert all(lane[2] != eta for lane in lanes(crossing.beats[8])), (k, crossing.index)
    # The wrap: instance 0 holds the larger piece first, instance 5 after the swap
    assert (et(200, 120), 2, 27, 2, 0) in lanes(merging_in("lrm_ring_boundaries", 0, 0, 32)[0].beats[8])
    assert (et(200, 120), 13, 27, 2, 0) in lanes(merging_in("lrm_ring_boundaries", 5, 32)[0].beats[8])


def test_abc_reports_270_gev_with_three_subjets():
    expect("lrm_abc", 2, [(2160, 14, 10, 3, 0)], merging_in("lrm_abc", 2, 0, 32))
    expect("lrm_abc", 3, [], merging_in("lrm_abc", 3, 0, 32))
    expect("lrm_abc", 2, [(800, 14, 10, 1, 0)], local_in("lrm_abc", 2))
    expect("lrm_abc", 3, [(1360, 2, 10, 2, 0)], local_in("lrm_abc", 3))
    # B goes out on the low port of instance 3 as a local seed of SUM 5440 with 2 subjets, and instance 2 takes it
    for crossing in merging_in("lrm_abc", 3, 0, 32):
        rank = rank_at(crossing, 10, 2)
        assert slot_of(crossing.words[spec.SIDE_LOW][1], rank) == 1 | (5440 << 2) | (2 << 27)
        assert slot_of(crossing.words[spec.SIDE_HIGH][1], rank) == 0
    for crossing in merging_in("lrm_abc", 2, 0, 32):
        assert slot_of(crossing.inputs[spec.SIDE_HIGH][1], 0) == 1 | (5440 << 2) | (2 << 27)


def test_dropped_piece_merges_whole():
    # A 3200, B 2880, C 2560 and D 1280: 9920 LSB, C is 16 columns from A
    expect("lrm_dropped_whole", 2, [(et(200, 180, 160, 80), 11, 12, 4, 0)], merging_in("lrm_dropped_whole", 2))
    expect("lrm_dropped_whole", 3, [], merging_in("lrm_dropped_whole", 3))
    for crossing in merging_in("lrm_dropped_whole", 3):
        rank = rank_at(crossing, 12, 11)
        assert slot_of(crossing.words[spec.SIDE_HIGH][0], rank) != 0
        assert slot_of(crossing.words[spec.SIDE_HIGH][1], rank) == 0


def test_unassigned_subjet_merges_across():
    expect("lrm_unassigned", 1, [(et(200, 60), 14, 6, 2, 0)], merging_in("lrm_unassigned", 1))
    for instance in (0, 2, 3, 4, 5):
        expect("lrm_unassigned", instance, [], merging_in("lrm_unassigned", instance))
    for crossing in merging_in("lrm_unassigned", 2):
        assert slot_of(crossing.words[spec.SIDE_LOW][1], rank_at(crossing, 6, 2)) == 2 | (960 << 2) | (1 << 27)


def test_tie_goes_to_the_lower_global_phi_on_both_sides():
    expect("lrm_tie", 1, [(et(100, 100), 12, 5, 2, 0)], merging_in("lrm_tie", 1))
    expect("lrm_tie", 2, [], merging_in("lrm_tie", 2))
    expect("lrm_tie", 0, [(et(100, 100), 3, 20, 2, 0)], merging_in("lrm_tie", 0))
    expect("lrm_tie", 5, [], merging_in("lrm_tie", 5))
    expect("lrm_tie", 3, [(et(100), 12, 27, 1, 0)], merging_in("lrm_tie", 3))
    expect("lrm_tie", 4, [(et(100), 4, 27, 1, 0)], merging_in("lrm_tie", 4))


def test_phi_7_and_8_take_part_at_different_boundaries():
    expect("lrm_phi_7_8", 2, [(et(180, 120), 7, 0, 2, 0), (et(140), 7, 13, 1, 0)], merging_in("lrm_phi_7_8", 2))
    expect("lrm_phi_7_8", 3, [(et(180, 120), 0, 26, 2, 0), (et(100), 0, 13, 1, 0)], merging_in("lrm_phi_7_8", 3))
    expect("lrm_phi_7_8", 1, [], merging_in("lrm_phi_7_8", 1))
    for crossing in merging_in("lrm_phi_7_8", 2):
        for eta, phi, side in ((0, 7, spec.SIDE_LOW), (13, 7, spec.SIDE_LOW), (26, 8, spec.SIDE_HIGH)):
            rank = rank_at(crossing, eta, phi)
            assert slot_of(crossing.words[side][0], rank) != 0
            assert slot_of(crossing.words[1 - side][0], rank) == 0


def test_reach_is_8_columns_with_merging_on():
    on = {3: [(et(120, 100), 8, 2, 2, 0)], 4: [(et(120), 9, 10, 1, 0)], 5: [(et(100), 2, 10, 1, 0)],
          0: [(et(120, 100), 4, 8, 2, 0)], 1: [(et(120), 3, 26, 1, 0), (et(100), 12, 26, 1, 0)]}
    off = {3: [(et(120), 8, 2, 1, 0)], 4: [(et(120), 9, 10, 1, 0), (et(100), 0, 2, 1, 0)], 5: [(et(100), 2, 10, 1, 0)],
           0: [(et(120, 100), 4, 8, 2, 0)], 1: [(et(120, 100), 3, 26, 2, 0)]}
    for instance in on:
        expect("lrm_reach", instance, on[instance], merging_in("lrm_reach", instance, 0, 32))
        expect("lrm_reach", instance, off[instance], local_in("lrm_reach", instance))


def test_clips_after_merging():
    subjets = 32 * sum(100 - i for i in range(12)) + 32 * sum(50 - i for i in range(4))
    expect("lrm_clips", 1, [((subjets + 2) >> 2, 10, 0, 15, 0)], merging_in("lrm_clips", 1, 0, 32))
    cluster = 8128 + 8 * 8096
    assert ((7 * cluster + 2) >> 2) < (1 << 17) - 1 < ((8 * cluster + 2) >> 2)
    expect("lrm_clips", 1, [((1 << 17) - 1, 12, 1, 8, 1)], merging_in("lrm_clips", 1, 32))
    for first, last in ((0, 32), (32, 1 << 30)):
        expect("lrm_clips", 2, [], merging_in("lrm_clips", 2, first, last))
    # Without merging, the clusters of instance 1 alone stay below the clip
    for crossing in crossings("lrm_clips", 1, lambda c: c.index >= 32 and c.menu.lrj_merge):
        assert sum(piece.total for piece in crossing.result.pieces) == 7 * cluster


def test_saturated_ring_has_one_large_radius_jet():
    for crossing in merging_in("lrm_saturated_ring", 0):
        found = lanes(crossing.beats[8])
        assert len(found) == 1 and found[0][1:] == (0, 0, 1, 1), crossing.index
        assert crossing.absent == (False, False)
    for instance in range(1, 6):
        expect("lrm_saturated_ring", instance, [], merging_in("lrm_saturated_ring", instance))


def test_neighbour_in_reset_is_absent_then_merges_again():
    alone = {2: (et(200), 13, 8, 1, 0), 4: (et(200), 1, 18, 1, 0)}
    merged = {2: (et(200, 120), 13, 8, 2, 0), 4: (et(200, 120), 1, 18, 2, 0)}
    seen = {"absent": 0, "merged after": 0}
    for instance, side in ((2, spec.SIDE_HIGH), (4, spec.SIDE_LOW)):
        chosen = merging_in("lrm_neighbour_reset", instance)
        first_absent = min(c.index for c in chosen if c.absent[side])
        for crossing in chosen:
            assert absent_bits(crossing) == crossing.absent and not crossing.absent[1 - side]
            assert lanes(crossing.beats[8]) == [alone[instance] if crossing.absent[side] else merged[instance]]
            seen["absent"] += crossing.absent[side]
            seen["merged after"] += crossing.index > first_absent and not crossing.absent[side]
        counts = reads("lrm_neighbour_reset", instance, REG_HIGH_ABSENT if side else REG_LOW_ABSENT)
        print(f"lrm_neighbour_reset: instance {instance} reads its absent counter as {counts}")
        assert counts[0] == 0 and counts[-1] >= MIN_CROSSINGS
    assert seen["absent"] >= 2 * MIN_CROSSINGS and seen["merged after"] >= 2 * MIN_CROSSINGS, seen


def test_reset_at_each_beat_keeps_the_words_sent_before_it():
    case, outcome = play_ring("lrm_reset_beats")
    _, reset, _ = outcome[3]
    cut = sorted((c for c in reset.crossings if c.reset_beat is not None), key=lambda c: c.frame_time)
    beats = [c.reset_beat for c in cut]
    print(f"lrm_reset_beats: instance 3 is reset at beats {beats}")
    assert beats == [0, 1, 3, 5, 6, 7, 9]

    # Every reset cuts a crossing that merged, and the frame keeps the beats up to the reset's first cycle
    assert all(c.menu.lrj_merge and c.absent == (False, False) for c in cut)
    assert [(line.seq, line.sent) for line in reset.outputs.cut] == [(c.seq, c.reset_beat + 1) for c in cut]
    for line, crossing in zip(reset.outputs.cut, cut):
        assert line.beats[:line.sent] == list(crossing.beats[:line.sent])

    # The next crossing's jet word goes out at beat 0 and its piece word at beat 6, so the
    # neighbours take that crossing's side only when the reset starts at beat 6 or later
    for instance, side in ((2, spec.SIDE_HIGH), (4, spec.SIDE_LOW)):
        _, prediction, _ = outcome[instance]
        by_frame = {c.frame_time: c for c in framed(prediction)}
        for crossing in cut:
            own = by_frame[crossing.frame_time]
            after = by_frame[crossing.frame_time + spec.XING_CYCLES]
            later = by_frame[crossing.frame_time + 2 * spec.XING_CYCLES]
            assert own.absent == (False, False), (instance, crossing.reset_beat)
            assert after.absent[side] == (crossing.reset_beat < spec.XING_CYCLES - spec.NB_PIECE_LEAD), \
                (instance, crossing.reset_beat)
            assert later.absent[side] and absent_bits(later) == later.absent, (instance, crossing.reset_beat)
            jet_word, piece_word = after.inputs[side]
            assert jet_word & 1
            assert bool(piece_word & 1) == (crossing.reset_beat >= spec.XING_CYCLES - spec.NB_PIECE_LEAD)

    # Both boundaries merge again once instance 3 runs the merging menu after its last reset
    for instance in (2, 4):
        tail = merging_in("lrm_reset_beats", instance, first=case["crossings"] - 20)
        assert all(c.absent == (False, False) for c in tail), instance


def test_crossing_id_mismatch_from_another_align_delay():
    expected = {3: (False, True), 4: (True, True), 5: (True, False), 0: (False, False), 1: (False, False),
                2: (False, False)}
    for instance, sides in expected.items():
        chosen = merging_in("lrm_align_mismatch", instance)
        for crossing in chosen:
            assert crossing.absent == sides and absent_bits(crossing) == sides, (instance, crossing.index)
        low, high = reads("lrm_align_mismatch", instance, REG_LOW_ABSENT), reads("lrm_align_mismatch", instance,
                                                                                REG_HIGH_ABSENT)
        print(f"lrm_align_mismatch: instance {instance} reads MERGE_LOW_ABSENT {low} and MERGE_HIGH_ABSENT {high}")
        assert (low[0] > 0) == sides[0] and (high[0] > 0) == sides[1]
    # The mismatch is the crossing ID: instance 3 samples the words of instance 4's crossing before
    for crossing in merging_in("lrm_align_mismatch", 3):
        jet_word = crossing.inputs[spec.SIDE_HIGH][0]
        assert jet_word & 1 and (jet_word >> 2) & 0xFFF == (crossing.bcid - 1) % 16, crossing.index
    expect("lrm_align_mismatch", 4, [(et(200), 1, 18, 1, 0), (et(200), 13, 26, 1, 0)],
           merging_in("lrm_align_mismatch", 4))
    expect("lrm_align_mismatch", 3, [(et(120), 14, 18, 1, 0)], merging_in("lrm_align_mismatch", 3))


def test_staggered_switch_counts_no_piece_twice():
    case, _ = play_ring("lrm_staggered_switch")
    menus = case["menus"]
    assert "menu_id" not in menus["far"] and menus["far"]["lrj_cut"] != menus["near"]["lrj_cut"]
    by_index = {}
    for instance in range(6):
        for crossing in merging_in("lrm_staggered_switch", instance):
            by_index.setdefault(crossing.index, {})[instance] = crossing
    jets = 6
    total = 16 * (200 + 140 + 140 + 200 + 160 + 120)
    classes = {"near": 0, "far": 0, "split": 0}
    for index, ring_crossings in sorted(by_index.items()):
        if len(ring_crossings) < 6:
            continue
        cuts = [ring_crossings[k].menu.lrj_cut for k in range(6)]
        reported = [lane for k in range(6) for lane in lanes(ring_crossings[k].beats[8])]
        assert sum(lane[3] for lane in reported) == jets, index
        sums = sum(piece.total for k in range(6) for piece in ring_crossings[k].result.pieces)
        assert sums == total
        split = cuts[2] != cuts[3]
        assert ring_crossings[2].absent == (False, split) and ring_crossings[3].absent == (split, False)
        assert ring_crossings[5].absent == (False, split) and ring_crossings[0].absent == (split, False)
        pair = [lane for lane in lanes(ring_crossings[2].beats[8]) if lane[2] == 9]
        if split:
            assert pair == [(et(200), 12, 9, 1, 0)]
        elif cuts[2] == 98:
            assert pair == [(et(200, 140), 12, 9, 2, 0)]
        else:
            assert pair == [(et(200), 12, 9, 1, 0)]
            assert (et(140), 3, 9, 1, 0) in lanes(ring_crossings[3].beats[8])
        classes["split" if split else "near" if cuts[2] == 98 else "far"] += 1
    print(f"lrm_staggered_switch: ring crossings by menus {classes}")
    assert all(count >= MIN_CROSSINGS for count in classes.values()), classes
    assert reads("lrm_staggered_switch", 2, REG_HIGH_ABSENT)[-1] == classes["split"]


def test_latency_with_arrival_offsets():
    _, outcome = play_ring("lrm_latency_skew")
    latest = [max(builder.skews) for _, _, builder in outcome]
    delays = {builder.align_delay for _, _, builder in outcome}
    print(f"lrm_latency_skew: latest arrivals {latest}, ALIGN_DELAY {delays}")
    assert max(latest) - min(latest) == 8 and delays == {max(latest) + 11}
    merged = 0
    for instance in range(6):
        for crossing in merging_in("lrm_latency_skew", instance):
            assert crossing.absent == (False, False) and absent_bits(crossing) == (0, 0)
            assert crossing.frame_time == crossing.start + max(latest) + 11 + spec.FRAME_OFFSET
            merged += sum(bool(lrjet.merged) for lrjet in crossing.result.lrjets_all)
    print(f"lrm_latency_skew: {merged} large-radius jets hold a piece of a neighbour")
    assert merged >= MIN_CROSSINGS


def test_long_throughput_merges_with_its_neighbours_modelled():
    case = cases.load(CASES / "long_throughput.json")
    menu = cases.Builder(case).menus[case["menu"]]
    saturated = [s for s in case["ring"]["traffic"] if s["kind"] == "saturated"]
    print(f"long_throughput: merging {menu.lrj_merge}, saturated crossings {saturated[0]['to'] - saturated[0]['from']}")
    assert menu.lrj_merge == 1 and "traffic" not in case
    assert saturated[0]["to"] - saturated[0]["from"] >= 10000


def test_random_ring_merges_at_every_boundary():
    seen = {"seed": [0] * 6, "subjet": [0] * 6}
    full = 0
    for instance in range(6):
        for crossing in merging_in("lrm_random", instance):
            assert crossing.absent == (False, False)
            full += len(crossing.result.jets_sent) == 12
            for lrjet in crossing.result.lrjets_all:
                for side, rank in lrjet.merged:
                    boundary = (instance - 1) % 6 if side == spec.SIDE_LOW else instance
                    neighbour = (instance - 1) % 6 if side == spec.SIDE_LOW else (instance + 1) % 6
                    _, outcome = play_ring("lrm_random")
                    other = {c.index: c for c in framed(outcome[neighbour][1])}[crossing.index]
                    kind = "seed" if other.result.pieces[rank].kind == spec.PIECE_SEED else "subjet"
                    seen[kind][boundary] += 1
    print(f"lrm_random: merges by boundary {seen}, {full} full jet lists")
    assert all(count >= 1 for counts in seen.values() for count in counts) and full >= MIN_CROSSINGS


# Short locks with merging on
SHORT_GAPS = {2, 3, 4, 5}
MERGE_RESYNC_OFFSETS = {(gap, offset) for gap in SHORT_GAPS for offset in range(1, gap)}


@functools.lru_cache(maxsize=None)
def ring_players(name):
    """Play the generated scripts again and keep the six players, for their words cycle by cycle."""
    _, outcome = play_ring(name)
    players = [system.Player(commands, system.Timing(slow=False), inputs=None) for commands, _, _ in outcome]
    for instance, player in enumerate(players):
        player.inputs = ring.inputs_of(players, instance)
        player.start()
    t = 0
    active = list(players)
    while active:
        for player in active:
            player.step(t)
        t += 1
        active = [player for player in active if player.running(t)]
    for player in players:
        player.finish()
    return players


def header(word):
    """Valid bit, kind, crossing ID and check word of a neighbour word."""
    return word & 1, (word >> 1) & 1, (word >> 2) & 0xFFF, (word >> 14) & 0xFFFF


def short_pairs(player):
    """Each crossing lost to a short lock, with the last crossing started before it."""
    started = sorted(player.crossings, key=lambda c: c.start)
    return [(older, newer) for older, newer in zip(started, started[1:]) if newer.short]


def test_short_lock_sends_the_older_piece_word_and_no_word_of_the_newer_crossing():
    name = "lrm_short_lock"
    players = ring_players(name)
    gaps = {}
    absent = 0
    for instance, player in enumerate(players):
        pairs = short_pairs(player)
        align = player.regs["align_delay"]
        resyncs = sorted(t for t, ops in player.apb.items()
                         for op in ops if op.kind == "W" and op.args[0] == system.REG_CTRL and op.args[1] & 1)
        for older, newer in pairs:
            gap = newer.start - older.start
            offset = max(t for t in resyncs if t < newer.start) - older.start
            gaps.setdefault((gap, offset), 0)
            gaps[(gap, offset)] += 1
            assert gap < 6 and older.epoch != newer.epoch, (instance, older.index, gap)

            # The older crossing merges, and its jet word and piece word go out in their own cycles
            assert older.menu.lrj_merge and older.beats is not None and not older.lost
            assert older.frame_time == older.start + align + spec.FRAME_OFFSET
            jet_cycle, piece_cycle = older.frame_time - spec.NB_JET_LEAD, older.frame_time - spec.NB_PIECE_LEAD
            for side in (spec.SIDE_LOW, spec.SIDE_HIGH):
                assert player.outputs(jet_cycle)[side] == older.words[side][0]
                assert player.outputs(piece_cycle)[side] == older.words[side][1]
                assert header(older.words[side][0])[:3] == (1, spec.NB_KIND_JET, older.bcid)
                assert header(older.words[side][1])[:3] == (1, spec.NB_KIND_PIECE, older.bcid)

            # The newer crossing's jet word would fall between the older crossing's two words
            newer_frame = newer.start + align + spec.FRAME_OFFSET
            newer_jet_cycle, newer_piece_cycle = newer_frame - spec.NB_JET_LEAD, newer_frame - spec.NB_PIECE_LEAD
            assert jet_cycle < newer_jet_cycle < piece_cycle
            assert newer.bcid != older.bcid

            # Nothing goes out for the newer crossing, which has no frame
            assert newer.lost and newer.beats is None and newer.words is None
            assert player.outputs(newer_jet_cycle) == (0, 0) and player.outputs(newer_piece_cycle) == (0, 0)

            # The older crossing takes both sides
            assert older.absent == (False, False) and absent_bits(older) == (0, 0)
            for side in (spec.SIDE_LOW, spec.SIDE_HIGH):
                jet_word, piece_word = older.inputs[side]
                assert header(jet_word) == (1, spec.NB_KIND_JET, older.bcid, older.menu.check_word())
                assert header(piece_word) == (1, spec.NB_KIND_PIECE, older.bcid, older.menu.check_word())

            # Both neighbours send nothing in the newer crossing's cycles, so its sides are absent
            sampled = player.inputs(SimpleNamespace(frame_time=newer_frame))
            assert sampled == ((0, 0), (0, 0)), (instance, newer.index)
            absent += 2

        # No frame flags an absent side, and both counters read zero at the end
        flagged = [c.index for c in framed(player) if c.menu.lrj_merge and any(c.absent)]
        low, high = reads(name, instance, REG_LOW_ABSENT), reads(name, instance, REG_HIGH_ABSENT)
        print(f"{name}: instance {instance}, {len(pairs)} crossings lost to short locks, absent sides in "
              f"{len(flagged)} frames, MERGE_LOW_ABSENT {low}, MERGE_HIGH_ABSENT {high}")
        assert not flagged and low == [0] and high == [0]
        assert len(pairs) == len(MERGE_RESYNC_OFFSETS)
    print(f"{name}: short locks by gap and resync offset {dict(sorted(gaps.items()))}, {absent} sides of lost "
          "crossings absent")
    assert set(gaps) == MERGE_RESYNC_OFFSETS


def test_short_lock_case_merges_around_its_locks():
    merged = 0
    for instance in range(6):
        for crossing in merging_in("lrm_short_lock", instance):
            assert crossing.absent == (False, False)
            merged += sum(bool(lrjet.merged) for lrjet in crossing.result.lrjets_all)
    print(f"lrm_short_lock: {merged} large-radius jets hold a piece of a neighbour")
    assert merged >= MIN_CROSSINGS

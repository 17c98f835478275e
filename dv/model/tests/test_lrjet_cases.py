# Intent of the large-radius cases

import functools
from pathlib import Path

import numpy as np
import pytest

from model import cases, events, fixed, spec

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
KNOWN = {"lrj_cut_edge", "lrj_chain", "lrj_thresholds", "lrj_all_twelve", "lrj_round_up", "lrj_equal_et",
         "lrj_olr_removed", "lrj_counts", "lrj_edges", "lrj_saturated_inst0", "lrj_saturated_inst3",
         "lrj_switch"}
MIN_CROSSINGS = 8
ET_MAX = (1 << 17) - 1


@functools.lru_cache(maxsize=None)
def generate(name):
    case = cases.load(CASES / f"{name}.json")
    commands, prediction, builder = cases.generate(case)
    print(f"{name}: {len(prediction.crossings)} crossings played")
    return case, prediction, builder


def under(name, menu_name=None):
    case, prediction, builder = generate(name)
    menu_id = builder.menus[menu_name or case["menu"]].menu_id
    chosen = [c for c in prediction.crossings
              if c.result is not None and c.menu.menu_id == menu_id and c.index < case["crossings"]]
    print(f"{name}: menu {menu_name or case['menu']} decides {len(chosen)} crossings")
    assert len(chosen) >= MIN_CROSSINGS
    return chosen


def rerun(crossing, instance, **fields):
    menu = crossing.menu.copy()
    for field, value in fields.items():
        setattr(menu, field, value)
    return fixed.run(crossing.em, crossing.had, menu, instance, crossing.bad_links, crossing.deta)


def beat8(result, instance, crossing):
    return fixed.frame_beats(result, crossing.bcid, instance, crossing.menu.menu_id, crossing.bad_links,
                             crossing.bcid_locked, crossing.menu_switch, crossing.seq)[8]


# Distance and membership from the menu tables, without the model's matrices
def dr2(menu, first, second):
    return menu.lrj_deta2[abs(first.eta - second.eta)] + menu.dphi2[abs(first.phi - second.phi)]


def rank(result, eta, phi):
    found = [index for index, jet in enumerate(result.jets_sent) if (jet.eta, jet.phi) == (eta, phi)]
    assert len(found) == 1, f"no sent jet at eta {eta} phi {phi}"
    return found[0]


def owner(result, index):
    """The large-radius candidate whose members hold jet index, or None."""
    found = [lrjet for lrjet in result.lrjets_all if index in lrjet.members]
    assert len(found) <= 1
    return found[0] if found else None


def seeds(result):
    return {lrjet.seed for lrjet in result.lrjets_all}


def test_every_lrj_case_is_checked_and_listed():
    files = {path.stem for path in CASES.glob("lrj_*.json")}
    listed = {line.split()[0] for line in (ROOT / "dv" / "tb" / "tests.txt").read_text().splitlines()
              if line.strip() and not line.startswith("#")}
    print(f"large-radius cases: {sorted(files)}")
    assert files == KNOWN
    assert KNOWN <= listed


def test_pair_on_the_cut_joins_and_one_beyond_stays_apart():
    name = "lrj_cut_edge"
    case, _, _ = generate(name)
    shown = 0
    for crossing in under(name):
        result, menu = crossing.result, crossing.menu
        on = (rank(result, 5, 3), rank(result, 10, 5))
        beyond = (rank(result, 20, 8), rank(result, 24, 11))
        jets = result.jets_sent
        assert dr2(menu, jets[on[0]], jets[on[1]]) == menu.lrj_cut
        assert dr2(menu, jets[beyond[0]], jets[beyond[1]]) == menu.lrj_cut + 1
        joined = owner(result, on[0])
        assert joined is not None and joined.seed == min(on) and set(on) <= set(joined.members)
        assert set(beyond) <= seeds(result) and owner(result, beyond[0]) is not owner(result, beyond[1])
        assert all(lrjet in result.lrjets_sent for lrjet in (joined, owner(result, beyond[0]), owner(result, beyond[1])))

        # Move the cut one count either way and the frame changes
        tighter = rerun(crossing, case["instance"], lrj_cut=menu.lrj_cut - 1)
        looser = rerun(crossing, case["instance"], lrj_cut=menu.lrj_cut + 1)
        assert owner(tighter, on[1]).seed == on[1]
        assert owner(looser, beyond[1]).seed == min(beyond)
        if beat8(tighter, case["instance"], crossing) != crossing.beats[8] != beat8(looser, case["instance"], crossing):
            shown += 1
        print(f"{name}: crossing {crossing.index}: pair on the cut ranks {on} in seed {joined.seed}, "
              f"pair beyond ranks {beyond} apart")
    assert shown >= MIN_CROSSINGS


def test_chain_in_rank_order():
    name = "lrj_chain"
    for crossing in under(name):
        result, menu = crossing.result, crossing.menu
        a, b, c, d = (rank(result, 10, 4), rank(result, 14, 5), rank(result, 18, 6), rank(result, 22, 7))
        jets = result.jets_sent
        assert a < b < c < d
        assert dr2(menu, jets[a], jets[b]) <= menu.lrj_cut and dr2(menu, jets[b], jets[c]) <= menu.lrj_cut
        assert dr2(menu, jets[a], jets[c]) > menu.lrj_cut and dr2(menu, jets[c], jets[d]) <= menu.lrj_cut
        assert dr2(menu, jets[b], jets[d]) > menu.lrj_cut
        assert a in seeds(result) and b not in seeds(result) and c in seeds(result)
        assert owner(result, b).seed == a and owner(result, d).seed == c
        assert owner(result, a) in result.lrjets_sent and owner(result, c) in result.lrjets_sent
    print(f"{name}: A seeds, B joins A, C seeds, D joins C in every crossing")


def test_subjet_and_seed_thresholds():
    name = "lrj_thresholds"
    case, _, _ = generate(name)
    for crossing in under(name):
        result, menu = crossing.result, crossing.menu
        jets = result.jets_sent
        seed, below, on, joins = (rank(result, 10, 4), rank(result, 12, 6), rank(result, 8, 2), rank(result, 10, 7))
        alone, seeding, ignored = rank(result, 24, 10), rank(result, 24, 2), rank(result, 28, 14)
        assert jets[below].et == menu.lrj_subjet_thr - 16 and jets[on].et == menu.lrj_subjet_thr
        assert jets[joins].et == jets[alone].et == menu.lrj_seed_thr - 16
        assert jets[seeding].et == menu.lrj_seed_thr and jets[ignored].et < menu.lrj_subjet_thr
        for member in (below, on, joins):
            assert dr2(menu, jets[seed], jets[member]) <= menu.lrj_cut
        assert owner(result, below) is None and owner(result, ignored) is None
        assert set(owner(result, seed).members) == {seed, on, joins}
        assert joins not in seeds(result) and owner(result, alone) is None
        assert all(dr2(menu, jets[alone], jets[s]) > menu.lrj_cut for s in seeds(result))
        assert owner(result, seeding).seed == seeding

        # One count lower and the jet below the threshold joins
        lower = rerun(crossing, case["instance"], lrj_subjet_thr=menu.lrj_subjet_thr - 16)
        assert below in owner(lower, seed).members
        assert beat8(lower, case["instance"], crossing) != crossing.beats[8]
    print(f"{name}: subjet threshold {menu.lrj_subjet_thr}, seed threshold {menu.lrj_seed_thr}, both sides shown")


def test_all_twelve_jets_clipped():
    name = "lrj_all_twelve"
    for crossing in under(name):
        result = crossing.result
        assert len(result.jets_sent) == spec.OUT_JETS and not any(jet.sat for jet in result.jets_sent)
        assert len(result.lrjets_sent) == 1
        lrjet = result.lrjets_sent[0]
        total = sum(jet.et for jet in result.jets_sent)
        assert lrjet.subjets == 12 and lrjet.total == total
        assert (total + 2) >> 2 > ET_MAX and lrjet.et == ET_MAX and lrjet.sat
        slot = crossing.beats[8] & 0xFFFFFFFF
        assert slot >> 31 == 1 and (slot >> 27) & 0xF == 12 and (slot >> 1) & ET_MAX == ET_MAX
    print(f"{name}: sum {total}, field {lrjet.et}, saturated by the clip alone")


def test_rounding_at_every_remainder():
    name = "lrj_round_up"
    residues = {}
    for crossing in under(name):
        for lrjet in crossing.result.lrjets_sent:
            residue = lrjet.total % 4
            expected = (lrjet.total >> 2) + (1 if residue >= 2 else 0)
            assert lrjet.et == min(ET_MAX, expected)
            residues[residue] = residues.get(residue, 0) + 1
    print(f"{name}: sent large-radius jets by remainder of the sum modulo 4: {residues}")
    assert set(residues) == {0, 1, 2, 3} and min(residues.values()) >= 10


def test_equal_et_follows_seed_rank():
    name = "lrj_equal_et"
    five = two = 0
    for crossing in under(name):
        result = crossing.result
        totals = [lrjet.total for lrjet in result.lrjets_all]
        equal = [lrjet for lrjet in result.lrjets_all if totals.count(lrjet.total) > 1]
        order = [lrjet.seed for lrjet in result.lrjets_sent if lrjet in equal]
        assert order == sorted(order)
        if len(equal) == 5:
            five += 1
            etas = [result.jets_sent[seed].eta for seed in order]
            assert etas == sorted(etas, reverse=True) and len(order) == spec.OUT_LRJETS
            assert max(lrjet.seed for lrjet in equal) not in order
        elif len(equal) == 2:
            two += 1
            assert result.jets_sent[order[0]].et == result.jets_sent[order[1]].et
    print(f"{name}: {five} crossings with five equal sums, {two} with two equal sums of equal seeds")
    assert five >= MIN_CROSSINGS and two >= MIN_CROSSINGS


def test_jets_removed_by_overlap_are_not_subjets():
    name = "lrj_olr_removed"
    case, _, _ = generate(name)
    for crossing in under(name):
        result, menu = crossing.result, crossing.menu
        removed = [jet for jet in result.jets_sorted if jet not in result.jets_kept]
        assert len(removed) >= 3
        near = [jet for jet in removed
                if any(dr2(menu, jet, result.jets_sent[s]) <= menu.lrj_cut for s in seeds(result))]
        assert near, "no removed jet lies within R of a seed"
        assert result.jets_sent[0].et < max(jet.et for jet in removed)

        # Without overlap removal the removed jets take part, and the frame changes
        kept = rerun(crossing, case["instance"], olr_enable=0)
        for jet in removed:
            index = rank(kept, jet.eta, jet.phi)
            assert owner(kept, index) is not None
        assert beat8(kept, case["instance"], crossing) != crossing.beats[8]
    print(f"{name}: removed jets {[(jet.eta, jet.phi, jet.et) for jet in removed]}, within R of a seed "
          f"{[(jet.eta, jet.phi) for jet in near]}")


def test_counts_and_threshold():
    name = "lrj_counts"
    case, _, builder = generate(name)
    for menu_name, menu in builder.menus.items():
        cut_short = 0
        for crossing in under(name, menu_name):
            result = crossing.result
            full = fixed.large_jets(result.jets_sent, with_thr(menu, 0))[0]
            passing = [lrjet for lrjet in full if lrjet.total >= menu.lrj_thr]
            assert len(result.lrjets_sent) == min(menu.lrj_count, len(passing), spec.OUT_LRJETS)
            lanes = [(crossing.beats[8] >> (32 * lane)) & 1 for lane in range(spec.OUT_LRJETS)]
            assert sum(lanes) == len(result.lrjets_sent) and lanes == sorted(lanes, reverse=True)

            # Beat 0 does not depend on the large-radius count
            other = 4 - menu.lrj_count if menu.lrj_count in (0, 4) else 0
            swapped = crossing.menu.copy()
            swapped.lrj_count = other
            beats = fixed.frame_beats(rerun(crossing, case["instance"], lrj_count=other), crossing.bcid,
                                      case["instance"], crossing.menu.menu_id, crossing.bad_links,
                                      crossing.bcid_locked, crossing.menu_switch, crossing.seq)
            assert beats[0] == crossing.beats[0] and beats[1:8] == crossing.beats[1:8]
            if len(passing) < len(full) and len(result.lrjets_sent) in (1, 2):
                cut_short += 1
        print(f"{name}: menu {menu_name}: count {menu.lrj_count}, threshold {menu.lrj_thr}, "
              f"{cut_short} crossings where the threshold leaves one or two")
        if menu.lrj_thr:
            assert cut_short >= MIN_CROSSINGS
    sent = {len(c.result.lrjets_sent) for c in under(name, "none")}
    assert sent == {0}
    for menu_name, count in (("one", 1), ("two", 2)):
        exact = sum(1 for c in under(name, menu_name) if len(c.result.lrjets_sent) == count)
        assert exact >= 4, f"{menu_name}: only {exact} crossings send exactly {count}"


def with_thr(menu, value):
    changed = menu.copy()
    changed.lrj_thr = value
    return changed


def test_edges_in_seeds_and_members():
    name = "lrj_edges"
    seen = {"seed": set(), "member": set()}
    for crossing in under(name):
        result = crossing.result
        for lrjet in result.lrjets_sent:
            for index in lrjet.members:
                jet = result.jets_sent[index]
                role = "seed" if index == lrjet.seed else "member"
                seen[role] |= {edge for edge, hit in (("eta 0", jet.eta == 0), ("eta 31", jet.eta == 31),
                                                      ("phi 0", jet.phi == 0), ("phi 15", jet.phi == 15)) if hit}
    print(f"{name}: edges shown by sent seeds {sorted(seen['seed'])} and members {sorted(seen['member'])}")
    assert seen["seed"] == seen["member"] == {"eta 0", "eta 31", "phi 0", "phi 15"}


@pytest.mark.parametrize("name", ["lrj_saturated_inst0", "lrj_saturated_inst3"])
def test_every_tower_saturated(name):
    case, _, _ = generate(name)
    crossings = [c for c in under(name)
                 if (c.em == spec.RAW_SATURATED).all() and (c.had == spec.RAW_SATURATED).all()]
    assert len(crossings) >= MIN_CROSSINGS
    for crossing in crossings:
        result = crossing.result
        assert result.lrjets_sent or not result.jets_sent
        for lrjet in result.lrjets_sent:
            assert lrjet.sat and lrjet.subjets == len(lrjet.members)
    ring = events.saturated_ring().instance(case["instance"])
    print(f"{name}: {len(crossings)} saturated crossings, large-radius jets "
          f"{[(l.eta, l.phi, l.total, l.et, l.subjets, l.sat) for l in crossings[0].result.lrjets_sent]}")
    assert (ring[0] == crossings[0].em).all()


def test_switch_moves_pairs_across_the_cut():
    name = "lrj_switch"
    case, prediction, builder = generate(name)
    pairs = [((0, 0), (2, 0)), ((1, 4), (1, 6)), ((0, 10), (3, 13)),
             ((28, 0), (30, 0)), ((29, 4), (29, 6)), ((28, 10), (31, 13))]
    by_index = {c.index: c for c in prediction.crossings}
    for entry in case["menu_contrast"]:
        for crossing in (by_index[entry["crossing"] - 1], by_index[entry["crossing"]]):
            result, menu = crossing.result, crossing.menu
            joined = []
            for first, second in pairs:
                a, b = rank(result, *first), rank(result, *second)
                near = dr2(menu, result.jets_sent[a], result.jets_sent[b]) <= menu.lrj_cut
                assert (owner(result, b).seed == a) == near
                joined.append(near)
            print(f"{name}: crossing {crossing.index} menu {crossing.menu.menu_id:#06x}: pairs joined {joined}")
            assert joined == ([True, True, False] * 2 if menu.lrj_cut == 26 else [False, False, True] * 2)
        assert by_index[entry["crossing"]].menu_switch


def test_long_throughput_runs_with_large_radius_jets():
    case = cases.load(CASES / "long_throughput.json")
    menu = cases.Builder(case).menus[case["menu"]]
    em, had = events.saturated_ring().instance(case["instance"])
    weights = cases.weight_set(case["anomaly_weights"][str(menu.anomaly_bank)])
    result = fixed.run(em, had, menu, case["instance"], weights=weights)
    print(f"long_throughput: large-radius count {menu.lrj_count}, saturated crossing sends "
          f"{[(l.eta, l.phi, l.et, l.subjets, l.sat) for l in result.lrjets_sent]}")
    assert menu.lrj_count == 4 and result.lrjets_sent
    assert "large-radius" in case["description"]
    assert len(np.unique([lrjet.seed for lrjet in result.lrjets_sent])) == len(result.lrjets_sent)

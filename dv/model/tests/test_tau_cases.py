# Intent of the tau cases

import functools
from pathlib import Path

import numpy as np
import pytest

from model import cases, fixed, spec

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
HALO_LEFT = range(0, spec.CORE_FIRST)
HALO_RIGHT = range(spec.CORE_FIRST + spec.CORE_COLS, spec.NUM_COLS)

# Case pairs that show the same global towers from two instances, and the instance that owns each plateau
PLATEAU_PAIRS = {("tau_seam_inst0", "tau_seam_inst5"): 5, ("tau_boundary_inst2", "tau_boundary_inst3"): 2}
KNOWN = {"tau_cones_pu_off", "tau_cones_pu_on", "tau_iso_cut", "tau_halo_max", "tau_cone_halo", "tau_eta_edges",
         "tau_seam_inst0", "tau_seam_inst5", "tau_boundary_inst2", "tau_boundary_inst3", "tau_saturated_inst0",
         "tau_saturated_inst3", "tau_counts", "tau_switch_accepts", "tau_bad_links"}
MIN_CROSSINGS = 8


@functools.lru_cache(maxsize=None)
def generate(name):
    case = cases.load(CASES / f"{name}.json")
    commands, prediction, builder = cases.generate(case)
    prediction.crossings_played = case["crossings"]
    print(f"{name}: {len(computed(prediction))} crossings computed")
    return case, commands, prediction, builder


# Leave out the tail, whose crossings carry no towers of the case
def computed(prediction):
    return [crossing for crossing in prediction.crossings
            if crossing.result is not None and crossing.index < prediction.crossings_played]


def under(name, menu_name):
    case, _, prediction, builder = generate(name)
    menu = builder.menus[menu_name]
    chosen = [crossing for crossing in computed(prediction) if crossing.menu == menu]
    print(f"{name}: menu {menu_name} decides {len(chosen)} crossings")
    assert len(chosen) >= MIN_CROSSINGS, f"{name}: menu {menu_name} decides only {len(chosen)} crossings"
    return chosen


def rerun(crossing, instance, em=None, had=None, menu=None, bad_links=None):
    return fixed.run(crossing.em if em is None else em, crossing.had if had is None else had,
                     crossing.menu if menu is None else menu, instance,
                     crossing.bad_links if bad_links is None else bad_links, crossing.deta)


def sent(result):
    return [(tau.eta, tau.phi, tau.et, tau.iso, tau.sat) for tau in result.taus_sent]


def with_fields(menu, **fields):
    changed = menu.copy()
    for name, value in fields.items():
        setattr(changed, name, value)
    return changed


def deposits(case):
    return [tuple(entry) for segment in case["traffic"] for entry in segment.get("deposits", [])]


def isolation_margin(result, menu, row, phi):
    return (int(result.tau_iso_sum[row, phi]) << menu.tau_iso_shift) - menu.tau_iso_cut * int(result.tau_et[row, phi])


# The tau_resync cases are checked in test_tau_resync_cases.py
def test_every_tau_case_is_checked_and_listed():
    files = {path.stem for path in CASES.glob("tau_*.json")}
    resync = {name for name in files if name.startswith("tau_resync")}
    listed = {line.split()[0] for line in (ROOT / "dv" / "tb" / "tests.txt").read_text().splitlines()
              if line.strip() and not line.startswith("#")}
    print(f"tau cases: {sorted(files - resync)}, resync cases: {sorted(resync)}")
    assert files - resync == KNOWN
    assert files <= listed


@pytest.mark.parametrize("name, pileup", [("tau_cones_pu_off", 0), ("tau_cones_pu_on", 1)])
def test_every_cone_size_with_the_pileup_bit(name, pileup):
    case, _, _, builder = generate(name)
    for menu_name, menu in builder.menus.items():
        assert menu.tau_pu_enable == pileup
        crossings = under(name, menu_name)
        flags = set()
        visible = {code: 0 for code in (1, 2, 3) if code != menu.tau_cone}
        visible["pileup"] = 0
        for crossing in crossings:
            result = crossing.result
            assert result.taus_sent, f"{name}: crossing {crossing.index} sends no tau"
            flags |= {tau.iso for tau in result.taus_sent}
            if pileup:
                assert all(result.tau_pileup[tau.eta] > 0 for tau in result.taus_sent)
            for code in visible:
                if code != "pileup" and sent(rerun(crossing, case["instance"],
                                                   menu=with_fields(menu, tau_cone=code))) != sent(result):
                    visible[code] += 1
            flipped = with_fields(menu, tau_pu_enable=1 - pileup)
            if sent(rerun(crossing, case["instance"], menu=flipped)) != sent(result):
                visible["pileup"] += 1
        print(f"{name}: cone {menu.tau_cone_size}: isolation flags {sorted(flags)}, frames that change with "
              f"another cone code or pileup bit {visible}")
        assert flags == {False, True}
        assert all(count >= len(crossings) // 4 for count in visible.values())


def test_isolation_on_the_cut_and_one_lsb_either_side():
    name = "tau_iso_cut"
    case, _, _, builder = generate(name)
    for menu_name in ("low", "ring"):
        menu = builder.menus[menu_name]
        for crossing in under(name, menu_name):
            result = crossing.result
            rows, phis = np.nonzero(result.tau_seeds & (result.tau_et >= menu.tau_thr))
            assert len(rows) == 3
            margins = {isolation_margin(result, menu, row, phi): (int(row), int(phi)) for row, phi in zip(rows, phis)}
            assert sorted(margins) == [-1, 0, 1], f"{name}: crossing {crossing.index} margins {sorted(margins)}"
            positions = {(tau.eta, tau.phi): tau for tau in result.taus_sent}
            for margin, position in margins.items():
                if menu.tau_iso_only and margin > 0:
                    assert position not in positions
                else:
                    assert positions[position].iso == (margin <= 0)
            if menu.tau_pu_enable:
                assert all(result.tau_pileup[row] > 0 for row, _ in margins.values())
        print(f"{name}: menu {menu_name}: margins -1, 0 and +1 at {sorted(margins.values())}, "
              f"N_c = {menu.tau_cone_size}, ring pileup {menu.tau_pu_enable}, isolated only {menu.tau_iso_only}")


def test_halo_maximum_suppresses_the_core_seed_beside_it():
    name = "tau_halo_max"
    case, _, _, builder = generate(name)
    towers = deposits(case)
    pairs = []
    for halo in towers:
        if halo[1] in HALO_LEFT or halo[1] in HALO_RIGHT:
            beside = [core for core in towers if core[1] in (spec.CORE_FIRST, spec.CORE_FIRST + spec.CORE_COLS - 1)
                      and abs(core[0] - halo[0]) <= 1 and abs(core[1] - halo[1]) == 1]
            if beside:
                pairs.append((halo, max(beside, key=lambda core: core[2] + core[3])))
    assert len(pairs) >= 4
    for menu_name in builder.menus:
        for crossing in under(name, menu_name):
            et = crossing.result.et
            for (h_row, h_col, _, _), (c_row, c_col, _, _) in pairs:
                around = et[max(0, h_row - 1):h_row + 2, max(0, h_col - 1):h_col + 2]
                assert (around < et[h_row, h_col]).sum() == around.size - 1, f"halo ({h_row}, {h_col}) is no maximum"
                phi = c_col - spec.CORE_FIRST
                assert not crossing.result.tau_seeds[c_row, phi]
                em, had = crossing.em.copy(), crossing.had.copy()
                em[h_row, h_col] = had[h_row, h_col] = 0
                alone = rerun(crossing, case["instance"], em=em, had=had)
                assert alone.tau_cand_mask[c_row, phi], f"core ({c_row}, {phi}) is no tau without its halo tower"
    print(f"{name}: halo maxima and the core towers they suppress: {[(h[:2], c[:2]) for h, c in pairs]}")


def test_cones_reach_columns_0_and_23():
    name = "tau_cone_halo"
    case, _, _, builder = generate(name)
    instance = case["instance"]
    checked = set()
    for menu_name, menu in builder.menus.items():
        half = (menu.tau_cone_size - 1) // 2
        for crossing in under(name, menu_name):
            result = crossing.result
            for phi, edge, inner in ((0, 0, 1), (spec.CORE_COLS - 1, spec.NUM_COLS - 1, spec.NUM_COLS - 2)):
                taus = [tau for tau in result.taus_sent if tau.phi == phi]
                assert len(taus) == 1, f"{name}: crossing {crossing.index} has no tau at core phi {phi}"
                row = taus[0].eta
                rows = slice(max(0, row - half), row + half + 1)
                for column in (edge, inner):
                    energy = int(result.et[rows, column].sum())
                    inside = abs(column - (phi + spec.CORE_FIRST)) <= half
                    em, had = crossing.em.copy(), crossing.had.copy()
                    em[rows, column] = had[rows, column] = 0
                    without = rerun(crossing, instance, em=em, had=had)
                    lost = int(result.tau_cone[row, phi] - without.tau_cone[row, phi])
                    assert energy > 0
                    assert lost == (energy if inside else 0)
                    if column == edge and inside:
                        assert sent(without) != sent(result), "the edge column does not show in the frame"
                        checked.add((menu.tau_cone_size, column))
    print(f"{name}: edge columns that decide a frame: {sorted(checked)}")
    assert checked == {(9, 0), (9, spec.NUM_COLS - 1)}


def test_cones_clipped_at_eta_0_and_31():
    name = "tau_eta_edges"
    case, _, _, builder = generate(name)
    for menu_name, menu in builder.menus.items():
        assert menu.tau_pu_enable
        shown = {0: 0, spec.NUM_ROWS - 1: 0}
        for crossing in under(name, menu_name):
            result = crossing.result
            plain = rerun(crossing, case["instance"], menu=with_fields(menu, tau_pu_enable=0))
            for row in shown:
                assert result.tau_pileup[row] > 0
                taus = [tau for tau in result.taus_sent if tau.eta == row]
                assert taus, f"{name}: crossing {crossing.index} sends no tau at eta {row}"
                if any(plain.tau_iso[tau.eta, tau.phi] != tau.iso for tau in taus):
                    shown[row] += 1
        print(f"{name}: N_c = {menu.tau_cone_size}: crossings whose edge tau flag needs the ring pileup {shown}")
        assert all(count > 0 for count in shown.values())


@pytest.mark.parametrize("names, owner", list(PLATEAU_PAIRS.items()))
def test_plateau_across_instances_has_one_tau(names, owner):
    views = {}
    for name in names:
        case, _, prediction, _ = generate(name)
        views[case["instance"]] = (case, {crossing.index: crossing for crossing in computed(prediction)})
    (first, first_crossings), (second, second_crossings) = views.values()
    plateaus = {}
    for instance, (case, _) in views.items():
        for row, col, em, had in deposits(case):
            plateaus.setdefault(instance, {}).setdefault(row, []).append(col)
    common = sorted(set(first_crossings) & set(second_crossings))
    assert len(common) >= MIN_CROSSINGS
    for index in common:
        crossing = {first["instance"]: first_crossings[index], second["instance"]: second_crossings[index]}
        assert crossing[first["instance"]].menu == crossing[second["instance"]].menu
        shared = {}
        for instance, view in crossing.items():
            for col in range(spec.NUM_COLS):
                phi = (spec.CORE_COLS * instance + col - spec.CORE_FIRST) % spec.RING_PHI
                shared.setdefault(phi, []).append((view.em[:, col].tolist(), view.had[:, col].tolist()))
        overlap = [towers for towers in shared.values() if len(towers) == 2]
        assert len(overlap) == 2 * spec.HALO_COLS and all(a == b for a, b in overlap)
        for row in plateaus[owner]:
            seeds = []
            for instance, view in crossing.items():
                cols = plateaus[instance][row]
                assert len(cols) == 2 and view.result.et[row, cols[0]] == view.result.et[row, cols[1]] > 0
                seeds += [(instance, col) for col in cols if col - spec.CORE_FIRST in range(spec.CORE_COLS)
                          and view.result.tau_cand_mask[row, col - spec.CORE_FIRST]]
            assert len(seeds) == 1 and seeds[0][0] == owner, f"crossing {index} row {row}: taus {seeds}"
    print(f"{names}: one tau per plateau at instance {owner} in {len(common)} crossings")


@pytest.mark.parametrize("name", ["tau_saturated_inst0", "tau_saturated_inst3"])
def test_every_tower_saturated(name):
    case, _, _, builder = generate(name)
    instance = case["instance"]
    for menu_name in builder.menus:
        crossings = [crossing for crossing in under(name, menu_name)
                     if (crossing.em == spec.RAW_SATURATED).all() and (crossing.had == spec.RAW_SATURATED).all()]
        assert len(crossings) >= MIN_CROSSINGS
        for crossing in crossings:
            result = crossing.result
            assert result.tau_sat.all()
            seeds = list(zip(*np.nonzero(result.tau_seeds)))
            if instance == 0:
                assert seeds == [(0, 0)] and sent(result)[0][4]
            else:
                assert seeds == [] and not result.taus_sent
        print(f"{name}: menu {menu_name}: {len(crossings)} saturated crossings, seeds {seeds}")


def test_counts_with_more_candidates_than_slots():
    name = "tau_counts"
    _, _, _, builder = generate(name)
    counts = set()
    for menu_name, menu in builder.menus.items():
        crowded = 0
        for crossing in under(name, menu_name):
            candidates = int(crossing.result.tau_cand_mask.sum())
            assert len(crossing.result.taus_sent) == min(menu.tau_count, candidates)
            crowded += candidates > spec.TAU_SORT_K
        print(f"{name}: menu {menu_name}: {menu.tau_count} taus sent, "
              f"{crowded} crossings with more candidates than slots")
        assert crowded >= MIN_CROSSINGS
        counts.add(menu.tau_count)
    assert {0, spec.OUT_TAUS} <= counts


def test_switch_under_accepts_shows_cone_and_pileup_bit():
    name = "tau_switch_accepts"
    case, commands, prediction, builder = generate(name)
    contrast = case["menu_contrast"]
    assert len(contrast) == 1 and set(contrast[0]["fields"]) == {"tau_cone", "tau_pu_enable"}
    old, new = builder.menus[contrast[0]["from"]], builder.menus[contrast[0]["to"]]
    assert old.tau_cone != new.tau_cone and old.tau_pu_enable != new.tau_pu_enable
    marked = next(crossing for crossing in prediction.crossings if crossing.index == contrast[0]["crossing"])
    assert marked.menu_switch and marked.menu == new
    mask = (1 << 64) - 1
    frames = {tuple(word for beat in crossing.beats for word in (beat & mask, beat >> 64)): crossing.index
              for crossing in computed(prediction)}
    read = sorted(frames[tuple(event[1:])] for event in prediction.outputs.events if tuple(event[1:]) in frames)
    print(f"{name}: {len(prediction.outputs.events)} events read out crossings {read}")
    assert marked.index in read and marked.index - 1 in read
    assert prediction.outputs.figures["accepts"] >= 4 and case.get("busy_check")


def test_bad_links_inside_a_tau_cone():
    name = "tau_bad_links"
    case, commands, prediction, builder = generate(name)
    instance = case["instance"]
    sent_towers = [cmd for cmd in commands if cmd.kind == "X"]
    shown = []
    for crossing in under(name, "c9"):
        # Take the towers the links sent, because the model keeps zeros in the columns of bad links
        em, had = sent_towers[crossing.index].em, sent_towers[crossing.index].had
        if not crossing.bad_links:
            assert (em == crossing.em).all() and (had == crossing.had).all()
            continue
        half = (crossing.menu.tau_cone_size - 1) // 2
        bad = {col for col in range(spec.NUM_COLS) if (crossing.bad_links >> col) & 1}
        clean = rerun(crossing, instance, em=em, had=had, bad_links=0)
        for tau in clean.taus_sent:
            centre = tau.phi + spec.CORE_FIRST
            core = set(range(centre - 1, centre + 2))
            cone = set(range(centre - half, centre + half + 1))
            faulted = crossing.result.tau_iso[tau.eta, tau.phi]
            if bad & cone and not bad & core and faulted != tau.iso and sent(clean) != sent(crossing.result):
                shown.append((crossing.index, tau.eta, tau.phi, sorted(bad & cone)))
    print(f"{name}: bad cone columns that change the frame (crossing, eta, phi, columns): {shown}")
    assert len({entry[0] for entry in shown}) >= 4
    after = {crossing.index: crossing for crossing in computed(prediction)}
    for index in {entry[0] for entry in shown}:
        assert after[index + 1].bad_links == 0

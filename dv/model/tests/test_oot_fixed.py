# Out-of-time rejection in the models

import dataclasses

import numpy as np
import pytest

from model import compare, fixed, float_model, spec
from model.menu import REG_OOT_CFG, REG_OOT_THR, Menu

ROWS = spec.NUM_ROWS
COLS = spec.NUM_COLS


def empty():
    return np.zeros((ROWS, COLS), int), np.zeros((ROWS, COLS), int), np.zeros((ROWS, COLS), int)


def counts(result):
    return result.oot.flagged, result.oot.rejected, result.oot.rejected_et


def same_result(first, second):
    """Return the fields of two results that differ, the rejection's own fields left out."""
    differ = []
    for item in dataclasses.fields(fixed.Result):
        if item.name in ("flagged", "rejected", "oot"):
            continue
        a, b = getattr(first, item.name), getattr(second, item.name)
        if isinstance(a, np.ndarray):
            if not np.array_equal(a, b):
                differ.append(item.name)
        elif a != b:
            differ.append(item.name)
    return differ


# Menu fields
def test_menu_fields_reset_write_and_refuse():
    menu = Menu()
    assert (menu.oot_mode, menu.oot_thr) == (0, 0)
    assert menu.read(REG_OOT_CFG) == 0 and menu.read(REG_OOT_THR) == 0

    assert menu.write(REG_OOT_CFG, 0xFFFFFFF2) and menu.oot_mode == 2
    assert menu.write(REG_OOT_THR, 0xFFFF_C123) and menu.oot_thr == 0x0123
    assert menu.write(REG_OOT_THR, 0x3FFF) and menu.oot_thr == 16383
    assert menu.read(REG_OOT_CFG) == 2 and menu.read(REG_OOT_THR) == 16383

    # Mode 3 is refused and leaves the field as it was
    assert not menu.write(REG_OOT_CFG, 3)
    assert menu.oot_mode == 2
    print("OOT_CFG and OOT_THR written, read and refused")

    for fields in ({"oot_mode": 3}, {"oot_mode": -1}, {"oot_thr": 16384}, {"oot_thr": -1}):
        with pytest.raises(ValueError):
            Menu(**fields)
    Menu(oot_mode=2, oot_thr=16383)


def test_menu_change_writes_the_new_registers():
    writes = Menu(oot_mode=1, oot_thr=700).writes_from(Menu())
    assert (REG_OOT_CFG, 1) in writes and (REG_OOT_THR, 700) in writes
    assert len(writes) == 2
    assert Menu(oot_thr=5).writes_from(Menu(oot_thr=5)) == []


# Modes
@pytest.mark.parametrize("mode, expected", [(0, (2, 0, 0)), (1, (2, 1, 32)), (2, (2, 2, 192))])
def test_each_mode(mode, expected):
    em, had, timing = empty()
    # ET 16 + 16 = 32, exact 1024 < 3200, and ET 160, exact 5120
    em[10, 6], had[10, 6] = 1, 1
    em[10, 12] = 10
    timing[10, 6] = timing[10, 12] = 1
    result = fixed.run(em, had, Menu(oot_mode=mode, oot_thr=100), 2, timing=timing)
    assert counts(result) == expected
    assert result.et[10, 6] == (0 if mode else 32)
    assert result.et[10, 12] == (0 if mode == 2 else 160)
    print(f"mode {mode}: flagged, rejected, rejected ET = {counts(result)}")


def test_no_timing_means_nothing_flagged():
    em = np.full((ROWS, COLS), 3)
    result = fixed.run(em, em, Menu(oot_mode=2), 1)
    assert counts(result) == (0, 0, 0) and (result.et == 96).all()


def test_threshold_compares_the_exact_parts():
    em, had, timing = empty()
    menu = Menu(oot_mode=1, oot_thr=100, em_gain=[700] * 32, em_offset=[-300] * 32,
                had_gain=[300] * 32, had_offset=[-301] * 32)

    # EM 5 x 700 - 300 = 3200 and HAD 300 - 301 < 0: exactly 32 x 100, kept
    em[7, 8], had[7, 8] = 5, 1

    # EM 1100 and HAD 2099 give 3199, rejected, though the rounded parts 34 + 66 reach 100
    em[7, 9], had[7, 9] = 2, 8
    timing[7, 8] = timing[7, 9] = 1

    result = fixed.run(em, had, menu, 0, timing=timing)
    assert result.et[7, 8] == 100 and not result.rejected[7, 8]
    assert result.et[7, 9] == 0 and result.rejected[7, 9]
    assert counts(result) == (2, 1, 100)
    assert float_model.rejected(em, had, menu, timing=timing)[7].tolist() == result.rejected[7].tolist()
    print("on the threshold kept, 1/1024 GeV below rejected")


def test_saturated_tower_is_flagged_but_kept():
    em, had, timing = empty()
    em[4, 10] = 255
    had[4, 10] = 2
    timing[4, 10] = 1
    result = fixed.run(em, had, Menu(oot_mode=2), 3, timing=timing)
    assert counts(result) == (1, 0, 0)
    assert result.em[4, 10] == 8191 and result.had[4, 10] == 32 and result.sat[4, 10]


def test_hot_tower_and_bad_link_are_never_flagged():
    em, had, timing = empty()
    hot = [0] * 24
    hot[9] = 1 << 6
    em[6, 9] = 20
    timing[6, 9] = 1

    # Link 14 is bad: its towers and timing bits are ignored
    em[:, 14] = 20
    timing[:, 14] = 1
    result = fixed.run(em, had, Menu(oot_mode=2, hot_mask=hot), 1, bad_links=1 << 14, timing=timing)
    assert counts(result) == (0, 0, 0)
    assert not result.flagged.any() and not result.rejected.any()
    assert float_model.rejected(em, had, Menu(oot_mode=2, hot_mask=hot), 1 << 14, timing).sum() == 0


def test_rejected_tower_counts_as_a_zero_tower_in_the_density():
    em, had, timing = empty()
    menu = Menu(oot_mode=1, oot_thr=400, pu_enable=1, pu_thr=20)

    # Row 12: 15 core towers of ET 16 below PU_THR and one of ET 320 above it
    em[12, 4:20] = 1
    em[12, 10] = 20
    em[13, 9] = 100
    timing[12, 10] = 1
    result = fixed.run(em, had, menu, 2, timing=timing)

    # 16 towers below, S = 240, rho = 240 x 65536 / 2^12 = 3840, not 240 x 69905 / 2^12 = 4096
    assert result.below[12, 10] and result.rho[12] == 3840
    assert fixed.run(em, had, menu, 2).rho[12] == 4096

    # Jet at row 13, phi 5: W = 1600 + 16 + 16, PU = round(3 x 3840 / 256) = 45
    jet = [jet for jet in result.jet_cands if (jet.eta, jet.phi) == (13, 5)]
    assert jet and jet[0].et == 1632 - 45

    zeroed = em.copy()
    zeroed[12, 10] = 0
    plain = fixed.run(zeroed, had, menu, 2)
    assert same_result(result, plain) == []
    assert counts(result) == (1, 1, 320)
    print(f"row 12 density {result.rho[12]}, {len(result.jet_cands)} jets as with the tower zeroed")


def test_rejected_tower_below_is_clear_without_pileup_threshold():
    em, had, timing = empty()
    em[5, 5] = 30
    timing[5, 5] = 1
    result = fixed.run(em, had, Menu(oot_mode=2), 0, timing=timing)
    assert not result.below[5, 5] and result.et[5, 5] == 0


def test_rejected_halo_tower_changes_a_core_jet_but_no_count():
    em, had, timing = empty()
    em[20, 4] = 50
    em[20, 3] = 10
    timing[20, 3] = 1
    kept = fixed.run(em, had, Menu(), 4, timing=timing)
    rejected = fixed.run(em, had, Menu(oot_mode=2), 4, timing=timing)
    assert [(jet.eta, jet.phi, jet.et) for jet in kept.jet_cands] == [(20, 0, 960)]
    assert [(jet.eta, jet.phi, jet.et) for jet in rejected.jet_cands] == [(20, 0, 800)]
    assert rejected.rejected[20, 3] and counts(rejected) == (0, 0, 0)
    assert fixed.frame_beats(rejected, 0, 4, 0, 0, True, False, 0)[9] == 0


def test_counts_cover_the_core_only():
    em, had, timing = empty()
    em[:, :] = 7
    em[0:10, 4] = 1
    had[:, 19] = 3
    em[:, 19] = 0
    timing[0:10, 4] = 1
    timing[:, 19] = 1
    timing[:, 2] = timing[:, 3] = timing[:, 20] = timing[:, 23] = 1
    result = fixed.run(em, had, Menu(oot_mode=2), 5, timing=timing)

    # 10 towers of ET 16 in column 4 and 32 of ET 48 in column 19
    assert counts(result) == (42, 42, 10 * 16 + 32 * 48)
    assert result.rejected[:, 2].all() and result.rejected[:, 23].all()


# Beat 9
def test_beat_nine_layout():
    em, had, timing = empty()
    em[10, 6], had[10, 6] = 1, 1
    em[10, 12] = 10
    timing[10, 6] = timing[10, 12] = 1
    result = fixed.run(em, had, Menu(oot_mode=1, oot_thr=100), 2, timing=timing)
    beats = fixed.frame_beats(result, 0, 2, 0, 0, True, False, 0)

    # Flagged 2 in bits 9:0, rejected 1 in 25:16, ET 32 in 54:32
    assert beats[9] == 0x20_0001_0002


def test_beat_nine_at_full_counts():
    menu = Menu(oot_mode=2, em_gain=[2047] * 32, had_gain=[2047] * 32)
    em = np.full((ROWS, COLS), 254)
    timing = np.ones((ROWS, COLS), int)
    result = fixed.run(em, em, menu, 0, timing=timing)
    beats = fixed.frame_beats(result, 0, 0, 0, 0, True, False, 0)

    # 512 towers of ET 8191 + 8191, sum 8387584 = 0x7FFC00 fits 23 bits
    assert counts(result) == (512, 512, 8387584)
    assert beats[9] == 0x7F_FC00_0200_0200
    assert beats[9] >> 55 == 0


def test_compare_names_the_beat_nine_fields():
    text = compare.describe_beat(9, 0x20_0001_0002, 0x20_0002_0002 | (1 << 12))
    assert "out-of-time rejected 1 != 2" in text and "reserved bits" in text
    assert "flagged" not in text


# Both models and the zero tower
def random_crossing(rng):
    em = np.where(rng.random((ROWS, COLS)) < 0.7, rng.integers(0, 12, (ROWS, COLS)), rng.integers(0, 256, (ROWS, COLS)))
    had = np.where(rng.random((ROWS, COLS)) < 0.8, rng.integers(0, 8, (ROWS, COLS)), rng.integers(0, 256, (ROWS, COLS)))
    em[rng.random((ROWS, COLS)) < 0.02] = 255
    timing = (rng.random((ROWS, COLS)) < 0.3).astype(int)
    hot = [int(value) for value in rng.integers(0, 1 << 32, COLS) & rng.integers(0, 1 << 32, COLS)
           & rng.integers(0, 1 << 32, COLS)]
    bad_links = int(rng.integers(0, 1 << 24)) & int(rng.integers(0, 1 << 24)) & int(rng.integers(0, 1 << 24))
    return em, had, timing, hot, bad_links


def test_float_model_rejects_the_same_towers():
    rng = np.random.default_rng(2027)
    totals = [0, 0]
    for crossing in range(30):
        em, had, timing, hot, bad_links = random_crossing(rng)
        menu = Menu(oot_mode=int(rng.integers(0, 3)), oot_thr=int(rng.integers(0, 300)), hot_mask=hot,
                    em_gain=rng.integers(0, 2048, 32).tolist(), em_offset=rng.integers(-8192, 8192, 32).tolist(),
                    had_gain=rng.integers(0, 2048, 32).tolist(), had_offset=rng.integers(-2000, 2000, 32).tolist())
        result = fixed.run(em, had, menu, crossing % 6, bad_links, timing=timing)
        floating = float_model.rejected(em, had, menu, bad_links, timing)
        assert np.array_equal(floating, result.rejected), f"crossing {crossing}"
        et, _ = float_model.towers(em, had, menu, bad_links, timing)
        assert not et[result.rejected].any()
        totals[0] += int(result.rejected.sum())
        totals[1] += int((result.flagged & ~result.rejected).sum())
    assert totals[0] > 500 and totals[1] > 500
    print(f"30 crossings: {totals[0]} towers rejected and {totals[1]} flagged and kept by both models")


@pytest.mark.parametrize("mode", [1, 2])
def test_rejected_tower_equals_a_raw_zero_tower(mode):
    rng = np.random.default_rng(40 + mode)
    for crossing in range(4):
        em, had, timing, hot, bad_links = random_crossing(rng)
        menu = Menu(oot_mode=mode, oot_thr=150, pu_enable=1, pu_thr=60, jet_size=1, tau_cone=2, tau_pu_enable=1,
                    tau_iso_cut=40, hot_mask=hot, em_gain=rng.integers(300, 900, 32).tolist(),
                    em_offset=rng.integers(-400, 1, 32).tolist(), had_gain=rng.integers(300, 900, 32).tolist(),
                    had_offset=rng.integers(-400, 1, 32).tolist(), lrj_subjet_thr=100, lrj_cut=60)
        instance = crossing % 6
        result = fixed.run(em, had, menu, instance, bad_links, timing=timing)
        assert result.rejected.any()

        # Offsets of at most zero make a raw zero a zero tower
        zero_em = np.where(result.rejected, 0, em)
        zero_had = np.where(result.rejected, 0, had)
        plain = fixed.run(zero_em, zero_had, menu, instance, bad_links)
        assert same_result(result, plain) == [], f"crossing {crossing}"
        assert result.jet_cands and result.taus_sorted
    print(f"mode {mode}: 4 crossings with rejected towers match the crossings with those towers zeroed")

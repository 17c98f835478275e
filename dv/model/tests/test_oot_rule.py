# Out-of-time rejection rule in plain loops

import numpy as np
import pytest

from model import fixed, spec
from model.menu import Menu

ROWS, COLS = spec.NUM_ROWS, spec.NUM_COLS
CORE_COLS = range(spec.CORE_FIRST, spec.CORE_FIRST + spec.CORE_COLS)
FULL = spec.CAL_FULL_SCALE
RANDOM_CROSSINGS = 300


def part(raw, gain, offset):
    """Calibrated value, exact value and saturation of one part."""
    if raw == spec.RAW_SATURATED:
        return FULL, FULL * 32, True
    v = raw * gain + offset
    exact = min(max(v, 0), FULL * 32)
    value = 0 if v < 0 else min(FULL, (v + 16) >> 5)
    return value, exact, False


def reference(raw_em, raw_had, timing, menu, bad_links=0):
    """Towers after rejection and the counts of beat 9, one tower at a time."""
    towers = {}
    flagged = rejected = rejected_et = 0
    for row in range(ROWS):
        for col in range(COLS):
            em, em_exact, em_sat = part(int(raw_em[row][col]), menu.em_gain[row], menu.em_offset[row])
            had, had_exact, had_sat = part(int(raw_had[row][col]), menu.had_gain[row], menu.had_offset[row])
            saturated = em_sat or had_sat
            below = em_exact + had_exact < 32 * menu.pu_thr
            exact = em_exact + had_exact
            hot = (menu.hot_mask[col] >> row) & 1
            bad = (bad_links >> col) & 1
            bit = 0 if bad else int(timing[row][col])
            if hot or bad:
                em = had = exact = 0
                saturated = below = False
            is_flagged = bit == 1 and not hot
            if menu.oot_mode == 1:
                selected = em_exact + had_exact < 32 * menu.oot_thr
            else:
                selected = menu.oot_mode == 2
            is_rejected = is_flagged and not saturated and selected
            if col in CORE_COLS:
                flagged += is_flagged
                rejected += is_rejected
                if is_rejected:
                    rejected_et += em + had
            if is_rejected:
                em = had = exact = 0
                saturated = False
                below = 0 < 32 * menu.pu_thr
            towers[row, col] = (em, had, saturated, below, exact)
    return towers, flagged, rejected, rejected_et


def beat9(flagged, rejected, rejected_et):
    return flagged | (rejected << 16) | (rejected_et << 32)


def model(raw_em, raw_had, timing, menu, instance, bad_links=0):
    result = fixed.run(np.asarray(raw_em), np.asarray(raw_had), menu, instance, bad_links,
                       timing=np.asarray(timing, dtype=bool))
    beats = fixed.frame_beats(result, 0, instance, menu.menu_id, bad_links, True, False, 0)
    return result, beats


def model_towers(result):
    return {(row, col): (int(result.em[row, col]), int(result.had[row, col]), bool(result.sat[row, col]),
                         bool(result.below[row, col]), int(result.exact[row, col]))
            for row in range(ROWS) for col in range(COLS)}


def fields(beat):
    return beat & 0x3FF, (beat >> 16) & 0x3FF, (beat >> 32) & ((1 << 23) - 1)


def blank():
    return np.zeros((ROWS, COLS), dtype=np.int64), np.zeros((ROWS, COLS), dtype=np.int64), \
        np.zeros((ROWS, COLS), dtype=np.int64)


# Random crossings
def random_menu(rng):
    menu = Menu()
    menu.em_gain = [int(g) for g in rng.integers(200, 2048, ROWS)]
    menu.had_gain = [int(g) for g in rng.integers(200, 2048, ROWS)]
    menu.em_offset = [int(o) for o in rng.integers(-8192, 8192, ROWS)]
    menu.had_offset = [int(o) for o in rng.integers(-8192, 8192, ROWS)]
    menu.hot_mask = [int(m) for m in rng.integers(0, 1 << 32, COLS, dtype=np.uint64)
                     & rng.integers(0, 1 << 32, COLS, dtype=np.uint64)
                     & rng.integers(0, 1 << 32, COLS, dtype=np.uint64)]
    menu.pu_thr = int(rng.choice([0, 1, int(rng.integers(0, 400))]))
    menu.pu_enable = int(rng.integers(2))
    menu.jet_size = int(rng.integers(4))
    menu.oot_mode = int(rng.integers(3))
    return menu


def random_crossing(rng):
    em = rng.integers(0, 60, (ROWS, COLS))
    had = rng.integers(0, 60, (ROWS, COLS))
    for _ in range(int(rng.integers(0, 30))):
        row, col = int(rng.integers(ROWS)), int(rng.integers(COLS))
        em[row, col], had[row, col] = rng.integers(0, 256, 2)
    for _ in range(int(rng.integers(0, 25))):
        row, col, kind = int(rng.integers(ROWS)), int(rng.integers(COLS)), int(rng.integers(3))
        if kind != 1:
            em[row, col] = spec.RAW_SATURATED
        if kind != 0:
            had[row, col] = spec.RAW_SATURATED
    timing = (rng.random((ROWS, COLS)) < rng.uniform(0.05, 0.95)).astype(np.int64)
    bad_links = 0
    for link in rng.choice(COLS, int(rng.integers(0, 4)), replace=False):
        bad_links |= 1 << int(link)
    return em, had, timing, bad_links


def place_on_the_edge(rng, em, had, timing, menu):
    """Set a flagged tower, its row's EM offset and OOT_THR so that its exact ET is 32 * OOT_THR or one less."""
    row, col = int(rng.integers(ROWS)), int(rng.integers(COLS))
    em[row, col], had[row, col], timing[row, col] = int(rng.integers(1, 120)), int(rng.integers(0, 120)), 1
    had_exact = part(int(had[row, col]), menu.had_gain[row], menu.had_offset[row])[1]
    base = int(em[row, col]) * menu.em_gain[row] + had_exact
    menu.oot_thr = base // 32
    menu.em_offset[row] = 32 * menu.oot_thr - int(rng.integers(2)) - base


def test_random_crossings_against_the_model():
    rng = np.random.default_rng(9321)
    totals = {"flagged": 0, "rejected": 0, "edges": 0, "saturated kept": 0}
    for index in range(RANDOM_CROSSINGS):
        menu = random_menu(rng)
        em, had, timing, bad_links = random_crossing(rng)
        menu.oot_thr = int(rng.integers(16384))
        if rng.integers(4):
            place_on_the_edge(rng, em, had, timing, menu)
        instance = int(rng.integers(spec.NUM_INSTANCES))
        towers, flagged, rejected, rejected_et = reference(em, had, timing, menu, bad_links)
        result, beats = model(em, had, timing, menu, instance, bad_links)
        assert model_towers(result) == towers, f"crossing {index}: towers differ"
        assert fields(beats[9]) == (flagged, rejected, rejected_et), f"crossing {index}: beat 9 differs"
        assert beats[9] == beat9(flagged, rejected, rejected_et)
        totals["flagged"] += flagged
        totals["rejected"] += rejected
        for row in range(ROWS):
            for col in range(COLS):
                exact = part(int(em[row, col]), menu.em_gain[row], menu.em_offset[row])[1] \
                    + part(int(had[row, col]), menu.had_gain[row], menu.had_offset[row])[1]
                totals["edges"] += bool(menu.oot_mode == 1 and timing[row, col] and not (bad_links >> col) & 1
                                        and exact - 32 * menu.oot_thr in (-1, 0))
                totals["saturated kept"] += bool(menu.oot_mode and timing[row, col] and towers[row, col][2])
    print(f"{RANDOM_CROSSINGS} random crossings: {totals}")
    assert totals["rejected"] > 1000 and totals["flagged"] > totals["rejected"]
    assert totals["edges"] >= 50 and totals["saturated kept"] >= 50


def test_rejected_tower_is_a_zero_tower_downstream():
    """The frame of a crossing with rejection equals that of the reference towers fed without it."""
    rng = np.random.default_rng(9322)
    changed = 0
    for index in range(40):
        menu = random_menu(rng)
        menu.pu_enable = 1
        menu.oot_mode = int(rng.integers(1, 3))
        menu.oot_thr = int(rng.integers(0, 2000))
        em, had, timing, bad_links = random_crossing(rng)
        instance = int(rng.integers(spec.NUM_INSTANCES))
        towers = reference(em, had, timing, menu, bad_links)[0]
        _, beats = model(em, had, timing, menu, instance, bad_links)
        shaped = [np.array([[towers[row, col][k] for col in range(COLS)] for row in range(ROWS)])
                  for k in range(5)]
        # Feed the reference towers in place of the model's calibration, with no timing bit
        original = fixed.calibrate_towers
        try:
            fixed.calibrate_towers = lambda *args, **kwargs: (shaped[0], shaped[1], shaped[2].astype(bool),
                                                               shaped[3].astype(bool), shaped[4])
            plain = fixed.run(em, had, menu, instance, bad_links)
        finally:
            fixed.calibrate_towers = original
        plain_beats = fixed.frame_beats(plain, 0, instance, menu.menu_id, bad_links, True, False, 0)
        assert plain_beats[:9] == beats[:9], f"crossing {index}: frame differs from the zero towers"
        unrejected, _ = model(em, had, np.zeros_like(timing), menu, instance, bad_links)
        if fixed.frame_beats(unrejected, 0, instance, menu.menu_id, bad_links, True, False, 0)[:9] != beats[:9]:
            changed += 1
    print(f"rejection changed beats 0 to 8 in {changed} of 40 crossings")
    assert changed >= 30


# Worked examples
def single(em_count, had_count, menu, row=10, col=8, bit=1, bad_links=0, instance=2):
    em, had, timing = blank()
    em[row, col], had[row, col], timing[row, col] = em_count, had_count, bit
    towers, *counts = reference(em, had, timing, menu, bad_links)
    result, beats = model(em, had, timing, menu, instance, bad_links)
    assert fields(beats[9]) == tuple(counts)
    assert model_towers(result)[row, col] == towers[row, col]
    return towers[row, col][:4], tuple(counts)


def test_on_the_threshold_kept_and_one_below_rejected():
    # 20 + 12 counts at unit gain is 32 * 512 exactly
    menu = Menu(oot_mode=1, oot_thr=512)
    assert single(20, 12, menu) == ((320, 192, False, False), (1, 0, 0))
    menu.oot_thr = 513
    assert single(20, 12, menu) == ((0, 0, False, False), (1, 1, 512))

    # One exact unit below: the rounded ET is still 512, but the tower is rejected
    menu = Menu(oot_mode=1, oot_thr=512, em_offset=[-1] * ROWS)
    assert single(20, 12, menu) == ((0, 0, False, False), (1, 1, 320 + 192))
    menu = Menu(oot_mode=1, oot_thr=512, had_offset=[1] * ROWS)
    assert single(0, 32, menu) == ((0, 512, False, False), (1, 0, 0))
    print("32 x 512 kept, 32 x 512 - 1 rejected with rounded ET 512, 32 x 512 + 1 kept")


def test_modes_and_threshold_zero():
    menu = Menu(oot_mode=0, oot_thr=16383)
    assert single(40, 40, menu) == ((640, 640, False, False), (1, 0, 0))
    menu = Menu(oot_mode=2)
    assert single(40, 40, menu) == ((0, 0, False, False), (1, 1, 1280))

    # Mode 1 at OOT_THR = 0 never rejects, at 1 a tower of exact ET 0 is rejected with ET 0
    menu = Menu(oot_mode=1, oot_thr=0, em_offset=[-100] * ROWS)
    assert single(0, 0, menu) == ((0, 0, False, False), (1, 0, 0))
    menu.oot_thr = 1
    assert single(0, 0, menu) == ((0, 0, False, False), (1, 1, 0))
    print("mode 0 keeps, mode 2 rejects, mode 1 at OOT_THR 0 keeps a zero tower and at 1 rejects it")


def test_saturated_never_rejected():
    menu = Menu(oot_mode=1, oot_thr=16383)
    assert single(255, 0, menu) == ((FULL, 0, True, False), (1, 0, 0))
    assert single(0, 255, menu) == ((0, FULL, True, False), (1, 0, 0))
    menu.oot_mode = 2
    assert single(255, 255, menu) == ((FULL, FULL, True, False), (1, 0, 0))

    # Clamped at full scale without saturation: 254 x 1100 is above 8191 x 32
    menu = Menu(oot_mode=2, em_gain=[1100] * ROWS, had_gain=[1100] * ROWS)
    assert single(254, 254, menu) == ((0, 0, False, False), (1, 1, 2 * FULL))
    print("saturated parts kept, clamped parts rejected")


def test_below_flag_of_a_rejected_tower():
    # 10 GeV is above PU_THR = 3 GeV, so only rejection makes it a below tower
    menu = Menu(oot_mode=2, pu_thr=96)
    assert single(20, 20, menu) == ((0, 0, False, True), (1, 1, 640))
    menu.pu_thr = 0
    assert single(20, 20, menu) == ((0, 0, False, False), (1, 1, 640))
    menu.oot_mode = 0
    menu.pu_thr = 96
    assert single(20, 20, menu) == ((320, 320, False, False), (1, 0, 0))


def test_masked_bad_and_halo_towers():
    hot = [0] * COLS
    hot[8] = 1 << 10
    menu = Menu(oot_mode=2, hot_mask=hot, pu_thr=96)
    assert single(30, 30, menu) == ((0, 0, False, False), (0, 0, 0))
    menu = Menu(oot_mode=2, pu_thr=96)
    assert single(30, 30, menu, bad_links=1 << 8) == ((0, 0, False, False), (0, 0, 0))

    # A halo tower is rejected but not counted
    for col in (0, 3, 20, 23):
        assert single(30, 30, menu, col=col) == ((0, 0, False, True), (0, 0, 0))
    assert single(30, 30, menu, col=4) == ((0, 0, False, True), (1, 1, 960))
    assert single(30, 30, menu, col=19) == ((0, 0, False, True), (1, 1, 960))
    print("hot and bad towers not flagged, halo towers rejected and not counted")


def test_full_counts_fit_their_fields():
    em, had, timing = blank()
    em[:], had[:], timing[:] = 254, 254, 1
    menu = Menu(oot_mode=2, em_gain=[2047] * ROWS, had_gain=[2047] * ROWS)
    _, beats = model(em, had, timing, menu, 0)
    expected = (512, 512, 512 * 2 * FULL)
    assert fields(beats[9]) == expected == reference(em, had, timing, menu)[1:]
    assert beats[9] == 512 | (512 << 16) | ((512 * 2 * FULL) << 32)
    assert beats[9] >> 55 == 0 and (beats[9] >> 10) & 0x3F == 0 and (beats[9] >> 26) & 0x3F == 0
    print(f"every core tower rejected at full scale: beat 9 {beats[9]:#x}")


@pytest.mark.parametrize("mode", [0, 1, 2])
def test_no_timing_bit_changes_nothing(mode):
    rng = np.random.default_rng(9330 + mode)
    menu = random_menu(rng)
    menu.oot_mode, menu.oot_thr = mode, 16383
    em, had, _, bad_links = random_crossing(rng)
    timing = np.zeros((ROWS, COLS), dtype=np.int64)
    _, beats = model(em, had, timing, menu, 1, bad_links)
    plain = fixed.run(em, had, menu, 1, bad_links)
    assert beats == fixed.frame_beats(plain, 0, 1, menu.menu_id, bad_links, True, False, 0)
    assert beats[9] == 0

# Window sums and seeds against SciPy

import numpy as np
import pytest
from scipy import ndimage

from model import fixed, spec
from model.menu import Menu

CORE = slice(spec.CORE_FIRST, spec.CORE_FIRST + spec.CORE_COLS)


def half_footprints(size):
    half = (size - 1) // 2
    before = np.zeros((size, size), dtype=bool)
    after = np.zeros((size, size), dtype=bool)
    for dr in range(-half, half + 1):
        for dc in range(-half, half + 1):
            if dr == 0 and dc == 0:
                continue
            if dr < 0 or (dr == 0 and dc < 0):
                before[dr + half, dc + half] = True
            else:
                after[dr + half, dc + half] = True
    return before, after


def random_et(rng, high):
    et = rng.integers(0, high, size=(spec.NUM_ROWS, spec.NUM_COLS))
    # Break any row that is flat, so the instance-0 row rule stays out of the comparison
    for row in range(spec.NUM_ROWS):
        if (et[row] == et[row, 0]).all():
            et[row, 0] += 1
    return et


@pytest.mark.parametrize("size", [3, 5, 7, 9])
def test_window_sums_match_correlate(size):
    rng = np.random.default_rng(size)
    for trial in range(25):
        et = rng.integers(0, 16383, size=(spec.NUM_ROWS, spec.NUM_COLS))
        ours = fixed.window_sum(et, size)
        reference = ndimage.correlate(et, np.ones((size, size), dtype=np.int64), mode="constant", cval=0)
        # Core windows never reach past column 0 or 23, so no phi padding is involved
        assert spec.CORE_FIRST - (size - 1) // 2 >= 0
        assert np.array_equal(ours, reference[:, CORE]), trial
    print(f"N = {size}: 25 random crossings match scipy.ndimage.correlate")


def exact_part(raw, gain, offset):
    value = raw * np.asarray(gain)[:, None] + np.asarray(offset)[:, None]
    full = spec.CAL_FULL_SCALE * 32
    return np.where(raw == spec.RAW_SATURATED, full, np.clip(value, 0, full))


@pytest.mark.parametrize("size", [3, 5, 7, 9])
def test_jet_window_sums_are_exact_sums_rounded_once(size):
    rng = np.random.default_rng(20 + size)
    kernel = np.ones((size, size), dtype=np.int64)
    half_lsb = 0
    for trial in range(25):
        exact = rng.integers(0, 2 * spec.CAL_FULL_SCALE * 32 + 1, size=(spec.NUM_ROWS, spec.NUM_COLS))
        total = ndimage.correlate(exact, kernel, mode="constant", cval=0)[:, CORE]
        assert np.array_equal(fixed.jet_window_sum(exact, size), (total + 16) // 32), trial
        half_lsb += int((total % 32 == 16).sum())

    # Run the whole path on raw towers, with offsets that leave fractions of an LSB
    for trial in range(25):
        em = rng.integers(0, 256, size=(spec.NUM_ROWS, spec.NUM_COLS))
        had = rng.integers(0, 256, size=(spec.NUM_ROWS, spec.NUM_COLS))
        menu = Menu(jet_size=(size - 3) // 2,
                    em_gain=[int(g) for g in rng.integers(400, 700, 32)],
                    had_gain=[int(g) for g in rng.integers(400, 700, 32)],
                    em_offset=[int(o) for o in rng.integers(-64, 64, 32)],
                    had_offset=[int(o) for o in rng.integers(-64, 64, 32)])
        exact = exact_part(em, menu.em_gain, menu.em_offset) + exact_part(had, menu.had_gain, menu.had_offset)
        result = fixed.run(em, had, menu, 1)
        assert np.array_equal(result.exact, exact), trial
        total = ndimage.correlate(exact, kernel, mode="constant", cval=0)[:, CORE]
        assert np.array_equal(result.wsum, (total + 16) // 32), trial
        assert np.array_equal(result.jet_et, result.wsum), trial
    print(f"N = {size}: 50 crossings match scipy.ndimage.correlate of the exact tower ET rounded once, "
          f"{half_lsb} sums exactly half an LSB over")
    assert half_lsb > 0


@pytest.mark.parametrize("size", [3, 5, 7, 9])
@pytest.mark.parametrize("instance", [0, 3])
def test_seeds_match_maximum_filter(size, instance):
    rng = np.random.default_rng(100 * size + instance)
    before, after = half_footprints(size)
    seeds = 0
    for trial in range(40):
        et = random_et(rng, 4 if trial % 2 else 60)
        strict = ndimage.maximum_filter(et, footprint=before, mode="constant", cval=0)
        loose = ndimage.maximum_filter(et, footprint=after, mode="constant", cval=0)
        centre = et[:, CORE]
        reference = (centre > strict[:, CORE]) & (centre >= loose[:, CORE]) & (centre > 0)
        ours = fixed.local_max(et, size, instance) & (centre > 0)
        assert np.array_equal(ours, reference), trial
        seeds += int(reference.sum())
    print(f"N = {size}, instance {instance}: {seeds} seeds agree with maximum_filter")


def test_jet_seeds_through_the_whole_path():
    rng = np.random.default_rng(5)
    before, after = half_footprints(7)
    for trial in range(20):
        em = rng.integers(0, 6, size=(32, 24))
        had = rng.integers(0, 6, size=(32, 24))
        menu = Menu(jet_size=2, jet_seed_thr=64)
        result = fixed.run(em, had, menu, 4)
        et = result.et
        strict = ndimage.maximum_filter(et, footprint=before, mode="constant", cval=0)
        loose = ndimage.maximum_filter(et, footprint=after, mode="constant", cval=0)
        centre = et[:, CORE]
        reference = (centre > strict[:, CORE]) & (centre >= loose[:, CORE]) & (centre > 0) & (centre >= 64)
        assert np.array_equal(result.jet_seeds, reference)
        assert {(j.eta, j.phi) for j in result.jet_cands} == set(zip(*np.nonzero(reference)))


# Tau cone sums and seeds
@pytest.mark.parametrize("cone_code", [1, 2, 3])
def test_tau_cone_sums_match_correlate(cone_code):
    rng = np.random.default_rng(40 + cone_code)
    cone = spec.window_size(cone_code)
    kernel = np.ones((cone, cone), dtype=np.int64)
    for trial in range(20):
        em = rng.integers(0, 255, size=(spec.NUM_ROWS, spec.NUM_COLS))
        had = rng.integers(0, 255, size=(spec.NUM_ROWS, spec.NUM_COLS))
        result = fixed.run(em, had, Menu(tau_cone=cone_code), 2)
        cones = ndimage.correlate(result.et, kernel, mode="constant", cval=0)[:, CORE]
        cores = ndimage.correlate(result.et, np.ones((3, 3), dtype=np.int64), mode="constant", cval=0)[:, CORE]
        assert np.array_equal(result.tau_cone, cones), trial
        assert np.array_equal(result.tau_et, cores), trial
    print(f"N_c = {cone}: 20 random crossings match scipy.ndimage.correlate")


@pytest.mark.parametrize("instance", [0, 5])
def test_tau_seeds_are_at_least_the_three_by_three_maximum(instance):
    rng = np.random.default_rng(60 + instance)
    seeds = 0
    for trial in range(30):
        em = rng.integers(0, 4 if trial % 2 else 40, size=(spec.NUM_ROWS, spec.NUM_COLS))
        had = rng.integers(0, 3, size=(spec.NUM_ROWS, spec.NUM_COLS))
        result = fixed.run(em, had, Menu(tau_seed_thr=16), instance)
        largest = ndimage.maximum_filter(result.et, size=3, mode="constant", cval=0)[:, CORE]
        centre = result.et[:, CORE]
        assert (centre[result.tau_seeds] >= largest[result.tau_seeds]).all(), trial
        assert (centre[result.tau_seeds] >= 16).all()
        seeds += int(result.tau_seeds.sum())
    print(f"instance {instance}: {seeds} tau seeds, each at least its 3 x 3 maximum")
    assert seeds > 0


@pytest.mark.parametrize("instance", [0, 3])
def test_tau_seeds_with_distinct_towers_match_maximum_filter(instance):
    rng = np.random.default_rng(80 + instance)
    for trial in range(20):
        em = np.zeros((spec.NUM_ROWS, spec.NUM_COLS), dtype=np.int64)
        for row in range(spec.NUM_ROWS):
            em[row] = rng.permutation(255)[:spec.NUM_COLS]
        menu = Menu(em_gain=[1024] * 32, em_offset=[32 * row for row in range(32)], tau_seed_thr=2000)
        result = fixed.run(em, np.zeros_like(em), menu, instance)
        assert len(np.unique(result.et)) == result.et.size
        largest = ndimage.maximum_filter(result.et, size=3, mode="constant", cval=0)[:, CORE]
        centre = result.et[:, CORE]
        reference = (centre == largest) & (centre >= 2000)
        assert np.array_equal(result.tau_seeds, reference), trial
    print(f"instance {instance}: 20 crossings of distinct towers match maximum_filter")

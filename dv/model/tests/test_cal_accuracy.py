# Jet ET accuracy at set calibrations

import numpy as np
import pytest

from model import accuracy, events, fixed, float_model, spec
from model.menu import Menu

RINGS = 50


@pytest.mark.parametrize("pu_enable", [1, 0])
@pytest.mark.parametrize("size_code", range(4))
@pytest.mark.parametrize("calibration", list(accuracy.CALIBRATIONS) + [None])
def test_jet_et_within_two_percent_at_set_calibration(calibration, size_code, pu_enable):
    index = (list(accuracy.CALIBRATIONS) + [None]).index(calibration)
    seed = 7300 + 8 * index + 4 * pu_enable + size_code
    checked, misses = accuracy.measure(size_code, RINGS, seed, calibration=calibration, pu_enable=pu_enable,
                                       mix=accuracy.calibration_mix(size_code, pu_enable), every_instance=True)
    ok = accuracy.report(f"jets ({accuracy.run_name(calibration, pu_enable)})", size_code, checked, misses)
    assert checked >= 1000, "too few jets above 20 GeV to measure the target"
    assert ok, f"{len(misses)} of {checked} jets outside 2 %"


# One tower of 20 GeV EM in an empty region, every part half an LSB above a multiple of the LSB
def test_single_tower_at_unit_gain_and_half_lsb_offset():
    menu = Menu(jet_size=2, pu_enable=0, jet_seed_thr=0, jet_thr=0,
                em_gain=[spec.GAIN_ONE] * spec.NUM_ROWS, had_gain=[spec.GAIN_ONE] * spec.NUM_ROWS,
                em_offset=[16] * spec.NUM_ROWS, had_offset=[16] * spec.NUM_ROWS)
    em = np.zeros((spec.NUM_ROWS, spec.NUM_COLS), dtype=np.int64)
    had = np.zeros_like(em)
    row, col = 16, 12
    em[row, col] = 40
    phi = col - spec.CORE_FIRST
    result = fixed.run(em, had, menu, 2)
    reference = float_model.jet_et(em, had, menu)

    # Check the float jet against the hand sum: 98 parts of half an LSB and 40 counts of 16 LSB
    assert abs(reference[row, phi] - (98 * 0.5 + 40 * 16)) < 1e-9
    assert result.jet_seeds[row, phi]
    ours = int(result.jet_et[row, phi])
    print(f"single tower, N = 7, pileup off: fixed {ours} float {reference[row, phi]:.2f}")
    assert abs(ours - reference[row, phi]) <= 1
    assert any(jet.eta == row and jet.phi == phi and jet.et == ours for jet in result.jet_cands)


def density_bounds(result):
    """Bound in LSB of each row's rho against the float density S / count."""
    core_exact = result.exact[:, fixed.CORE]
    core_below = result.below[:, fixed.CORE]
    count = core_below.sum(axis=1)
    total = np.where(core_below, core_exact, 0).sum(axis=1) / 32
    bounds = np.zeros(spec.NUM_ROWS)
    for row in range(spec.NUM_ROWS):
        if count[row]:
            bounds[row] = 2 ** -9 + total[row] * abs(spec.RECIP[count[row]] / 2 ** 20 - 1 / count[row])
    return bounds


@pytest.mark.parametrize("size_code", range(4))
def test_jet_et_within_its_rounding_bounds(size_code):
    """W rounds the exact window sum once, so with subtraction off every centre is within half an LSB
    of the float model. With it on, PU adds its own half LSB and N times the error of each density in
    its rows, which is half the last place of rho plus the reciprocal's rounding times S."""
    rng = np.random.default_rng(7400 + size_code)
    size = spec.window_size(size_code)
    half = (size - 1) // 2
    largest = [0.0, 0.0]
    for crossing in range(40):
        pu_enable = crossing % 2
        calibration = (list(accuracy.CALIBRATIONS) + [None])[crossing // 2 % 9]
        menu = accuracy.calibrated_menu(rng, size_code, calibration, pu_enable)
        ring = events.random_ring(rng, accuracy.calibration_mix(size_code, pu_enable))
        instance = int(rng.integers(spec.NUM_INSTANCES))
        em, had = ring.instance(instance)
        result = fixed.run(em, had, menu, instance)
        reference = float_model.jet_et(em, had, menu)
        bound = np.full(spec.NUM_ROWS, 0.5)
        if pu_enable:
            rho_bounds = density_bounds(result)
            bound += 0.5 + size * np.array([rho_bounds[max(0, row - half):row + half + 1].sum()
                                            for row in range(spec.NUM_ROWS)])
        error = np.abs(result.jet_et - reference)
        assert (error <= bound[:, None] + 1e-9).all(), f"crossing {crossing}"
        largest[pu_enable] = max(largest[pu_enable], float(error.max()))
    print(f"N = {size}: largest jet ET error {largest[0]:.3f} LSB with subtraction off, "
          f"{largest[1]:.3f} LSB with it on")

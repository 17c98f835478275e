# Jet ET accuracy at set calibrations

import numpy as np
import pytest

from model import accuracy, fixed, float_model, spec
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

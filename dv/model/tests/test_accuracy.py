# Jet and large-radius jet ET accuracy targets

import pytest

from model import accuracy


@pytest.mark.parametrize("size_code", range(4))
def test_jet_et_within_two_percent(size_code):
    checked, misses = accuracy.measure(size_code, 250, 7000 + size_code)
    fraction = 1 - len(misses) / checked
    print(f"N = {2 * size_code + 3}: {checked} jets above 20 GeV, {len(misses)} misses, "
          f"{100 * fraction:.3f} % within 2 %")
    assert checked >= 1000, "too few jets above 20 GeV to measure the target"
    assert fraction >= accuracy.TARGET_FRACTION


@pytest.mark.parametrize("size_code", range(4))
def test_lrjet_et_within_two_percent(size_code):
    checked, misses = accuracy.measure_lrjets(size_code, 250, 7100 + size_code)
    fraction = 1 - len(misses) / checked
    print(f"N = {2 * size_code + 3}: {checked} large-radius jets above 20 GeV, {len(misses)} misses, "
          f"{100 * fraction:.3f} % within 2 %")
    assert checked >= 1000, "too few large-radius jets above 20 GeV to measure the target"
    assert fraction >= accuracy.TARGET_FRACTION


@pytest.mark.parametrize("size_code", range(4))
def test_merged_lrjet_et_within_two_percent(size_code):
    checked, across, misses = accuracy.measure_ring_lrjets(size_code, 45, 7200 + size_code)
    fraction = 1 - len(misses) / checked
    print(f"N = {2 * size_code + 3}: {checked} large-radius jets above 20 GeV with merging on, {across} merged "
          f"across a boundary, {len(misses)} misses, {100 * fraction:.3f} % within 2 %")
    assert checked >= 1000, "too few large-radius jets above 20 GeV to measure the target"
    assert across >= 100, "too few large-radius jets merged across a boundary"
    assert fraction >= accuracy.TARGET_FRACTION

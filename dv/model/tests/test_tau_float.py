# Fixed-point taus against the float model

import numpy as np
import pytest

from model import accuracy, events, fixed, float_model, spec


def rows_in_range(row, half):
    return min(spec.NUM_ROWS - 1, row + half) - max(0, row - half) + 1


def density_bounds(result):
    core_et = result.et[:, fixed.CORE]
    core_below = result.below[:, fixed.CORE]
    count = core_below.sum(axis=1)
    total = np.where(core_below, core_et, 0).sum(axis=1)
    bounds = np.zeros(spec.NUM_ROWS)
    for row in range(spec.NUM_ROWS):
        if count[row]:
            recip_error = abs(spec.RECIP[count[row]] / 2 ** 20 - 1 / count[row])
            bounds[row] = 1 + total[row] * recip_error + 2 ** -9
    return bounds


def pileup_bound(rho_bounds, row, cone):
    half = (cone - 1) // 2
    bound = 0.5
    for other in range(max(0, row - half), min(spec.NUM_ROWS, row + half + 1)):
        weight = cone - 3 if abs(other - row) <= 1 else cone
        bound += weight * rho_bounds[other]
    return bound


@pytest.mark.parametrize("cone_code", [1, 2, 3])
def test_tau_quantities_within_their_rounding_bounds(cone_code):
    """Each calibrated part is rounded once, by at most half an LSB, so a tower ET is off by at
    most 1 LSB and T and C by at most their number of towers inside rows 0 to 31. The 3 x 3
    towers cancel in C - T. A density is off by at most the mean tower error (1 LSB), the
    reciprocal's rounding times S and half its last place. P adds its own half-LSB rounding
    to its weighted densities, and I adds the ring towers and P. Where the isolation flags
    differ, the float compare lies within the sum of these bounds of the cut."""
    rng = np.random.default_rng(900 + cone_code)
    cone = spec.window_size(cone_code)
    largest = {"T": 0.0, "C": 0.0, "P": 0.0, "I": 0.0}
    use = {"T": 0.0, "C": 0.0, "P": 0.0, "I": 0.0}
    checked = 0
    flag_differences = 0
    for crossing in range(60):
        menu = accuracy.heavy_menu(rng, int(rng.integers(0, 4)))
        menu.tau_cone = cone_code
        menu.tau_pu_enable = int(crossing % 4 != 0)
        menu.tau_iso_cut = int(rng.integers(0, 256))
        menu.tau_iso_shift = int(rng.integers(0, 8))
        instance = int(rng.integers(spec.NUM_INSTANCES))
        ring = events.random_ring(rng, accuracy.HEAVY_MIX[1])
        em, had = ring.instance(instance)
        result = fixed.run(em, had, menu, instance)
        exact = float_model.tau_values(em, had, menu)
        rho_bounds = density_bounds(result)
        for row, phi in zip(*np.nonzero(result.tau_seeds)):
            core_towers = 3 * rows_in_range(row, 1)
            cone_towers = cone * rows_in_range(row, (cone - 1) // 2)
            bounds = {"T": core_towers, "C": cone_towers,
                      "P": pileup_bound(rho_bounds, row, cone) if menu.tau_pu_enable else 0.0}
            bounds["I"] = cone_towers - core_towers + bounds["P"]
            differences = {"T": abs(int(result.tau_et[row, phi]) - exact.et[row, phi]),
                           "C": abs(int(result.tau_cone[row, phi]) - exact.cone[row, phi]),
                           "P": abs(int(result.tau_pileup[row]) - exact.pileup[row]),
                           "I": abs(int(result.tau_iso_sum[row, phi]) - exact.iso_sum[row, phi])}
            for name, difference in differences.items():
                assert difference <= bounds[name] + 1e-9, (crossing, row, phi, name, difference, bounds[name])
                largest[name] = max(largest[name], difference)
                if bounds[name]:
                    use[name] = max(use[name], difference / bounds[name])
            if bool(result.tau_iso[row, phi]) != bool(exact.iso[row, phi]):
                flag_differences += 1
                scale = 2 ** menu.tau_iso_shift
                margin = scale * exact.iso_sum[row, phi] - menu.tau_iso_cut * exact.et[row, phi]
                assert abs(margin) <= scale * bounds["I"] + menu.tau_iso_cut * bounds["T"] + 1e-9
            checked += 1
    summary = ", ".join(f"{name} {largest[name]:.3f} LSB ({100 * use[name]:.0f} % of its bound)" for name in largest)
    print(f"N_c = {cone}: {checked} taus, {flag_differences} isolation flags differ near the cut, "
          f"largest differences {summary}")
    assert checked >= 1000

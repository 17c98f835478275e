# Float reference of the jet, tau and large-radius jet paths

from dataclasses import dataclass

import numpy as np

from . import fixed, spec


@dataclass
class TauValues:
    et: np.ndarray
    cone: np.ndarray
    pileup: np.ndarray
    iso_sum: np.ndarray
    iso: np.ndarray


def calibrate_part(raw, gain, offset):
    raw = np.asarray(raw, dtype=np.float64)
    value = raw * np.asarray(gain, dtype=np.float64)[:, None] + np.asarray(offset, dtype=np.float64)[:, None]
    value = np.minimum(spec.CAL_FULL_SCALE, np.maximum(0.0, value / 2 ** spec.CAL_EXACT_FRAC))
    return np.where(raw == spec.RAW_SATURATED, float(spec.CAL_FULL_SCALE), value)


def rejected(raw_em, raw_had, menu, bad_links=0, timing=None):
    """Return the out-of-time rejected towers, from the exact ET in 1/32 GeV."""
    em = calibrate_part(raw_em, menu.em_gain, menu.em_offset)
    had = calibrate_part(raw_had, menu.had_gain, menu.had_offset)
    saturated = (np.asarray(raw_em) == spec.RAW_SATURATED) | (np.asarray(raw_had) == spec.RAW_SATURATED)
    flagged = fixed.timing_bits(timing) & ~fixed.tower_mask(menu, bad_links)
    if menu.oot_mode == spec.OOT_ALL:
        selected = True
    elif menu.oot_mode == spec.OOT_BELOW:
        selected = em + had < menu.oot_thr
    else:
        selected = False
    return flagged & ~saturated & selected


def towers(raw_em, raw_had, menu, bad_links=0, timing=None):
    """Exact tower ET and the pileup flag, which both models share."""
    em = calibrate_part(raw_em, menu.em_gain, menu.em_offset)
    had = calibrate_part(raw_had, menu.had_gain, menu.had_offset)
    _, _, _, below = fixed.calibrate(raw_em, raw_had, menu, bad_links, timing)
    zero = fixed.tower_mask(menu, bad_links) | rejected(raw_em, raw_had, menu, bad_links, timing)
    return np.where(zero, 0.0, em + had), below


def window_sum(et, size):
    half = (size - 1) // 2
    padded = fixed.pad_rows(et, half)
    total = np.zeros((spec.NUM_ROWS, spec.CORE_COLS))
    for dr in range(-half, half + 1):
        for dc in range(-half, half + 1):
            total += padded[half + dr:half + dr + spec.NUM_ROWS,
                            spec.CORE_FIRST + dc:spec.CORE_FIRST + dc + spec.CORE_COLS]
    return total


def densities(et, below):
    core_et = et[:, fixed.CORE]
    core_below = below[:, fixed.CORE]
    count = core_below.sum(axis=1)
    total = np.where(core_below, core_et, 0.0).sum(axis=1)
    return np.where(count > 0, total / np.maximum(count, 1), 0.0)


def row_sums(values, half):
    return np.array([values[max(0, r - half):min(spec.NUM_ROWS, r + half + 1)].sum()
                     for r in range(spec.NUM_ROWS)])


def jet_et(raw_em, raw_had, menu, bad_links=0, timing=None):
    """Return the float jet ET of every core centre, in 1/32 GeV."""
    et, below = towers(raw_em, raw_had, menu, bad_links, timing)
    size = menu.window
    wsum = window_sum(et, size)
    if not menu.pu_enable:
        return wsum
    window = row_sums(densities(et, below), (size - 1) // 2)
    return np.maximum(0.0, wsum - size * window[:, None])


def tau_values(raw_em, raw_had, menu, bad_links=0, timing=None):
    """Return the float tau quantities of every core centre, in 1/32 GeV."""
    et, below = towers(raw_em, raw_had, menu, bad_links, timing)
    cone = menu.tau_cone_size
    tau_et = window_sum(et, 3)
    cone_sum = window_sum(et, cone)
    if menu.tau_pu_enable:
        rho = densities(et, below)
        pileup = cone * row_sums(rho, (cone - 1) // 2) - 3 * row_sums(rho, 1)
    else:
        pileup = np.zeros(spec.NUM_ROWS)
    iso_sum = np.maximum(0.0, cone_sum - tau_et - pileup[:, None])
    iso = 2.0 ** menu.tau_iso_shift * iso_sum <= menu.tau_iso_cut * tau_et
    return TauValues(et=tau_et, cone=cone_sum, pileup=pileup, iso_sum=iso_sum, iso=iso)


def lrjet_et(jets, lrjets, jet_values, neighbours=None):
    """Return the float ET in GeV of each large-radius jet, summed over the members that the
    fixed-point model found, from the float jet ET of every core centre (jet_et).

    A jet with pieces merged from a neighbour needs neighbours, which maps SIDE_LOW and
    SIDE_HIGH to that neighbour's fixed-point result and float jet ET."""
    values = []
    for lrjet in lrjets:
        total = sum(float(jet_values[jets[member].eta, jets[member].phi]) for member in lrjet.members)
        for side, rank in lrjet.merged:
            if neighbours is None or side not in neighbours:
                raise ValueError("a merged large-radius jet needs the results of its neighbours")
            result, other_values = neighbours[side]
            for member in result.pieces[rank].members:
                jet = result.jets_sent[member]
                total += float(other_values[jet.eta, jet.phi])
        values.append(total / 32)
    return values

# Fixed-point model checks

import numpy as np
import pytest

from model import events, fixed, spec
from model.menu import Menu


def towers(rng, high=256, shape=(spec.NUM_ROWS, spec.NUM_COLS)):
    return rng.integers(0, high, size=shape), rng.integers(0, high, size=shape)


# Calibration
def test_calibration_rounding_and_saturation():
    menu = Menu(em_gain=[700] * 32, em_offset=[-300] * 32, had_gain=[512] * 32, had_offset=[16] * 32)
    em = np.array([[0, 1, 2, 100, 254, 255] + [0] * 18] * 32)
    had = np.array([[0, 1, 2, 100, 254, 255] + [0] * 18] * 32)
    cal_em, cal_had, sat, _ = fixed.calibrate(em, had, menu)
    for col, raw in enumerate([0, 1, 2, 100, 254]):
        v = raw * 700 - 300
        expected = 0 if v < 0 else min(8191, (v + 16) >> 5)
        assert cal_em[0, col] == expected
        assert cal_had[0, col] == min(8191, (raw * 512 + 16 + 16) >> 5)
    assert cal_em[0, 5] == 8191 and cal_had[0, 5] == 8191
    assert sat[0, 5] and not sat[0, 4]
    print("calibration of 6 raw values matches the formula")


def test_calibration_half_up():
    menu = Menu(em_gain=[512] * 32, em_offset=[16] * 32)
    cal_em, _, _, _ = fixed.calibrate(np.zeros((32, 24), int), np.zeros((32, 24), int), menu)
    assert (cal_em == 1).all()
    menu = Menu(em_gain=[512] * 32, em_offset=[15] * 32)
    cal_em, _, _, _ = fixed.calibrate(np.zeros((32, 24), int), np.zeros((32, 24), int), menu)
    assert (cal_em == 0).all()


def test_gain_near_two_clamps_at_full_scale():
    menu = Menu(em_gain=[2047] * 32, had_gain=[1030] * 32)
    em = np.full((32, 24), 254)
    had = np.full((32, 24), 254)
    cal_em, cal_had, sat, _ = fixed.calibrate(em, had, menu)
    assert (cal_em == 8191).all() and not sat.any()
    assert (cal_had == min(8191, (254 * 1030 + 16) >> 5)).all()


def test_saturated_with_low_gain_stays_full_scale():
    menu = Menu(em_gain=[100] * 32, had_gain=[0] * 32, had_offset=[-8000] * 32)
    em = np.full((32, 24), 255)
    had = np.full((32, 24), 255)
    cal_em, cal_had, sat, below = fixed.calibrate(em, had, menu)
    assert (cal_em == 8191).all() and (cal_had == 8191).all() and sat.all()
    assert not below.any()


def test_below_uses_unrounded_values():
    # 0.5 LSB each: rounded sum is 2 LSB, exact sum is 1 LSB
    menu = Menu(em_gain=[0] * 32, em_offset=[16] * 32, had_gain=[0] * 32, had_offset=[16] * 32, pu_thr=2)
    em, had, _, below = fixed.calibrate(np.zeros((32, 24), int), np.zeros((32, 24), int), menu)
    assert (em + had == 2).all() and below.all()
    menu.pu_thr = 1
    _, _, _, below = fixed.calibrate(np.zeros((32, 24), int), np.zeros((32, 24), int), menu)
    assert not below.any()


def test_hot_mask_and_bad_links_zero_everything():
    hot = [0] * 24
    hot[5] = 1 << 7
    menu = Menu(hot_mask=hot, pu_thr=100, em_offset=[500] * 32)
    em = np.full((32, 24), 255)
    had = np.zeros((32, 24), int)
    cal_em, cal_had, sat, below = fixed.calibrate(em, had, menu, bad_links=1 << 9)
    assert cal_em[7, 5] == 0 and not sat[7, 5] and not below[7, 5]
    assert (cal_em[:, 9] == 0).all() and not sat[:, 9].any() and not below[:, 9].any()
    assert cal_em[6, 5] == 8191 and sat[6, 5]
    menu = Menu(hot_mask=hot, pu_thr=100, em_offset=[500] * 32)
    _, _, _, below = fixed.calibrate(np.zeros((32, 24), int), had, menu, bad_links=1 << 9)
    assert below[0, 0] and not below[7, 5] and not below[3, 9]


def test_tower_residual_fits_six_signed_bits():
    rng = np.random.default_rng(44)
    low = high = 0
    for trial in range(40):
        menu = Menu(em_gain=[int(g) for g in rng.integers(0, 2048, 32)],
                    had_gain=[int(g) for g in rng.integers(0, 2048, 32)],
                    em_offset=[int(o) for o in rng.integers(-8192, 8192, 32)],
                    had_offset=[int(o) for o in rng.integers(-8192, 8192, 32)])
        # Leave -16 on both parts of every nonzero count, the low end of the range
        if trial % 4 == 0:
            menu.em_gain, menu.had_gain = [spec.GAIN_ONE] * 32, [spec.GAIN_ONE] * 32
            menu.em_offset, menu.had_offset = [-16] * 32, [-16] * 32
        em, had = towers(rng)
        result = fixed.run(em, had, menu, trial % spec.NUM_INSTANCES)
        residual = fixed.residual(result.em, result.had, result.exact)
        assert residual.min() >= -32 and residual.max() <= 30, trial
        low, high = min(low, int(residual.min())), max(high, int(residual.max()))
    print(f"tower residuals from {low} to {high}")
    assert low == -32 and high == 30


def test_zero_towers_have_no_exact_et():
    hot = [0] * 24
    hot[6] = 1 << 3
    menu = Menu(hot_mask=hot, oot_mode=2, em_offset=[500] * 32, had_offset=[500] * 32)
    em, had = np.full((32, 24), 30), np.full((32, 24), 30)
    timing = np.zeros((32, 24), dtype=bool)
    timing[20, 10] = True
    result = fixed.run(em, had, menu, 0, bad_links=1 << 14, timing=timing)
    assert result.exact[3, 6] == 0 and not result.exact[:, 14].any() and result.exact[20, 10] == 0
    assert result.exact[4, 6] == 2 * (30 * 512 + 500)
    assert (fixed.residual(result.em, result.had, result.exact)[[3, 20], [6, 10]] == 0).all()


# Pileup
def test_reciprocal_table():
    for k in range(1, 17):
        assert spec.RECIP[k] == round((1 << 20) / k) or spec.RECIP[k] == int((1 << 20) / k + 0.5)
        assert spec.RECIP[k] < 1 << 21


def test_pileup_density_by_hand():
    exact = np.zeros((32, 24), dtype=np.int64)
    below = np.zeros((32, 24), dtype=bool)
    exact[3, 4:7] = [10 * 32 + 16, 20 * 32 - 5, 31 * 32 + 1]
    below[3, 4:7] = True
    exact[3, 2] = 500 * 32
    below[3, 2] = True
    rho, pu = fixed.pileup(exact, below, 3)
    assert rho[3] == (1964 * spec.RECIP[3] + (1 << 16)) >> 17
    assert rho[2] == 0
    assert pu[2] == (3 * rho[3] + 128) >> 8
    assert pu[0] == 0
    assert pu[4] == pu[3] == pu[2]


# Seeds
def test_saturated_ring_gives_one_seed_per_ring():
    ring = events.saturated_ring()
    for size_code in range(4):
        menu = Menu(jet_size=size_code)
        jets = []
        egs = []
        for instance in range(spec.NUM_INSTANCES):
            em, had = ring.instance(instance)
            result = fixed.run(em, had, menu, instance)
            jets += [(instance, jet.eta, jet.phi, jet.sat) for jet in result.jet_cands]
            egs += [(instance, eg.eta, eg.phi) for eg in result.eg_cands]
        print(f"N = {menu.window}: jet seeds {jets}, e/gamma seeds {egs}")
        assert jets == [(0, 0, 0, True)]
        assert egs == [(0, 0, 0)]


def ring_seeds(ring, menu):
    seeds = []
    for instance in range(spec.NUM_INSTANCES):
        em, had = ring.instance(instance)
        result = fixed.run(em, had, menu, instance)
        seeds += [(instance, jet.eta, jet.phi, events.global_phi(instance, jet.phi + 4)) for jet in result.jet_cands]
    return seeds


def test_seam_plateau_gives_one_seed_at_instance_5():
    ring = events.Ring()
    for phi in (94, 95, 0):
        ring.em[10, phi] = 40
    seeds = ring_seeds(ring, Menu(jet_size=0))
    print(f"seam plateau seeds: {seeds}")
    assert seeds == [(5, 10, 14, 94)]


@pytest.mark.parametrize("size_code", range(4))
def test_random_plateaus_give_one_seed(size_code):
    rng = np.random.default_rng(17 + size_code)
    for trial in range(40):
        ring = events.Ring()
        eta = int(rng.integers(0, 32))
        start = int(rng.integers(0, 96))
        width = int(rng.integers(1, 24))
        height = int(rng.integers(1, 3))
        for row in range(eta, min(32, eta + height)):
            for phi in range(start, start + width):
                ring.em[row, phi % 96] = 30
        seeds = ring_seeds(ring, Menu(jet_size=size_code))
        assert len(seeds) == 1, (trial, eta, start, width, height, seeds)
        assert seeds[0][1] == eta and seeds[0][3] == start % 96


def test_full_row_plateau_outside_instance_0_has_no_in_row_seed():
    ring = events.Ring()
    ring.em[12, :] = 20
    seeds = ring_seeds(ring, Menu(jet_size=1))
    assert seeds == [(0, 12, 0, 0)]


# Instance 0 breaks the row at core phi 0, while instance 5 sees a zero before global phi 92
@pytest.mark.parametrize("size_code", range(4))
def test_plateau_over_the_columns_of_instance_0_gives_two_seeds(size_code):
    ring = events.Ring()
    for phi in list(range(92, 96)) + list(range(0, 20)):
        ring.em[10, phi] = 30
    seeds = ring_seeds(ring, Menu(jet_size=size_code))
    print(f"N = {2 * size_code + 3}: plateau over global phi 92 to 19 seeds {seeds}")
    assert seeds == [(0, 10, 0, 0), (5, 10, 12, 92)]


def test_jet_candidate_fields_and_thresholds():
    em = np.zeros((32, 24), int)
    had = np.zeros((32, 24), int)
    em[0, 4] = 10
    em[31, 19] = 12
    had[31, 18] = 255
    menu = Menu(jet_size=1, jet_seed_thr=200, jet_thr=0)
    result = fixed.run(em, had, menu, 2)
    cands = {(jet.eta, jet.phi): jet for jet in result.jet_cands}
    assert (31, 14) in cands and cands[(31, 14)].sat
    assert (0, 0) not in cands
    assert cands[(31, 14)].et == 8191 + 192
    menu = Menu(jet_size=1, jet_seed_thr=160)
    result = fixed.run(em, had, menu, 2)
    assert (0, 0) in {(jet.eta, jet.phi) for jet in result.jet_cands}


# E/gamma
def test_electron_cluster_and_cuts():
    em = np.zeros((32, 24), int)
    had = np.zeros((32, 24), int)
    em[8, 10] = 40
    em[7, 10] = 5
    em[8, 9] = 5
    em[9, 10] = 6
    had[8, 10] = 2
    had[9, 10] = 1
    em[6, 12] = 3
    menu = Menu(eg_hoe_cut=64, eg_iso_cut=255)
    result = fixed.run(em, had, menu, 1)
    eg = [eg for eg in result.eg_cands if (eg.eta, eg.phi) == (8, 6)][0]
    assert eg.et == (40 + 6) * 16
    hadronic = (2 + 1) * 16
    assert eg.hoe == (64 * hadronic <= 64 * eg.et)
    ring = 3 * 16
    assert eg.iso == (64 * ring <= 255 * eg.et)
    # Cut exactly at the limit and one step either side
    cut = 64 * ring * 1.0 / eg.et
    for iso_cut in range(0, 256):
        menu = Menu(eg_iso_cut=iso_cut)
        eg = [e for e in fixed.run(em, had, menu, 1).eg_cands if (e.eta, e.phi) == (8, 6)][0]
        assert eg.iso == (iso_cut >= cut)


def test_best_neighbour_tie_order():
    em = np.zeros((32, 24), int)
    em[8, 10] = 40
    em[8, 9] = 5
    em[8, 11] = 5
    had = np.zeros((32, 24), int)
    had[8, 9] = 7
    had[8, 11] = 1
    result = fixed.run(em, had, Menu(eg_hoe_cut=255), 1)
    eg = result.eg_cands[0]
    assert eg.et == 45 * 16
    assert not eg.hoe or 64 * (7 * 16) <= 255 * eg.et


# Sorting and overlap removal
def jet(et, eta, phi):
    return fixed.Jet(et=et, eta=eta, phi=phi, sat=False)


def eg(et, eta, phi, iso=True, hoe=True):
    return fixed.EGamma(et=et, eta=eta, phi=phi, iso=iso, hoe=hoe, sat=False)


def deta_table():
    return [[(a - b) ** 2 if abs(a - b) < 16 else 255 for b in range(32)] for a in range(32)]


def dphi_table():
    return [min(255, d * d) for d in range(16)]


def test_sort_key_ties_go_to_lower_position():
    jets = [jet(100, 3, 5), jet(100, 2, 9), jet(100, 3, 4), jet(101, 20, 0)]
    ordered = sorted(jets, key=lambda j: j.key(), reverse=True)
    assert [(j.eta, j.phi) for j in ordered] == [(20, 0), (2, 9), (3, 4), (3, 5)]


@pytest.mark.parametrize("priority", [0, 1])
def test_overlap_removal_policies(priority):
    menu = Menu(olr_enable=1, olr_jet_priority=priority, olr_cut=2, dphi2=dphi_table())
    jets = [jet(500, 10, 5), jet(400, 10, 7), jet(300, 20, 5)]
    egs = [eg(200, 11, 5), eg(100, 25, 12)]
    kept_jets, kept_egs = fixed.overlap_removal(jets, egs, menu, deta_table())
    if priority:
        assert kept_jets == jets and kept_egs == [egs[1]]
    else:
        assert kept_jets == jets[1:] and kept_egs == egs


def test_overlap_cut_is_inclusive_and_qualifiers_apply():
    base = dict(olr_enable=1, olr_cut=5, dphi2=dphi_table())
    jets = [jet(500, 10, 5)]
    at_cut = [eg(200, 11, 7)]
    assert fixed.overlap_removal(jets, at_cut, Menu(**base), deta_table())[0] == []
    assert fixed.overlap_removal(jets, at_cut, Menu(**dict(base, olr_cut=4)), deta_table())[0] == jets
    assert fixed.overlap_removal(jets, at_cut, Menu(**dict(base, olr_enable=0)), deta_table())[0] == jets
    for field, low in (("olr_qual_iso", eg(200, 11, 7, iso=False)), ("olr_qual_hoe", eg(200, 11, 7, hoe=False))):
        assert fixed.overlap_removal(jets, [low], Menu(**dict(base, **{field: 1})), deta_table())[0] == jets
        assert fixed.overlap_removal(jets, [low], Menu(**base), deta_table())[0] == []
    menu = Menu(**dict(base, olr_qual_et=1, olr_eg_min_et=200))
    assert fixed.overlap_removal(jets, at_cut, menu, deta_table())[0] == []
    menu = Menu(**dict(base, olr_qual_et=1, olr_eg_min_et=201))
    assert fixed.overlap_removal(jets, at_cut, menu, deta_table())[0] == jets


def test_object_counts_limit_the_frame():
    rng = np.random.default_rng(3)
    ring = events.random_ring(rng, {"jets": 20, "egs": 12, "jet_gev": [20, 60]})
    em, had = ring.instance(1)
    result = fixed.run(em, had, Menu(jet_count=5, eg_count=3, tau_count=2), 1)
    assert len(result.jets_sent) == min(5, len(result.jets_kept))
    assert len(result.egs_sent) == min(3, len(result.egs_kept))
    assert len(result.taus_sent) == min(2, len(result.taus_sorted)) == 2
    beats = fixed.frame_beats(result, 0x123, 1, 0xBEEF, 0xA5, True, False, 300)
    assert beats[0] & 0xFFF == 0x123 and (beats[0] >> 12) & 7 == 1 and (beats[0] >> 16) & 0xFFFF == 0xBEEF
    assert (beats[0] >> 32) & 0xFFFFFF == 0xA5 and (beats[0] >> 56) & 3 == 1
    assert (beats[0] >> 64) & 0xF == len(result.jets_sent) and (beats[0] >> 72) & 0xFF == 300 & 0xFF
    for index in range(len(result.jets_sent), 12):
        assert (beats[1 + index // 4] >> (32 * (index % 4))) & 0xFFFFFFFF == 0
    assert (beats[0] >> 80) & 0xF == 2 and beats[0] >> 84 == 0
    assert beats[7] >> 64 == 0 and beats[7] & 1 and (beats[7] >> 32) & 1
    assert result.lrjets_sent[0].subjets == len(result.jets_sent)
    assert beats[8] == fixed.lrjet_slot(result.lrjets_sent[0]) and beats[9] == 0


# Energy sums
def test_trig_tables():
    assert spec.COS[0] == 32750 and spec.SIN[0] == 1072
    for k in range(96):
        assert spec.COS[k] == -spec.COS[(k + 48) % 96]
        assert spec.SIN[k] == spec.COS[(k + 72) % 96] or abs(spec.SIN[k] - spec.COS[(k + 72) % 96]) <= 1


def test_sums_by_hand():
    em = np.zeros((32, 24), int)
    had = np.zeros((32, 24), int)
    em[4, 4] = 100
    em[5, 7] = 20
    em[6, 2] = 200
    menu = Menu(sum_tower_thr=500)
    result = fixed.run(em, had, menu, 3)
    assert result.sums.et == 1600
    a = 1600 * spec.COS[48]
    assert result.sums.ex == (a + (1 << 14)) >> 15
    assert result.sums.ey == (1600 * spec.SIN[48] + (1 << 14)) >> 15
    beats = fixed.frame_beats(result, 0, 3, 0, 0, True, False, 0)
    ex_field = (beats[6] >> 64) & 0xFFFFFFFF
    assert ex_field & 0x7FFFFFFF == result.sums.ex & 0x7FFFFFFF and not ex_field >> 31


def test_full_ring_sums_cancel():
    ring = events.saturated_ring()
    ex = ey = 0
    for instance in range(6):
        em, had = ring.instance(instance)
        result = fixed.run(em, had, Menu(), instance)
        assert result.sums.et == 512 * 16382 and result.sums.et_sat
        ex += result.sums.ex
        ey += result.sums.ey
    assert abs(ex) <= 6 and abs(ey) <= 6


# Taus
def uniform_pileup_towers():
    em = np.zeros((32, 24), int)
    em[:, 4:20] = 2
    return em, np.zeros((32, 24), int)


@pytest.mark.parametrize("cone_code, inner, edge", [(1, 512, 288), (2, 1280, 704), (3, 2304, 1248)])
def test_ring_pileup_of_a_uniform_density(cone_code, inner, edge):
    em, had = uniform_pileup_towers()
    menu = Menu(pu_thr=100, tau_pu_enable=1, tau_cone=cone_code)
    result = fixed.run(em, had, menu, 2)
    assert (result.rho == 32 * 256).all()
    assert result.tau_pileup[0] == edge and result.tau_pileup[31] == edge
    assert result.tau_pileup[15] == inner
    print(f"N_c = {menu.tau_cone_size}: P = {edge} at eta 0 and 31, {inner} at eta 15")
    menu.tau_pu_enable = 0
    assert not fixed.run(em, had, menu, 2).tau_pileup.any()


def test_ring_pileup_rounds_half_up():
    em = np.zeros((32, 24), int)
    em[0, 10] = 1
    gains = [512] * 32
    gains[0] = 256
    menu = Menu(pu_thr=100, tau_pu_enable=1, em_gain=gains)
    result = fixed.run(em, np.zeros((32, 24), int), menu, 2)
    assert result.rho[0] == 128 and not result.rho[1:].any()
    assert list(result.tau_pileup[:4]) == [1, 1, 3, 0]
    assert not result.tau_pileup[4:].any()


def isolation_towers(ring_gain):
    em = np.zeros((32, 24), int)
    em[10, 10] = 100
    em[12, 10] = 32
    gains = [512] * 32
    gains[12] = ring_gain
    return em, np.zeros((32, 24), int), gains


@pytest.mark.parametrize("ring_et, isolated", [(1199, True), (1200, True), (1201, False)])
def test_isolation_on_the_cut_and_one_lsb_either_side(ring_et, isolated):
    em, had, gains = isolation_towers(ring_et)
    menu = Menu(em_gain=gains, tau_iso_cut=3, tau_iso_shift=2)
    result = fixed.run(em, had, menu, 1)
    assert result.tau_et[10, 6] == 1600 and result.tau_cone[10, 6] == 1600 + ring_et
    assert result.tau_iso_sum[10, 6] == ring_et
    taus = {(tau.eta, tau.phi): tau for tau in fixed.tau_candidates(result)}
    assert taus[(10, 6)].iso == isolated
    menu.tau_iso_only = 1
    kept = {(tau.eta, tau.phi) for tau in fixed.tau_candidates(fixed.run(em, had, menu, 1))}
    assert ((10, 6) in kept) == isolated


def test_isolation_cut_of_zero_needs_an_empty_ring():
    em, had, gains = isolation_towers(512)
    em[12, 10] = 0
    result = fixed.run(em, had, Menu(), 1)
    assert [(tau.eta, tau.phi, tau.iso) for tau in fixed.tau_candidates(result)] == [(10, 6, True)]
    em[12, 10] = 1
    result = fixed.run(em, had, Menu(), 1)
    assert {(tau.eta, tau.phi): tau.iso for tau in fixed.tau_candidates(result)}[(10, 6)] is False


def test_tau_seed_and_tau_thresholds_are_inclusive():
    em = np.zeros((32, 24), int)
    em[5, 8] = 20
    em[5, 9] = 4
    em[30, 15] = 10
    had = np.zeros((32, 24), int)

    def positions(menu):
        return {(tau.eta, tau.phi, tau.et) for tau in fixed.tau_candidates(fixed.run(em, had, menu, 4))}

    assert positions(Menu(tau_seed_thr=320, tau_thr=384)) == {(5, 4, 384)}
    assert positions(Menu(tau_seed_thr=321)) == set()
    assert positions(Menu(tau_seed_thr=160, tau_thr=385)) == set()
    assert positions(Menu(tau_seed_thr=160, tau_thr=160)) == {(5, 4, 384), (30, 11, 160)}


def test_tau_saturation_from_any_tower_of_the_core():
    em = np.full((32, 24), 0)
    had = np.full((32, 24), 0)
    em[7, 12] = 254
    had[7, 12] = 254
    em[8, 13] = 255
    gains = [512] * 32
    gains[7] = 2047
    menu = Menu(em_gain=gains, had_gain=gains)
    result = fixed.run(em, had, menu, 3)
    taus = {(tau.eta, tau.phi): tau for tau in fixed.tau_candidates(result)}
    assert taus[(7, 8)].et == 16382 + 8191 and taus[(7, 8)].sat
    assert not result.sat[7, 12]


def test_tau_list_keeps_the_four_best_and_the_count_limits_the_frame():
    em = np.zeros((32, 24), int)
    for row, col, value in ((2, 6, 30), (2, 12, 50), (9, 5, 50), (20, 16, 40), (27, 8, 30), (14, 18, 20)):
        em[row, col] = value
    had = np.zeros((32, 24), int)
    result = fixed.run(em, had, Menu(tau_count=3), 0)
    assert [(tau.eta, tau.phi) for tau in result.taus_sorted] == [(2, 8), (9, 1), (20, 12), (2, 2)]
    assert result.taus_sent == result.taus_sorted[:3]
    beats = fixed.frame_beats(result, 0, 0, 0, 0, True, False, 0)
    assert (beats[0] >> 80) & 0xF == 3 and beats[7] >> 96 == 0
    result = fixed.run(em, had, Menu(tau_count=0), 0)
    beats = fixed.frame_beats(result, 0, 0, 0, 0, True, False, 0)
    assert (beats[0] >> 80) & 0xF == 0 and beats[7] == 0


def test_tau_list_is_the_best_four_keys_of_every_candidate():
    rng = np.random.default_rng(12)
    for trial in range(30):
        em, had = towers(rng, high=40 if trial % 2 else 4)
        result = fixed.run(em, had, Menu(tau_thr=int(rng.integers(0, 400))), 3)
        ordered = sorted(fixed.tau_candidates(result), key=lambda tau: tau.key(), reverse=True)
        assert result.taus_sorted == ordered[:4], trial


def test_tau_slot_layout():
    tau = fixed.Tau(et=0x2ABCD, eta=21, phi=9, iso=True, sat=False)
    assert fixed.tau_slot(tau) == 0x1ACD579B
    tau = fixed.Tau(et=1, eta=0, phi=0, iso=False, sat=True)
    assert fixed.tau_slot(tau) == 0x20000003


def test_saturated_ring_gives_one_tau():
    ring = events.saturated_ring()
    for cone_code in (1, 2, 3):
        menu = Menu(tau_cone=cone_code, tau_pu_enable=1, pu_thr=16383)
        taus = []
        for instance in range(spec.NUM_INSTANCES):
            em, had = ring.instance(instance)
            result = fixed.run(em, had, menu, instance)
            taus += [(instance, tau.eta, tau.phi, tau.et, tau.sat) for tau in fixed.tau_candidates(result)]
        assert taus == [(0, 0, 0, 6 * 16382, True)]


def test_tau_registers():
    menu = Menu()
    regs = menu.registers()
    assert regs[0x0880] == 0x1 and regs[0x082C] == 0x448C
    assert regs[0x0884] == regs[0x0888] == regs[0x088C] == 0
    assert not menu.write(0x0880, 0x300) and menu.tau_cone == 1
    assert not menu.write(0x082C, 0x58C) and menu.tau_count == 4
    assert menu.write(0x0880, 0xFFFFFFFF) and (menu.tau_cone, menu.tau_pu_enable, menu.tau_iso_only) == (3, 1, 1)
    assert menu.read(0x0880) == 0x303
    assert menu.write(0x088C, 0xFFFFFFFF) and (menu.tau_iso_cut, menu.tau_iso_shift) == (255, 7)
    assert menu.write(0x0884, 0xFFFFFFFF) and menu.tau_seed_thr == 0x3FFF
    assert menu.write(0x0888, 0xFFFFFFFF) and menu.tau_thr == 0x3FFFF
    assert menu.write(0x082C, 0x08C) and menu.tau_count == 0
    with pytest.raises(ValueError):
        Menu(tau_cone=0)
    with pytest.raises(ValueError):
        Menu(tau_count=5)


def test_lrjet_registers():
    menu = Menu()
    regs = menu.registers()
    assert regs[0x082C] == 0x448C
    assert all(regs[addr] == 0 for addr in range(0x0890, 0x08C0, 4))
    assert menu.write(0x0890, 0xFFFFFFFF) and menu.lrj_subjet_thr == 0x1FFFFF
    assert menu.write(0x0894, 0x12345) and menu.lrj_seed_thr == 0x12345
    assert menu.write(0x0898, 0xFFE00001) and menu.lrj_thr == 1
    assert menu.write(0x089C, 0xFFFF) and menu.lrj_cut == 0x1FF
    assert menu.write(0x08A4, 0x44332211) and menu.lrj_deta2[4:8] == [0x11, 0x22, 0x33, 0x44]
    assert menu.write(0x08BC, 0xFF000000) and menu.lrj_deta2[31] == 0xFF and menu.lrj_deta2[28] == 0
    assert menu.read(0x08A4) == 0x44332211 and menu.read(0x08BC) == 0xFF000000
    assert not menu.write(0x082C, 0x548C) and menu.lrj_count == 4
    assert not menu.write(0x082C, 0xF48C) and menu.lrj_count == 4
    assert menu.write(0x082C, 0x148C) and menu.lrj_count == 1 and menu.read(0x082C) == 0x148C
    assert menu.write(0x082C, 0xFFFF048C) and menu.lrj_count == 0 and menu.read(0x082C) == 0x048C
    with pytest.raises(ValueError):
        Menu(lrj_count=5)
    with pytest.raises(ValueError):
        Menu(lrj_cut=512)
    with pytest.raises(ValueError):
        Menu(lrj_deta2=[0] * 16)


def test_lrjet_slot_layout():
    lrjet = fixed.LargeJet(et=0x1ABCD, eta=21, phi=9, subjets=12, sat=False)
    assert fixed.lrjet_slot(lrjet) == 0x6567579B
    lrjet = fixed.LargeJet(et=1, eta=0, phi=0, subjets=1, sat=True)
    assert fixed.lrjet_slot(lrjet) == 0x88000003

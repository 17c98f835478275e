# Jet merging worked by hand

import pytest

from model import fixed
from model.menu import Menu

import test_lrmerge_rule as loops

SQUARES = [min(255, d * d) for d in range(32)]
NO_ABSENT = [(False, False)] * 6


def jet(et, eta, phi, sat=False):
    return fixed.Jet(et=et, eta=eta, phi=phi, sat=sat)


def ring(placed, **fields):
    """placed: {instance: [jets]}. Return the beat 8 of every instance and the model's outputs."""
    menu = Menu(**fields)
    lists = [sorted(placed.get(k, []), key=lambda j: (-j.et, 16 * j.eta + j.phi)) for k in range(6)]
    _, outputs, beats, absent = loops.model_ring(lists, [menu] * 6)
    return beats, outputs, absent


def hand_slot(et, phi, eta, subjets, sat=0):
    return 1 | (et << 1) | (phi << 18) | (eta << 22) | (subjets << 27) | (sat << 31)


def lanes(*slots):
    beat = 0
    for lane, slot in enumerate(slots):
        beat |= slot << (32 * lane)
    return beat


# A (100 GeV), B (90 GeV) and C (80 GeV) with pairs up to 6 columns apart within R
ABC_MENU = {"lrj_cut": 36, "lrj_deta2": SQUARES, "dphi2": SQUARES[:16]}
A, B, C = jet(3200, 10, 14), jet(2880, 10, 2), jet(2560, 10, 8)


def test_abc_across_a_boundary_reports_270_gev_with_three_subjets():
    # B (SUM 5440 with C) merges whole into A: 3200 + 5440 = 8640, ET 8642 >> 2 = 2160
    beats, _, absent = ring({2: [A], 3: [B, C]}, lrj_merge=1, **ABC_MENU)
    assert beats == [0, 0, lanes(hand_slot(2160, 14, 10, 3)), 0, 0, 0]
    assert absent == NO_ABSENT


def test_abc_with_merging_off_stays_local():
    # A alone 3202 >> 2 = 800, B with C 5442 >> 2 = 1360
    beats, _, _ = ring({2: [A], 3: [B, C]}, **ABC_MENU)
    assert beats == [0, 0, lanes(hand_slot(800, 14, 10, 1)), lanes(hand_slot(1360, 2, 10, 2)), 0, 0]


@pytest.mark.parametrize("merge", [0, 1])
def test_abc_inside_one_instance_splits_at_c(merge):
    # A (phi 2) with B (phi 6) is 6080, ET 1520, and C (phi 12) is 10 columns from A, so it seeds
    beats, _, _ = ring({1: [jet(3200, 10, 2), jet(2880, 10, 6), jet(2560, 10, 12)]}, lrj_merge=merge, **ABC_MENU)
    assert beats[1] == lanes(hand_slot(1520, 2, 10, 2), hand_slot(640, 12, 10, 1))


def test_abc_words_carry_the_jets_and_pieces():
    menu = Menu(lrj_merge=1, **ABC_MENU)
    _, outputs, _ = ring({2: [A], 3: [B, C]}, lrj_merge=1, **ABC_MENU)
    header = 1 | (0x123 << 2) | (menu.check_word() << 14)
    jet_b = 1 | (2880 << 1) | (2 << 22) | (10 << 26)
    jet_c = 1 | (2560 << 1) | (8 << 22) | (10 << 26)
    # B is rank 0 on the low port, a local seed of SUM 5440 and 2 subjets, C rank 1 on the high port
    assert outputs[3][0] == (header | (jet_b << 32), header | 2 | ((1 | (5440 << 2) | (2 << 27)) << 32))
    assert outputs[3][1] == (header | (jet_c << 64), header | 2)
    assert outputs[0][0] == (header, header | 2)


def test_abc_with_the_neighbour_in_reset_keeps_a_alone():
    menu = Menu(lrj_merge=1, **ABC_MENU)
    lists = [[], [], [A], [B, C], [], []]
    _, _, beats, absent = loops.model_ring(lists, [menu] * 6, in_reset=(3,))
    assert beats[2] == lanes(hand_slot(800, 14, 10, 1))
    assert absent[2] == (False, True) and absent[4] == (True, False)


# Equal ET and eta across a boundary: the lower global phi keeps its seed
TIE_MENU = {"lrj_merge": 1, "lrj_cut": 49, "lrj_deta2": SQUARES, "dphi2": SQUARES[:16]}


def test_tie_goes_to_the_lower_global_phi():
    # Instance 1 phi 12 (g 28) and instance 2 phi 3 (g 35), 7 columns apart, dR2 49 on the cut
    beats, _, _ = ring({1: [jet(1000, 5, 12)], 2: [jet(1000, 5, 3)]}, **TIE_MENU)
    assert beats == [0, lanes(hand_slot(500, 12, 5, 2)), 0, 0, 0, 0]


def test_tie_across_the_wrap_goes_to_instance_0():
    # Instance 5 phi 12 (g 92) and instance 0 phi 3 (g 3)
    beats, _, _ = ring({5: [jet(1000, 5, 12)], 0: [jet(1000, 5, 3)]}, **TIE_MENU)
    assert beats == [lanes(hand_slot(500, 3, 5, 2)), 0, 0, 0, 0, 0]


def test_tie_one_column_beyond_the_cut_keeps_both():
    beats, _, _ = ring({1: [jet(1000, 5, 12)], 2: [jet(1000, 5, 4)]}, **TIE_MENU)
    assert beats == [0, lanes(hand_slot(250, 12, 5, 1)), lanes(hand_slot(250, 4, 5, 1)), 0, 0, 0]


@pytest.mark.parametrize("high, low, reporter", [(2000, 1500, 5), (1500, 2000, 0)])
def test_wrap_between_instance_5_and_0(high, low, reporter):
    # Instance 5 phi 15 and instance 0 phi 0 are one column apart: SUM 3500, ET 875
    beats, _, _ = ring({5: [jet(high, 7, 15)], 0: [jet(low, 7, 0)]}, lrj_merge=1)
    phi = 15 if reporter == 5 else 0
    assert beats[reporter] == lanes(hand_slot(875, phi, 7, 2))
    assert beats[5 - reporter] == 0
    assert beats[1:5] == [0, 0, 0, 0]


def test_subjet_count_clips_at_15():
    # 12 jets of SUM 11934 in instance 1 and 4 of SUM 1994 in instance 2, all within R:
    # 16 subjets clip at 15, SUM 13928, ET 13930 >> 2 = 3482
    first = [jet(1000 - i, i // 8, 8 + i % 8) for i in range(12)]
    second = [jet(500 - i, 0, i) for i in range(4)]
    beats, _, _ = ring({1: first, 2: second}, lrj_merge=1)
    assert beats[1] == lanes(hand_slot(3482, 8, 0, 15))
    assert beats[2] == 0


def test_et_clips_only_after_merging():
    # 300000 alone is ET 75000; with 250000 merged, 550002 >> 2 = 137500 clips to 131071, saturated
    beats, _, _ = ring({1: [jet(300000, 4, 10)], 2: [jet(250000, 4, 1)]}, lrj_merge=1)
    assert beats[1] == lanes(hand_slot(131071, 10, 4, 2, 1))
    beats, _, _ = ring({1: [jet(300000, 4, 10)], 2: [jet(250000, 4, 1)]})
    assert beats[1] == lanes(hand_slot(75000, 10, 4, 1)) and beats[2] == lanes(hand_slot(62500, 1, 4, 1))


def test_largest_merged_sum_fits():
    # 24 jets at full scale: 24 x 2097151 = 50331624, beyond 25 bits and within 26
    full = (1 << 21) - 1
    first = [jet(full, i // 8, 8 + i % 8) for i in range(12)]
    second = [jet(full, 4 + i // 8, i % 8) for i in range(12)]
    beats, outputs, _ = ring({1: first, 2: second}, lrj_merge=1)
    assert beats[1] == lanes(hand_slot(131071, 8, 0, 15, 1))
    assert beats[2] == 0
    # The piece of instance 1 carries its local SUM of 12 x 2097151 = 25165812 in 25 bits
    assert (outputs[1][1][1] >> 32) & 0xFFFFFFFF == 1 | (25165812 << 2) | (12 << 27)


@pytest.mark.parametrize("merge", [0, 1])
def test_pairs_8_and_9_columns_apart_across_a_boundary(merge):
    # The cut and tables at zero put every pair within R, so only the reach separates them
    beats, _, _ = ring({3: [jet(900, 2, 8)], 4: [jet(800, 2, 0)]}, lrj_merge=merge)
    if merge:
        assert beats[3:5] == [lanes(hand_slot(425, 8, 2, 2)), 0]
    else:
        assert beats[3:5] == [lanes(hand_slot(225, 8, 2, 1)), lanes(hand_slot(200, 0, 2, 1))]
    beats, _, _ = ring({3: [jet(900, 2, 8)], 4: [jet(800, 2, 1)]}, lrj_merge=merge)
    assert beats[3:5] == [lanes(hand_slot(225, 8, 2, 1)), lanes(hand_slot(200, 1, 2, 1))]


@pytest.mark.parametrize("merge", [0, 1])
def test_pairs_8_and_9_columns_apart_inside_one_instance(merge):
    beats, _, _ = ring({4: [jet(900, 2, 4), jet(800, 2, 12)]}, lrj_merge=merge)
    assert beats[4] == lanes(hand_slot(425, 4, 2, 2))
    beats, _, _ = ring({4: [jet(900, 2, 3), jet(800, 2, 12)]}, lrj_merge=merge)
    if merge:
        assert beats[4] == lanes(hand_slot(225, 3, 2, 1), hand_slot(200, 12, 2, 1))
    else:
        assert beats[4] == lanes(hand_slot(425, 3, 2, 2))


def test_unassigned_subjet_merges_across():
    # Instance 2's jet of 300 is below the seed threshold and joins instance 1's seed 2 columns away
    beats, outputs, _ = ring({1: [jet(1000, 6, 15)], 2: [jet(300, 6, 1)]}, lrj_merge=1, lrj_seed_thr=500)
    assert beats[1] == lanes(hand_slot(325, 15, 6, 2))
    assert beats[2] == 0
    assert (outputs[2][0][1] >> 32) & 0xFFFFFFFF == 2 | (300 << 2) | (1 << 27)


def test_check_word_of_the_reset_menu():
    assert Menu().check_word() == 0xD8A6
    assert loops.check_word(Menu()) == 0xD8A6


def test_check_word_covers_its_fields_only():
    base = Menu(lrj_merge=1, **ABC_MENU)
    assert base.check_word() == loops.check_word(base)
    for name, value in (("lrj_merge", 0), ("lrj_cut", 37), ("lrj_deta2", SQUARES[:31] + [0]),
                        ("dphi2", SQUARES[:8] + [0] * 8)):
        other = base.copy()
        setattr(other, name, value)
        assert other.check_word() == loops.check_word(other) != base.check_word(), name
    # DPHI2 entries 9 to 15, the menu ID and the thresholds are left out
    for name, value in (("dphi2", SQUARES[:9] + [7] * 7), ("menu_id", 5), ("lrj_thr", 99), ("lrj_count", 1)):
        other = base.copy()
        setattr(other, name, value)
        assert other.check_word() == base.check_word(), name

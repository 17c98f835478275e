# Dijet mass against float

import math
import random

from model import fixed
from model import global_stage as gs

DM_ERROR = 2.0 ** -13
COSD_ERROR = 2.0 ** -15


def geometry(eta_of_row):
    etas = [eta_of_row(row) for row in range(32)]
    return [round(4096 * math.cosh(eta)) for eta in etas], [round(4096 * math.sinh(eta)) for eta in etas]


# Barrel-like rows of 0.087 and a wider, uneven geometry reaching eta 2.6
GEOMETRIES = {
    "uniform": geometry(lambda row: (row - 15.5) * 0.087),
    "wide": geometry(lambda row: math.copysign(0.16 * abs(row - 15.5) + 0.002 * (row - 15.5) ** 2, row - 15.5)),
}


def cosd_real(d):
    return round(16384 * math.cos(2 * math.pi * d / 96)) / 16384


def cosh_minus_cos(cosh, sinh, row_a, row_b, d, exact_cosine):
    # Rounded tables can give cosh^2 - sinh^2 just under 1 in a row with itself. Take such a value as
    # zero, because a mass squared is never negative and COND_MASS 0 must pass every pair.
    cosine = math.cos(2 * math.pi * d / 96) if exact_cosine else cosd_real(d)
    return max(0.0, (cosh[row_a] * cosh[row_b] - sinh[row_a] * sinh[row_b]) / 2 ** 24 - cosine)


def ring_distance(g_a, g_b):
    d = abs(g_a - g_b)
    return 96 - d if d > 48 else d


def jet_frames(jets):
    """jets: (et, global phi, row) tuples; each goes to the input of its global phi."""
    by_input = [[] for _ in range(6)]
    for et, g, row in jets:
        by_input[g // 16].append(fixed.Jet(et=et, eta=row, phi=g % 16, sat=False))
    frames = []
    for index, objects in enumerate(by_input):
        beats = [0] * 10
        beats[0] = (index << 12) | (1 << 56)
        for slot, jet in enumerate(sorted(objects, key=lambda jet: -jet.et)):
            beats[1 + slot // 4] |= fixed.jet_slot(jet) << (32 * (slot % 4))
        frames.append(beats)
    return frames


def mass_menu(name, thr, mass, min_deta):
    cosh, sinh = GEOMETRIES[name]
    menu = gs.GlobalMenu(cosh=list(cosh), sinh=list(sinh))
    menu.conds[0] = gs.Condition(enable=True, kind=9, thr=thr, mass=mass, min_deta=min_deta, prescale=1)
    return menu


def random_jets(rng, count):
    used = set()
    jets = []
    values = rng.sample(range(1, rng.choice((3000, 60000, 1 << 21))), count)
    for et in values:
        g = rng.randrange(96)
        while g in used or sum(1 for _, other, _ in jets if other // 16 == g // 16) == 12:
            g = rng.randrange(96)
        used.add(g)
        jets.append((et, g, rng.randrange(32)))
    return jets


def run_random(name, exact_cosine, seed):
    margin_per_gev2 = 2 * (DM_ERROR + (COSD_ERROR if exact_cosine else 0.0))
    rng = random.Random(seed)
    decided = undecided = passes = 0
    for case in range(1500):
        jets = random_jets(rng, rng.randrange(0, 8))
        leading = sorted(jets, key=lambda jet: -jet[0])[:4]
        thr = rng.choice((0, rng.randrange(0, 4000)))
        min_deta = rng.choice((0, 0, rng.randrange(0, 12)))
        cosh, sinh = GEOMETRIES[name]

        # Float mass squared and its allowed error for every pair that qualifies
        pairs = []
        for a in range(len(leading)):
            for b in range(a + 1, len(leading)):
                (et_a, g_a, row_a), (et_b, g_b, row_b) = leading[a], leading[b]
                if et_a < thr or et_b < thr or abs(row_a - row_b) < min_deta:
                    continue
                energy = (et_a / 32) * (et_b / 32)
                value = cosh_minus_cos(cosh, sinh, row_a, row_b, ring_distance(g_a, g_b), exact_cosine)
                pairs.append((2 * energy * value, margin_per_gev2 * energy * (1 + 1e-9) + 1e-9))
        draw = rng.random()
        if pairs and draw < 0.7:
            # Put the threshold near a pair's mass, some within a few of its errors
            target, error = rng.choice(pairs)
            if draw < 0.3:
                mass = int(target + rng.uniform(-4, 4) * error)
            else:
                mass = int(target * rng.uniform(0.9, 1.1))
            mass = max(0, min((1 << 32) - 1, mass))
        else:
            mass = rng.randrange(0, 1 << rng.choice((8, 16, 32)))

        clear = any(value - mass > error for value, error in pairs)
        close = any(abs(value - mass) <= error for value, error in pairs)
        if close and not clear:
            undecided += 1
            continue
        result = gs.compute(jet_frames(jets), 0, True, mass_menu(name, thr, mass, min_deta))
        assert bool(result.passed & 1) == clear, (
            f"{name}: jets {jets}, THR {thr}, MIN_DETA {min_deta}, COND_MASS {mass}, pairs {pairs}")
        decided += 1
        passes += clear
    assert decided > 1000 and passes > 100 and decided - passes > 100
    print(f"mass {name} {'exact cosine' if exact_cosine else 'table cosine'}: {decided} crossings decided "
          f"({passes} pass), {undecided} within the error of the threshold left out")


def test_uniform_rows_table_cosine():
    run_random("uniform", False, 31)


def test_wide_rows_table_cosine():
    run_random("wide", False, 32)


def test_uniform_rows_exact_cosine():
    run_random("uniform", True, 33)


def test_wide_rows_exact_cosine():
    run_random("wide", True, 34)


def test_dm_error_over_every_pair(capsys):
    # Measure the rounding of DM over every row pair and phi distance of both geometries
    for name, (cosh, sinh) in GEOMETRIES.items():
        menu = gs.GlobalMenu(cosh=list(cosh), sinh=list(sinh))
        worst_table = worst_exact = 0.0
        for row_a in range(32):
            for row_b in range(32):
                for d in range(49):
                    dm = gs.mass_dm(menu, gs.GlobalObject("jet", 1, 0, row_a), gs.GlobalObject("jet", 1, d, row_b))
                    assert 0 <= dm < (1 << 20) - 1
                    worst_table = max(worst_table, abs(dm / 4096 - cosh_minus_cos(cosh, sinh, row_a, row_b, d, False)))
                    worst_exact = max(worst_exact, abs(dm / 4096 - cosh_minus_cos(cosh, sinh, row_a, row_b, d, True)))
        with capsys.disabled():
            print(f"\nmass {name}: worst DM error {worst_table * 2 ** 13:.4f} x 2^-13 against the COSD values, "
                  f"{worst_exact * 2 ** 13:.4f} x 2^-13 against the exact cosine")
        assert worst_table <= DM_ERROR * (1 + 1e-9)
        assert worst_exact <= (DM_ERROR + COSD_ERROR) * (1 + 1e-9)


def test_cosd_table():
    # Hand values of the cosine table at the angles with exact cosines
    expected = {0: 16384, 8: 14189, 12: 11585, 16: 8192, 24: 0, 32: -8192, 36: -11585, 40: -14189, 48: -16384}
    for d, value in expected.items():
        assert gs.COSD[d] == value, f"COSD[{d}] = {gs.COSD[d]}"
    assert len(gs.COSD) == 49
    print("mass: COSD at 0, 30, 45, 60, 90 and their mirrors as computed by hand")


# Exact threshold cases
def threshold_case(cosh_a, sinh_a, cosh_b, sinh_b, d, et_a, et_b, product, min_deta=0, rows=(3, 9), thr=0):
    """product: ETa * ETb * DM worked out by hand. COND_MASS at the exact quotient passes, one above fails."""
    cosh = [4096] * 32
    sinh = [0] * 32
    cosh[rows[0]], sinh[rows[0]], cosh[rows[1]], sinh[rows[1]] = cosh_a, sinh_a, cosh_b, sinh_b
    jets = [(et_a, 0, rows[0]), (et_b, d, rows[1])]
    outcomes = []
    for mass in (product >> 21, (product >> 21) + 1):
        menu = gs.GlobalMenu(cosh=cosh, sinh=sinh)
        menu.conds[0] = gs.Condition(enable=True, kind=9, thr=thr, mass=mass, min_deta=min_deta)
        outcomes.append(bool(gs.compute(jet_frames(jets), 0, True, menu).passed & 1))
    return outcomes


def test_threshold_unit_cosh_right_angle():
    # CH = 4096 * 4096 = 2^24, COSD[24] = 0, DM = (2^24 + 2^11) >> 12 = 4096
    assert threshold_case(4096, 0, 4096, 0, 24, 2048, 1024, 2048 * 1024 * 4096) == [True, False]
    print("mass: cosh 1, 90 degrees, DM 4096 passes at its exact threshold and fails one above")


def test_threshold_signed_sinh_sixty_degrees():
    # CH = 6000 * 5000 - 3000 * (-2000) = 36000000, DIFF = 36000000 - 8192 * 1024 = 27611392,
    # DM = (27611392 + 2048) >> 12 = 6741
    product = 3000 * 1700 * 6741
    assert 27611392 + 2048 == 6741 * 4096 + 2304
    assert threshold_case(6000, 3000, 5000, -2000, 16, 3000, 1700, product) == [True, False]
    print("mass: signed SINH at 60 degrees, DM 6741, passes at floor(ETa ETb DM / 2^21) and fails one above")


def test_threshold_half_rounds_up():
    # CH = 4097 * 6144 = 25171968 = 6145.5 * 4096, so DM rounds half up to 6146
    assert 4097 * 6144 == 6145 * 4096 + 2048
    product = 1024 * 2048 * 6146
    assert threshold_case(4097, 0, 6144, 0, 24, 1024, 2048, product) == [True, False]
    print("mass: a DIFF of exactly half an LSB rounds up to DM 6146")


def test_threshold_opposite_phi():
    # COSD[48] = -16384, so DIFF = 2^24 + 2^24 and DM = 8192
    assert threshold_case(4096, 0, 4096, 0, 48, 5000, 777, 5000 * 777 * 8192) == [True, False]
    print("mass: back-to-back jets, DM 8192")


def test_threshold_negative_difference_clamps_to_zero():
    # CH = 4095^2 = 16769025 < COSD[0] * 2^10 = 2^24, so DM = 0 and only COND_MASS 0 passes
    assert threshold_case(4095, 0, 4095, 0, 0, 100000, 100000, 0) == [True, False]
    print("mass: DIFF below zero gives DM 0")


def test_threshold_clip_at_full_scale():
    # CH = (2^20 - 1)^2 is far above 2^32, so DM clips to 2^20 - 1
    top = (1 << 20) - 1
    assert threshold_case(top, 0, top, 0, 0, 2048, 1024, 2048 * 1024 * top) == [True, False]
    print("mass: DM clips at 2^20 - 1")


def test_min_deta_and_threshold_edges():
    # Rows 3 and 9 are 6 apart: MIN_DETA 6 keeps the pair and 7 drops it
    product = 2048 * 1024 * 4096
    assert threshold_case(4096, 0, 4096, 0, 24, 2048, 1024, product, min_deta=6) == [True, False]
    assert threshold_case(4096, 0, 4096, 0, 24, 2048, 1024, product, min_deta=7) == [False, False]

    # THR equal to the smaller ET keeps the pair, one above drops it
    assert threshold_case(4096, 0, 4096, 0, 24, 2048, 1024, product, thr=1024) == [True, False]
    assert threshold_case(4096, 0, 4096, 0, 24, 2048, 1024, product, thr=1025) == [False, False]
    print("mass: MIN_DETA and THR pass on the edge and block one beyond")


def test_only_first_four_jets():
    # Jets 0 to 3 lie together and jet 4 far away, so only a pair with jet 4 would pass
    jets = [(5000, 0, 10), (4900, 1, 10), (4800, 2, 10), (4700, 3, 10), (4600, 48, 31)]
    menu = gs.GlobalMenu()
    menu.conds[0] = gs.Condition(enable=True, kind=9, mass=20000)
    assert not gs.compute(jet_frames(jets), 0, True, menu).passed & 1
    jets[3] = (4700, 48, 31)
    assert gs.compute(jet_frames(jets), 0, True, menu).passed & 1
    print("mass: a fifth jet takes no part, the same jet fourth does")

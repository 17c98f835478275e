# Anomaly score rule in plain loops

import numpy as np
import pytest

from model import fixed, spec
from model.menu import Menu

ROWS, COLS = spec.NUM_ROWS, spec.NUM_COLS
REGIONS, HIDDEN = 32, 16
REGION_MAX, HIDDEN_MAX, SCORE_MAX = 1023, 255, 65535
BIAS_MIN, BIAS_MAX = -(1 << 19), (1 << 19) - 1
RANDOM_NETWORKS = 3000
RANDOM_CROSSINGS = 200


def rounded(value, shift):
    """round(value / 2^shift), half up, for a non-negative value."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def region_towers(region):
    k, m = divmod(region, 4)
    for row in range(4 * k, 4 * k + 4):
        for col in range(spec.CORE_FIRST + 4 * m, spec.CORE_FIRST + 4 * m + 4):
            yield row, col


def regions(et, sat):
    """Region values, exact sums and saturation from the calibrated towers."""
    values, sums, saturated = [], [], []
    for region in range(REGIONS):
        total, hit = 0, False
        for row, col in region_towers(region):
            total += int(et[row][col])
            hit = hit or bool(sat[row][col])
        sums.append(total)
        saturated.append(hit)
        values.append(REGION_MAX if hit else min(REGION_MAX, rounded(total, 4)))
    return values, sums, saturated


def network(x, weights, bias, out, offset, shift1, shift2):
    """a, h, z and the score."""
    a, h = [], []
    for j in range(HIDDEN):
        total = bias[j]
        for i in range(REGIONS):
            total += weights[j][i] * x[i]
        a.append(total)
        h.append(min(HIDDEN_MAX, rounded(max(0, total), shift1)))
    z = offset
    for j in range(HIDDEN):
        z += out[j] * h[j]
    return a, h, z, min(SCORE_MAX, rounded(max(0, z), shift2))


def crossing(et, sat, weights, menu):
    """Score, flag and saturated bit of one crossing under the menu's anomaly fields."""
    if not menu.anomaly_enable:
        return 0, False, False
    x, _, saturated = regions(et, sat)
    score = network(x, weights, menu.anomaly_bias, menu.anomaly_out_weight, menu.anomaly_offset,
                    menu.anomaly_shift1, menu.anomaly_shift2)[3]
    return score, score >= menu.anomaly_thr, any(saturated)


def weight_word(weights, group, word):
    """ANOMALY_W[b][group][word]: byte k is W[4 (word mod 4) + k][4 group + word div 4]."""
    data = 0
    for k in range(4):
        data |= (weights[4 * (word % 4) + k][4 * group + word // 4] & 0xFF) << (8 * k)
    return data


def beat_fields(beats):
    """Score, flag and saturated bit of beat 9, and bits 58 and 59 of beat 0."""
    nine = beats[9] >> 64
    return nine & 0xFFFF, (nine >> 16) & 1, (nine >> 17) & 1, (beats[0] >> 58) & 1, (beats[0] >> 59) & 1


# Random networks and images
def random_image(rng):
    """Calibrated ET and saturation of 32 x 24 towers, from empty to far past the region clip."""
    scale = int(rng.choice([4, 64, 1024, 8192, 16383]))
    et = rng.integers(0, scale + 1, (ROWS, COLS)) * (rng.random((ROWS, COLS)) < rng.uniform(0.05, 1.0))
    sat = rng.random((ROWS, COLS)) < rng.choice([0.0, 0.0, 0.002, 0.02])
    et = np.where(sat, 2 * spec.CAL_FULL_SCALE, et)
    return et.astype(np.int64), sat


def random_menu(rng):
    menu = Menu()
    menu.anomaly_enable = int(rng.random() < 0.9)
    menu.anomaly_shift1, menu.anomaly_shift2 = (int(s) for s in rng.integers(0, 16, 2))
    bias_scale = int(rng.choice([1 << 8, 1 << 14, 1 << 19]))
    menu.anomaly_bias = [int(b) for b in np.clip(rng.integers(-bias_scale, bias_scale, HIDDEN), BIAS_MIN, BIAS_MAX)]
    menu.anomaly_out_weight = [int(v) for v in rng.integers(-128, 128, HIDDEN)]
    menu.anomaly_offset = int(rng.integers(BIAS_MIN, BIAS_MAX + 1)) if rng.random() < 0.5 else int(
        rng.integers(-2000, 2000))
    menu.anomaly_thr = int(rng.integers(0, SCORE_MAX + 1)) if rng.random() < 0.5 else int(rng.integers(0, 300))
    return menu


def random_weights(rng):
    low, high = [(-128, 128), (-128, 1), (0, 128), (-4, 5)][int(rng.integers(4))]
    return rng.integers(low, high, (HIDDEN, REGIONS)).astype(np.int64)


def test_random_networks_against_the_model():
    rng = np.random.default_rng(6201)
    seen = dict.fromkeys(["relu hidden", "relu output", "hidden clip", "score clip", "region clip", "saturated",
                          "flagged", "not flagged", "disabled"], 0)
    for index in range(RANDOM_NETWORKS):
        et, sat = random_image(rng)
        weights, menu = random_weights(rng), random_menu(rng)
        x, sums, saturated = regions(et, sat)
        model_x, model_sat = fixed.anomaly_regions(et, sat)
        assert list(model_x) == x and list(model_sat) == saturated, f"network {index}: regions differ"
        assert list(fixed.anomaly_region_sums(et, sat)[0]) == sums

        a, h, z, score = network(x, weights, menu.anomaly_bias, menu.anomaly_out_weight, menu.anomaly_offset,
                                 menu.anomaly_shift1, menu.anomaly_shift2)
        result = fixed.anomaly_network(x, weights, menu, np.array(saturated))
        assert list(result.a) == a and list(result.h) == h and result.z == z and result.score == score, \
            f"network {index}: a, h, z or score differs"
        assert list(fixed.anomaly_layer1(x, weights, menu.anomaly_bias, menu.anomaly_shift1)[0]) == a
        assert fixed.anomaly_layer2(h, menu.anomaly_out_weight, menu.anomaly_offset, menu.anomaly_shift2) == (z, score)

        expected = crossing(et, sat, weights, menu)
        whole = fixed.anomaly(et, sat, menu, weights)
        assert (whole.score, bool(whole.flag), bool(whole.sat)) == expected, f"network {index}: crossing differs"

        assert -(1 << 23) <= min(a) and max(a) < 1 << 23 and -(1 << 20) <= z < 1 << 20
        seen["relu hidden"] += any(v < 0 for v in a)
        seen["relu output"] += z < 0
        seen["hidden clip"] += any(rounded(max(0, v), menu.anomaly_shift1) > HIDDEN_MAX for v in a)
        seen["score clip"] += rounded(max(0, z), menu.anomaly_shift2) > SCORE_MAX
        seen["region clip"] += any(not s and v == REGION_MAX for v, s in zip(x, saturated))
        seen["saturated"] += any(saturated)
        seen["flagged"] += expected[1]
        seen["not flagged"] += menu.anomaly_enable and not expected[1]
        seen["disabled"] += not menu.anomaly_enable
    print(f"{RANDOM_NETWORKS} random networks: {seen}")
    assert all(count >= 50 for count in seen.values())


def random_raw(rng):
    em = rng.integers(0, 40, (ROWS, COLS))
    had = rng.integers(0, 40, (ROWS, COLS))
    for _ in range(int(rng.integers(0, 40))):
        row, col = int(rng.integers(ROWS)), int(rng.integers(COLS))
        em[row, col], had[row, col] = rng.integers(0, 256, 2)
    menu = Menu()
    menu.em_gain = [int(g) for g in rng.integers(200, 2048, ROWS)]
    menu.had_gain = [int(g) for g in rng.integers(200, 2048, ROWS)]
    menu.em_offset = [int(o) for o in rng.integers(-4000, 4000, ROWS)]
    menu.had_offset = [int(o) for o in rng.integers(-4000, 4000, ROWS)]
    menu.hot_mask = [int(m) for m in rng.integers(0, 1 << 32, COLS, dtype=np.uint64)
                     & rng.integers(0, 1 << 32, COLS, dtype=np.uint64) & rng.integers(0, 1 << 32, COLS, dtype=np.uint64)]
    menu.oot_mode, menu.oot_thr = int(rng.integers(3)), int(rng.integers(0, 3000))
    menu.anomaly_enable, menu.anomaly_shift1, menu.anomaly_shift2 = 1, int(rng.integers(4, 9)), int(rng.integers(0, 4))
    menu.anomaly_bias = [int(b) for b in rng.integers(-3000, 3000, HIDDEN)]
    menu.anomaly_out_weight = [int(v) for v in rng.integers(-128, 128, HIDDEN)]
    menu.anomaly_thr = int(rng.integers(0, 5000))
    timing = (rng.random((ROWS, COLS)) < 0.2).astype(np.int64)
    bad_links = sum(1 << int(link) for link in rng.choice(COLS, int(rng.integers(0, 3)), replace=False))
    return em, had, timing, bad_links, menu


def test_raw_crossings_with_masks_and_rejection():
    """Towers from the calibration loops of test_oot_rule, then regions and network in loops."""
    import test_oot_rule
    rng = np.random.default_rng(6202)
    masked_saturated = 0
    for index in range(RANDOM_CROSSINGS):
        em, had, timing, bad_links, menu = random_raw(rng)
        # Saturated towers, some of them under the hot mask or on a bad link
        for _ in range(int(rng.integers(0, 6))):
            row, col = int(rng.integers(ROWS)), int(rng.integers(COLS))
            em[row, col] = spec.RAW_SATURATED
            if rng.random() < 0.5:
                menu.hot_mask[col] |= 1 << row
            masked_saturated += bool((menu.hot_mask[col] >> row) & 1 or (bad_links >> col) & 1) \
                and spec.CORE_FIRST <= col < spec.CORE_FIRST + spec.CORE_COLS
        weights = random_weights(rng)
        towers = test_oot_rule.reference(em, had, timing, menu, bad_links)[0]
        et = [[towers[row, col][0] + towers[row, col][1] for col in range(COLS)] for row in range(ROWS)]
        sat = [[towers[row, col][2] for col in range(COLS)] for row in range(ROWS)]
        expected = crossing(et, sat, weights, menu)
        result = fixed.run(em, had, menu, 0, bad_links, timing=timing.astype(bool), weights=weights)
        beats = fixed.frame_beats(result, 0, 0, menu.menu_id, bad_links, True, False, 0)
        score, flag, saturated, copy, missing = beat_fields(beats)
        assert (score, bool(flag), bool(saturated)) == expected, f"crossing {index}: beat 9 differs"
        assert copy == flag and missing == 0
        raw = fixed.anomaly_from_raw(em, had, menu, weights, bad_links, timing.astype(bool))
        assert (raw.score, bool(raw.flag), bool(raw.sat)) == expected
    print(f"{RANDOM_CROSSINGS} raw crossings, {masked_saturated} saturated core towers masked or on a bad link")
    assert masked_saturated >= 100


# Worked examples
def blank_image():
    return np.zeros((ROWS, COLS), dtype=np.int64), np.zeros((ROWS, COLS), dtype=bool)


def one_unit(region, weight, out):
    weights = np.zeros((HIDDEN, REGIONS), dtype=np.int64)
    weights[3][region] = weight
    menu = Menu(anomaly_enable=1)
    menu.anomaly_out_weight = [0] * HIDDEN
    menu.anomaly_out_weight[3] = out
    return weights, menu


def both(et, sat, weights, menu):
    expected = crossing(et, sat, weights, menu)
    result = fixed.anomaly(et, sat, menu, weights)
    assert (result.score, bool(result.flag), bool(result.sat)) == expected
    return expected


def test_one_region_lit():
    # Region 9 holds rows 8 to 11 and link columns 8 to 11
    et, sat = blank_image()
    et[8, 8], et[11, 11] = 1000, 600
    weights, menu = one_unit(9, 2, 3)
    assert regions(et, sat)[0][9] == 100 and sum(regions(et, sat)[0]) == 100
    assert both(et, sat, weights, menu) == (600, True, False)
    menu.anomaly_shift1, menu.anomaly_shift2 = 1, 2
    assert both(et, sat, weights, menu) == (75, True, False)

    # The next column belongs to region 10, which has no weight
    et[8, 12] = 5000
    assert both(et, sat, weights, menu) == (75, True, False)
    print("region 9 at 100 through unit 3: 600, and 75 with s1 = 1 and s2 = 2")


def test_rounding_ties_round_up():
    et, sat = blank_image()
    weights, menu = one_unit(0, 1, 1)
    et[0, 4] = 24
    assert regions(et, sat)[0][0] == 2
    et[0, 4] = 23
    assert regions(et, sat)[0][0] == 1

    # a = 6 at s1 = 2 and z = 3 at s2 = 1 are both ties
    et[0, 4] = 6 * 16
    menu.anomaly_shift1 = 2
    assert both(et, sat, weights, menu) == (2, True, False)
    menu.anomaly_out_weight[3] = 1
    menu.anomaly_offset = 1
    menu.anomaly_shift2 = 1
    assert network([6] + [0] * 31, weights, menu.anomaly_bias, menu.anomaly_out_weight, 1, 2, 1)[2:] == (3, 2)
    assert both(et, sat, weights, menu) == (2, True, False)
    et[0, 4] = 5 * 16
    assert network([5] + [0] * 31, weights, menu.anomaly_bias, menu.anomaly_out_weight, 1, 2, 1)[1][3] == 1
    print("1.5 rounds to 2 in the region, the hidden unit and the score")


def test_relu_before_rounding():
    et, sat = blank_image()
    et[0, 4] = 16
    weights, menu = one_unit(0, -1, 5)
    assert both(et, sat, weights, menu) == (0, True, False)
    menu.anomaly_bias = [0] * HIDDEN
    menu.anomaly_bias[3] = 2
    assert both(et, sat, weights, menu) == (5, True, False)

    # A negative output sum gives 0, and a threshold of 1 is then not met
    menu.anomaly_offset = -6
    menu.anomaly_thr = 1
    assert both(et, sat, weights, menu) == (0, False, False)
    menu.anomaly_offset = -5
    assert both(et, sat, weights, menu) == (0, False, False)
    menu.anomaly_offset = -4
    assert both(et, sat, weights, menu) == (1, True, False)
    print("a = -1 gives h = 0, z = -1 gives score 0")


def test_hidden_clip_at_255():
    et, sat = blank_image()
    weights, menu = one_unit(0, 1, 1)
    for value, shift1, h in [(255, 0, 255), (256, 0, 255), (509, 1, 255), (510, 1, 255), (511, 1, 255),
                             (507, 1, 254), (1023, 0, 255)]:
        et[0, 4] = 16 * value
        menu.anomaly_shift1 = shift1
        assert both(et, sat, weights, menu)[0] == h
    print("h clips at 255 after rounding")


def test_score_clip_at_65535():
    h = [255] + [0] * 15
    for offset, shift2, score in [(65535 - 255 * 127, 0, 65535), (65536 - 255 * 127, 0, 65535),
                                  (65534 - 255 * 127, 0, 65534), (131069 - 255 * 127, 1, 65535),
                                  (131070 - 255 * 127, 1, 65535), (131068 - 255 * 127, 1, 65534),
                                  (BIAS_MAX, 0, 65535), (BIAS_MAX, 3, 65535), (BIAS_MAX, 4, 34792)]:
        out = [127] + [0] * 15
        expected = min(SCORE_MAX, rounded(max(0, offset + 127 * 255), shift2))
        assert expected == score
        assert fixed.anomaly_layer2(h, out, offset, shift2)[1] == score
    print("the score clips at 65535 after rounding")


def test_saturation_and_enable():
    et, sat = blank_image()
    weights, menu = one_unit(5, 1, 1)
    # Region 5 holds rows 4 to 7 and link columns 8 to 11
    et[4, 8], sat[4, 8] = 2 * spec.CAL_FULL_SCALE, True
    assert regions(et, sat)[0][5] == REGION_MAX
    assert both(et, sat, weights, menu) == (255, True, True)
    sat[4, 8] = False
    assert regions(et, sat)[0][5] == REGION_MAX
    assert both(et, sat, weights, menu) == (255, True, False)

    # A saturated halo tower is in no region
    et[4, 8] = 0
    et[4, 3], sat[4, 3] = 2 * spec.CAL_FULL_SCALE, True
    assert both(et, sat, weights, menu) == (0, True, False)
    menu.anomaly_enable = 0
    et[4, 8], sat[4, 8] = 2 * spec.CAL_FULL_SCALE, True
    assert both(et, sat, weights, menu) == (0, False, False)
    print("saturation forces 1023 and the bit, a halo tower does neither, ENABLE clear gives zeros")


def test_extreme_accumulators():
    x = [REGION_MAX] * REGIONS
    weights = np.array([[127] * REGIONS] * 8 + [[-128] * REGIONS] * 8)
    a, h, z, score = network(x, weights, [BIAS_MAX] * 8 + [BIAS_MIN] * 8, [127] * HIDDEN, BIAS_MAX, 15, 4)
    assert a[0] == BIAS_MAX + 32 * 1023 * 127 and a[15] == BIAS_MIN - 32 * 1023 * 128
    assert a[15] == -(1 << 23) + 3674112 and h == [143] * 8 + [0] * 8
    menu = Menu(anomaly_enable=1, anomaly_shift1=15, anomaly_shift2=4, anomaly_offset=BIAS_MAX)
    menu.anomaly_bias = [BIAS_MAX] * 8 + [BIAS_MIN] * 8
    menu.anomaly_out_weight = [127] * HIDDEN
    result = fixed.anomaly_network(x, weights, menu)
    assert list(result.a) == a and result.score == score == (z + 8) >> 4

    # The output sum at both ends
    assert fixed.anomaly_layer2([255] * HIDDEN, [127] * HIDDEN, BIAS_MAX, 4) == (BIAS_MAX + 16 * 255 * 127, 65153)
    assert fixed.anomaly_layer2([255] * HIDDEN, [-128] * HIDDEN, BIAS_MIN, 0) == (BIAS_MIN - 16 * 255 * 128, 0)
    print(f"a from {a[15]} to {a[0]}, z from {BIAS_MIN - 16 * 255 * 128} to {BIAS_MAX + 16 * 255 * 127}")


def test_weight_word_layout():
    rng = np.random.default_rng(6203)
    weights = rng.integers(-128, 128, (HIDDEN, REGIONS))
    words = fixed.weight_words(weights)
    for group in range(8):
        for word in range(16):
            assert int(words[group][word]) == weight_word(weights, group, word)
    assert (fixed.weights_from_words(words) == weights).all()
    # Byte 2 of word 7 of row 3 is W[14][13]
    assert (weight_word(weights, 3, 7) >> 16) & 0xFF == weights[14][13] & 0xFF
    print("random weights pack into 8 x 16 words and back, byte 2 of word 7 of row 3 is W[14][13]")


def test_layer1_matrix_product_in_every_case():
    """W @ x + b against the model's a_j for every scored crossing of every anomaly case."""
    import test_anomaly_cases
    checked = 0
    for name in sorted(test_anomaly_cases.BUILDERS):
        for crossing in test_anomaly_cases.scored(name):
            anomaly = crossing.result.anomaly
            x = np.asarray(anomaly.regions, dtype=np.int64)
            product = np.asarray(crossing.weights, dtype=np.int64) @ x + np.asarray(crossing.menu.anomaly_bias)
            assert (product == anomaly.a).all(), f"{name} crossing {crossing.index}: a differs from W @ x + b"
            checked += 1
    print(f"W @ x + b matches a in {checked} crossings")
    assert checked >= 1000

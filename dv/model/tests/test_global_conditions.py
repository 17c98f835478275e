# Conditions and ring sums

import math
import random

from model import fixed
from model import global_stage as gs

ET_BITS = {"jet": 21, "eg": 14, "tau": 18, "lrj": 17}
SIZES = {"jet": 12, "eg": 8, "tau": 4, "lrj": 4}
FIRST_BEAT = {"jet": 1, "eg": 4, "tau": 7, "lrj": 8}
KIND_TYPE = {"jet": 0, "eg": 1, "tau": 2, "lrj": 3}


def random_object(kind, rng):
    et = rng.randrange(1 << ET_BITS[kind]) if rng.random() < 0.5 else rng.randrange(200)
    eta, phi = rng.randrange(32), rng.randrange(16)
    iso, hoe, sat = rng.random() < 0.5, rng.random() < 0.5, rng.random() < 0.05
    if kind == "jet":
        return fixed.Jet(et=et, eta=eta, phi=phi, sat=sat), fixed.jet_slot
    if kind == "eg":
        return fixed.EGamma(et=et, eta=eta, phi=phi, iso=iso, hoe=hoe, sat=sat), fixed.eg_slot
    if kind == "tau":
        return fixed.Tau(et=et, eta=eta, phi=phi, iso=iso, sat=sat), fixed.tau_slot
    return fixed.LargeJet(et=et, eta=eta, phi=phi, subjets=1, sat=sat), fixed.lrjet_slot


def random_crossing(rng):
    """Frames and, for the expected values, every object with its input and the sums of each input."""
    frames = []
    objects = {kind: [] for kind in SIZES}
    inputs = []
    for index in range(6):
        beats = [0] * 10
        flag = rng.random() < 0.2
        beats[0] = (index << 12) | (1 << 56) | (int(flag) << 58)
        for kind, size in SIZES.items():
            drawn = [random_object(kind, rng) for _ in range(rng.randrange(size + 1))]
            drawn.sort(key=lambda item: -item[0].et)
            for slot, (obj, encode) in enumerate(drawn):
                beats[FIRST_BEAT[kind] + slot // 4] |= encode(obj) << (32 * (slot % 4))
                objects[kind].append((-obj.et, index, slot, obj))
        sums = {"et": rng.randrange(1 << 23), "ht": rng.randrange(1 << 30),
                "ex": rng.randrange(-(1 << 23), 1 << 23), "ey": rng.randrange(-(1 << 23), 1 << 23)}
        sats = {name: rng.random() < 0.05 for name in ("et", "ht", "ex", "ey")}
        beats[6] = (sums["et"] | (sats["et"] << 31) | (sums["ht"] << 32) | (sats["ht"] << 63)
                    | ((sums["ex"] & 0x7FFFFFFF) << 64) | (sats["ex"] << 95)
                    | ((sums["ey"] & 0x7FFFFFFF) << 96) | (sats["ey"] << 127))
        score = rng.randrange(1 << 16) if rng.random() < 0.7 else 0
        beats[9] = score << 64
        frames.append(beats)
        inputs.append({"sums": sums, "sats": sats, "flag": flag, "score": score})
    listed = {kind: [entry[3] for entry in sorted(entries, key=lambda entry: entry[:3])[:SIZES[kind]]]
              for kind, entries in objects.items()}
    return frames, listed, inputs


def read_bits(beats, msb, lsb, signed=False):
    frame = sum(beat << (128 * number) for number, beat in enumerate(beats))
    value = (frame >> lsb) & ((1 << (msb - lsb + 1)) - 1)
    if signed and value >> (msb - lsb):
        value -= 1 << (msb - lsb + 1)
    return value


def object_passes(kind, obj, condition):
    if obj.et < condition.thr or not condition.eta_low <= obj.eta <= condition.eta_high:
        return False
    if condition.iso and kind in ("eg", "tau") and not obj.iso:
        return False
    return not (condition.hoe and kind == "eg" and not obj.hoe)


def random_condition(rng, kind_type, thr_top):
    low = rng.randrange(32)
    high = rng.choice((31, rng.randrange(32)))
    return gs.Condition(enable=rng.random() < 0.9, kind=kind_type, count=rng.randrange(4), iso=rng.random() < 0.3,
                        hoe=rng.random() < 0.3, score=rng.random() < 0.5, eta_low=low, eta_high=high,
                        thr=rng.randrange(thr_top), prescale=1)


def test_object_conditions():
    rng = random.Random(71)
    checked = passes = 0
    for case in range(400):
        frames, listed, _ = random_crossing(rng)
        menu = gs.GlobalMenu()
        for index in range(32):
            kind = list(SIZES)[index % 4]
            top = 1 << ET_BITS[kind] if rng.random() < 0.3 else 300
            menu.conds[index] = random_condition(rng, KIND_TYPE[kind], top)
        result = gs.compute(frames, 0, True, menu)
        for index, condition in enumerate(menu.conds):
            kind = list(SIZES)[index % 4]
            count = sum(1 for obj in listed[kind] if object_passes(kind, obj, condition))
            expected = condition.enable and count >= condition.count + 1
            assert bool(result.passed >> index & 1) == expected, f"condition {index} {condition}"
            checked += 1
            passes += expected
    assert passes > checked // 10 and checked - passes > checked // 10
    print(f"conditions: {checked} object conditions, {passes} passing, match a direct count")


def test_ring_sums_and_sum_conditions():
    rng = random.Random(72)
    for case in range(500):
        frames, _, inputs = random_crossing(rng)
        total = {name: sum(item["sums"][name] for item in inputs) for name in ("et", "ht", "ex", "ey")}
        sat = {name: any(item["sats"][name] for item in inputs) for name in ("et", "ht", "ex", "ey")}
        menu = gs.GlobalMenu()
        thr_et = rng.choice((rng.randrange(1 << 32), total["et"], total["et"] + 1, max(0, total["et"] - 1)))
        thr_ht = rng.choice((rng.randrange(1 << 32), min((1 << 32) - 1, total["ht"]), (1 << 32) - 1))
        menu.conds[0] = gs.Condition(enable=True, kind=4, thr=thr_et)
        menu.conds[1] = gs.Condition(enable=True, kind=5, thr=thr_ht)
        result = gs.compute(frames, 0, True, menu)
        assert (result.sum_et, result.sum_ht, result.sum_ex, result.sum_ey) == (
            total["et"], total["ht"], total["ex"], total["ey"])
        assert (result.sum_et_sat, result.sum_ht_sat, result.sum_ex_sat, result.sum_ey_sat) == (
            sat["et"], sat["ht"], sat["ex"], sat["ey"])
        assert bool(result.passed & 1) == (total["et"] >= thr_et or sat["et"])

        # HT reaches 33 bits, and the 32-bit threshold is compared zero-extended
        assert bool(result.passed >> 1 & 1) == (total["ht"] >= thr_ht or sat["ht"])
        assert result.met_sat == (sat["ex"] or sat["ey"])

        # Read the same sums back from the frame bits
        beats = gs.finish(result).beats
        assert (read_bits(beats, 1057, 1032), read_bits(beats, 1091, 1059), read_bits(beats, 1119, 1093, True),
                read_bits(beats, 1147, 1121, True)) == (total["et"], total["ht"], total["ex"], total["ey"])
        assert (read_bits(beats, 1058, 1058), read_bits(beats, 1092, 1092), read_bits(beats, 1120, 1120),
                read_bits(beats, 1148, 1148), read_bits(beats, 1188, 1188)) == (
            sat["et"], sat["ht"], sat["ex"], sat["ey"], sat["ex"] or sat["ey"])
    print("conditions: 500 crossings give the ring sums, their saturation and the ET and HT conditions")


def test_met_condition():
    rng = random.Random(73)
    checked = 0
    for case in range(500):
        frames, _, inputs = random_crossing(rng)
        x = -sum(item["sums"]["ex"] for item in inputs)
        y = -sum(item["sums"]["ey"] for item in inputs)
        met_sat = any(item["sats"]["ex"] or item["sats"]["ey"] for item in inputs)
        met = math.hypot(x, y)
        menu = gs.GlobalMenu()
        met_thr = max(0, int(met * rng.uniform(0.98, 1.02)))
        menu.conds[0] = gs.Condition(enable=True, kind=6, thr=met_thr)
        result = gs.compute(frames, 0, True, menu)
        beats = gs.finish(result).beats
        if not met_sat:
            assert abs(read_bits(beats, 1175, 1149) - met) <= 1 + met / 2 ** 16
        else:
            assert read_bits(beats, 1175, 1149) == (1 << 27) - 1
        if abs(met - met_thr) > 1 + met / 2 ** 16 + 1:
            assert bool(result.passed & 1) == (met >= met_thr or met_sat)
            checked += 1
    assert checked > 400
    print(f"conditions: {checked} MET conditions decided away from the magnitude bound")


def test_mht_condition():
    rng = random.Random(74)
    checked = 0
    for case in range(500):
        # Give each input at most two jets, so that all are listed
        frames = []
        jets = []
        for index in range(6):
            beats = [0] * 10
            beats[0] = (index << 12) | (1 << 56)
            drawn = sorted((rng.randrange(1 << 16) for _ in range(rng.randrange(3))), reverse=True)
            for slot, et in enumerate(drawn):
                jet = fixed.Jet(et=et, eta=0, phi=rng.randrange(16), sat=rng.random() < 0.02)
                beats[1 + slot // 4] |= fixed.jet_slot(jet) << (32 * (slot % 4))
                jets.append((jet.et, 16 * index + jet.phi, jet.sat))
            frames.append(beats)
        threshold = rng.choice((0, rng.randrange(1 << 16)))
        members = [jet for jet in jets if jet[0] >= threshold]
        x = -sum(et * math.cos(2 * math.pi * (g + 0.5) / 96) for et, g, _ in members)
        y = -sum(et * math.sin(2 * math.pi * (g + 0.5) / 96) for et, g, _ in members)
        mht = math.hypot(x, y)
        saturated = any(sat for _, _, sat in members)
        bound = 2 + mht / 2 ** 16 + sum(et for et, _, _ in members) / 2 ** 16
        mht_thr = max(0, int(mht * rng.uniform(0.95, 1.05)))
        menu = gs.GlobalMenu(mht_jet_thr=threshold)
        menu.conds[3] = gs.Condition(enable=True, kind=7, thr=mht_thr)
        result = gs.compute(frames, 0, True, menu)
        if abs(mht - mht_thr) > bound:
            assert bool(result.passed >> 3 & 1) == (mht >= mht_thr or saturated)
            checked += 1
    assert checked > 300
    print(f"conditions: {checked} MHT conditions decided away from the magnitude bound")


def test_anomaly_condition():
    rng = random.Random(75)
    for case in range(500):
        frames, _, inputs = random_crossing(rng)
        absent = [rng.random() < 0.2 for _ in range(6)]
        frames = [None if gone else beats for beats, gone in zip(frames, absent)]
        flag = any(item["flag"] for item, gone in zip(inputs, absent) if not gone)
        score = max([item["score"] for item, gone in zip(inputs, absent) if not gone], default=0)
        menu = gs.GlobalMenu()
        thr = rng.choice((score, score + 1, rng.randrange(1 << 16), (1 << 32) - 1))
        menu.conds[5] = gs.Condition(enable=True, kind=8, score=False, thr=thr)
        menu.conds[6] = gs.Condition(enable=True, kind=8, score=True, thr=thr)
        result = gs.compute(frames, 0, True, menu)
        assert (result.score, result.flag) == (score, flag)
        beats = gs.finish(result).beats
        assert (read_bits(beats, 1243, 1228), read_bits(beats, 1244, 1244)) == (score, flag)
        assert bool(result.passed >> 5 & 1) == flag
        assert bool(result.passed >> 6 & 1) == (score >= thr)
    print("conditions: 500 crossings give the anomaly summary and both anomaly conditions")

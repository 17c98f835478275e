# Fixed-point against float jet and large-radius jet ET

import argparse
import sys

import numpy as np

from . import events, fixed, float_model, spec
from .menu import Menu

TARGET_FRACTION = 0.995
TOLERANCE = 0.02
MIN_ET = 640


def heavy_menu(rng, size_code):
    return Menu(jet_size=size_code, pu_enable=1, pu_thr=int(rng.integers(96, 224)),
                em_gain=[int(g) for g in rng.integers(460, 760, 32)],
                had_gain=[int(g) for g in rng.integers(460, 900, 32)],
                em_offset=[int(o) for o in rng.integers(-400, 300, 32)],
                had_offset=[int(o) for o in rng.integers(-400, 300, 32)])


# Gain and offset of every CAL_EM and CAL_HAD row; the offsets leave a fixed fraction of an LSB
# on every part (1/1024 GeV, 32 to the LSB), and 0x210 leaves half an LSB on every odd count
CALIBRATIONS = {
    "unit gain, offset +16": (spec.GAIN_ONE, 16),
    "unit gain, offset +8": (spec.GAIN_ONE, 8),
    "unit gain, offset +24": (spec.GAIN_ONE, 24),
    "unit gain, offset +1": (spec.GAIN_ONE, 1),
    "unit gain, offset +31": (spec.GAIN_ONE, 31),
    "unit gain, offset -16": (spec.GAIN_ONE, -16),
    "gain 0x210, offset 0": (0x210, 0),
    "gain 0x210, offset +16": (0x210, 16),
}


def calibrated_menu(rng, size_code, calibration, pu_enable):
    """The menu of one crossing, with random gains and offsets when calibration is None."""
    if calibration is None:
        menu = heavy_menu(rng, size_code)
    else:
        gain, offset = CALIBRATIONS[calibration]
        menu = Menu(jet_size=size_code, pu_thr=int(rng.integers(96, 224)),
                    em_gain=[gain] * spec.NUM_ROWS, had_gain=[gain] * spec.NUM_ROWS,
                    em_offset=[offset] * spec.NUM_ROWS, had_offset=[offset] * spec.NUM_ROWS)
    menu.pu_enable = pu_enable
    return menu


# Jet energies are chosen so that most jets land between 20 and 30 GeV after subtraction
HEAVY_MIX = {
    0: {"pileup_em": 3.0, "pileup_had": 3.5, "jets": 14, "jet_gev": [20, 30], "jet_sigma": [0.6, 1.1], "egs": 2},
    1: {"pileup_em": 3.0, "pileup_had": 3.5, "jets": 12, "jet_gev": [14, 26], "jet_sigma": [0.6, 1.1], "egs": 2},
    2: {"pileup_em": 3.0, "pileup_had": 3.5, "jets": 12, "jet_gev": [8, 20], "jet_sigma": [0.6, 1.1], "egs": 2},
    3: {"pileup_em": 3.0, "pileup_had": 3.5, "jets": 10, "jet_gev": [2, 14], "jet_sigma": [0.6, 1.1], "egs": 2},
}

# Unit gains give lower jets than the random gains, so the runs with a set calibration raise the
# jet energies by 6 GeV and double the jets
UNIT_HEAVY_MIX = {size_code: dict(mix, jets=2 * mix["jets"], jet_gev=[low + 6, high + 6])
                  for size_code, mix in HEAVY_MIX.items() for low, high in [mix["jet_gev"]]}

# Use light pileup of 0.4 counts a tower with subtraction off, so that jets of 20 to 40 GeV dominate
LIGHT_MIX = {
    0: {"pileup_em": 0.2, "pileup_had": 0.2, "jets": 28, "jet_gev": [24, 40], "jet_sigma": [0.6, 1.1], "egs": 2},
    1: {"pileup_em": 0.2, "pileup_had": 0.2, "jets": 28, "jet_gev": [20, 36], "jet_sigma": [0.6, 1.1], "egs": 2},
    2: {"pileup_em": 0.2, "pileup_had": 0.2, "jets": 28, "jet_gev": [18, 34], "jet_sigma": [0.6, 1.1], "egs": 2},
    3: {"pileup_em": 0.2, "pileup_had": 0.2, "jets": 28, "jet_gev": [16, 32], "jet_sigma": [0.6, 1.1], "egs": 2},
}


def calibration_mix(size_code, pu_enable):
    return UNIT_HEAVY_MIX[size_code] if pu_enable else LIGHT_MIX[size_code]


def run_name(calibration, pu_enable):
    return f"{calibration or 'random gains and offsets'}, pileup subtraction {'on' if pu_enable else 'off'}"


def crossing_instances(rng, every_instance):
    if every_instance:
        return range(spec.NUM_INSTANCES)
    return [int(rng.integers(spec.NUM_INSTANCES))]


def measure(size_code, crossings, seed, log=print, calibration=None, pu_enable=1, mix=None, every_instance=False):
    """Jets above 20 GeV and the misses of one calibration, window size and pileup setting, over one
    random instance of each generated ring or every instance of it."""
    rng = np.random.default_rng(seed)
    mix = HEAVY_MIX[size_code] if mix is None else mix
    checked = 0
    low_band = 0
    worst = 0.0
    misses = []
    for crossing in range(crossings):
        menu = calibrated_menu(rng, size_code, calibration, pu_enable)
        instances = crossing_instances(rng, every_instance)
        ring = events.random_ring(rng, mix)
        for instance in instances:
            em, had = ring.instance(instance)
            result = fixed.run(em, had, menu, instance)
            reference = float_model.jet_et(em, had, menu)
            for row, phi in zip(*np.nonzero(result.jet_seeds)):
                exact = reference[row, phi]
                if exact <= MIN_ET:
                    continue
                checked += 1
                low_band += exact <= 960
                ours = int(result.jet_et[row, phi])
                worst = max(worst, abs(ours - exact) / exact)
                if abs(ours - exact) > TOLERANCE * exact:
                    misses.append((crossing, instance, int(row), int(phi), ours, exact))
                    log(f"miss: N = {menu.window} {run_name(calibration, pu_enable)} crossing {crossing} "
                        f"instance {instance} eta {row} phi {phi} fixed {ours} float {exact:.2f} "
                        f"error {100 * (ours - exact) / exact:+.2f} %")
    log(f"N = {spec.window_size(size_code)}, {run_name(calibration, pu_enable)}: {low_band} of {checked} jets "
        f"between 20 and 30 GeV, largest error {100 * worst:.3f} %")
    return checked, misses


def lrjet_menu(rng, size_code):
    menu = heavy_menu(rng, size_code)
    menu.lrj_subjet_thr = int(rng.integers(64, 160))
    menu.lrj_seed_thr = int(rng.integers(160, 480))
    menu.lrj_cut = int(rng.integers(16, 101))
    menu.lrj_deta2 = [min(255, d * d) for d in range(spec.LRJ_DETA_ENTRIES)]
    menu.dphi2 = [min(255, d * d) for d in range(spec.CORE_COLS)]
    return menu


# Five times the jets of the jet mix, so that most crossings fill the 12 jet slots of the core
LRJET_MIX = {size_code: dict(mix, jets=5 * mix["jets"]) for size_code, mix in HEAVY_MIX.items()}


def measure_lrjets(size_code, crossings, seed, log=print):
    rng = np.random.default_rng(seed)
    checked = 0
    merged = 0
    clipped = 0
    worst = 0.0
    misses = []
    for crossing in range(crossings):
        menu = lrjet_menu(rng, size_code)
        instance = int(rng.integers(spec.NUM_INSTANCES))
        ring = events.random_ring(rng, LRJET_MIX[size_code])
        em, had = ring.instance(instance)
        result = fixed.run(em, had, menu, instance)
        reference = float_model.lrjet_et(result.jets_sent, result.lrjets_all,
                                         float_model.jet_et(em, had, menu))
        for lrjet, exact in zip(result.lrjets_all, reference):
            if exact <= MIN_ET / 32:
                continue
            if fixed.lrjet_slot_et(lrjet.total)[1]:
                clipped += 1
                continue
            checked += 1
            merged += lrjet.subjets > 1
            ours = lrjet.et / 8
            worst = max(worst, abs(ours - exact) / exact)
            if abs(ours - exact) > TOLERANCE * exact:
                misses.append((crossing, lrjet.eta, lrjet.phi, ours, exact))
                log(f"miss: N = {menu.window} crossing {crossing} large-radius jet at eta {lrjet.eta} "
                    f"phi {lrjet.phi} with {lrjet.subjets} subjets fixed {ours:.3f} GeV float {exact:.3f} GeV "
                    f"error {100 * (ours - exact) / exact:+.2f} %")
    log(f"N = {spec.window_size(size_code)}: {checked} large-radius jets above 20 GeV measured, {merged} of them "
        f"with two or more subjets, {clipped} clipped left out, largest error {100 * worst:.3f} %")
    return checked, misses


def ring_results(em_had, menu):
    """Run the six instances of a ring and merge each one's pieces with its neighbours'."""
    results = [fixed.run(em, had, menu, instance) for instance, (em, had) in enumerate(em_had)]
    merged = []
    for instance, result in enumerate(results):
        low = results[(instance - 1) % spec.NUM_INSTANCES].pieces
        high = results[(instance + 1) % spec.NUM_INSTANCES].pieces
        merged.append(fixed.merge(result, menu, instance, low, high))
    return results, merged


def merged_float_et(instance, lrjet, results, values):
    """Float ET in GeV of the members of a large-radius jet, those of its merged pieces included."""
    neighbours = {spec.SIDE_LOW: (instance - 1) % spec.NUM_INSTANCES, spec.SIDE_HIGH: (instance + 1) % spec.NUM_INSTANCES}
    members = [(instance, rank) for rank in lrjet.members]
    for side, rank in lrjet.merged:
        other = neighbours[side]
        members += [(other, member) for member in results[other].pieces[rank].members]
    total = 0.0
    for owner, rank in members:
        jet = results[owner].jets_sent[rank]
        total += float(values[owner][jet.eta, jet.phi])
    return total / 32


def measure_ring_lrjets(size_code, crossings, seed, log=print):
    """Large-radius jets with merging on, over whole rings."""
    rng = np.random.default_rng(seed)
    checked = 0
    across = 0
    clipped = 0
    worst = 0.0
    misses = []
    for crossing in range(crossings):
        menu = lrjet_menu(rng, size_code)
        menu.lrj_merge = 1
        ring = events.random_ring(rng, LRJET_MIX[size_code])
        em_had = [ring.instance(instance) for instance in range(spec.NUM_INSTANCES)]
        results, merged = ring_results(em_had, menu)
        values = [float_model.jet_et(em, had, menu) for em, had in em_had]
        for instance, result in enumerate(merged):
            for lrjet in result.lrjets_all:
                exact = merged_float_et(instance, lrjet, results, values)
                if exact <= MIN_ET / 32:
                    continue
                if fixed.lrjet_slot_et(lrjet.total)[1]:
                    clipped += 1
                    continue
                checked += 1
                across += bool(lrjet.merged)
                ours = lrjet.et / 8
                worst = max(worst, abs(ours - exact) / exact)
                if abs(ours - exact) > TOLERANCE * exact:
                    misses.append((crossing, instance, lrjet.eta, lrjet.phi, ours, exact))
                    log(f"miss: N = {menu.window} ring {crossing} instance {instance} merged large-radius jet at "
                        f"eta {lrjet.eta} phi {lrjet.phi} with {lrjet.subjets} subjets fixed {ours:.3f} GeV "
                        f"float {exact:.3f} GeV error {100 * (ours - exact) / exact:+.2f} %")
    log(f"N = {spec.window_size(size_code)}: {checked} large-radius jets above 20 GeV measured with merging on, "
        f"{across} of them with pieces merged across a boundary, {clipped} clipped left out, "
        f"largest error {100 * worst:.3f} %")
    return checked, across, misses


def frame_jets(beats):
    """Jets of beats 1 to 3 of a frame as (ET, eta, phi)."""
    jets = []
    for index in range(spec.OUT_JETS):
        slot = (beats[1 + index // 4] >> (32 * (index % 4))) & 0xFFFFFFFF
        if slot & 1:
            jets.append(((slot >> 1) & ((1 << spec.WSUM_BITS) - 1), (slot >> 26) & 0x1F, (slot >> 22) & 0xF))
    return jets


def case_accuracy(name, rule, prediction, log=print):
    """Check the jets of a top-level case's frames, as the testbench compares them, against the float
    model; rule gives the fewest jets above 20 GeV that the case must reach."""
    checked = 0
    worst = 0.0
    misses = []
    for crossing in prediction.crossings:
        if crossing.lost or crossing.dont_care or crossing.beats is None:
            continue
        reference = float_model.jet_et(crossing.em, crossing.had, crossing.menu, crossing.bad_links,
                                       crossing.timing)
        for et, eta, phi in frame_jets(crossing.beats):
            exact = reference[eta, phi]
            if exact <= MIN_ET:
                continue
            checked += 1
            worst = max(worst, abs(et - exact) / exact)
            if abs(et - exact) > TOLERANCE * exact:
                misses.append((crossing.index, eta, phi, et, exact))
                log(f"{name}: accuracy miss: crossing {crossing.index} eta {eta} phi {phi} fixed {et} "
                    f"float {exact:.2f} error {100 * (et - exact) / exact:+.2f} %")
    fraction = 1 - len(misses) / checked if checked else 0.0
    minimum = int(rule.get("min_jets", 1))
    ok = checked >= minimum and fraction >= TARGET_FRACTION
    log(f"{name}: accuracy: {checked} sent jets above 20 GeV (at least {minimum}), {len(misses)} outside 2 %, "
        f"{100 * fraction:.3f} % within (target {100 * TARGET_FRACTION:.1f} %), largest error {100 * worst:.3f} % "
        f"{'PASS' if ok else 'FAIL'}")
    return ok


def report(name, size_code, checked, misses):
    fraction = 1 - len(misses) / checked if checked else 0.0
    ok = checked > 0 and fraction >= TARGET_FRACTION
    print(f"N = {spec.window_size(size_code)}: {checked} {name} above 20 GeV, {len(misses)} outside 2 %, "
          f"{100 * fraction:.3f} % within (target {100 * TARGET_FRACTION:.1f} %) {'PASS' if ok else 'FAIL'}")
    return ok


def main(argv=None):
    parser = argparse.ArgumentParser(description="Jet and large-radius jet ET accuracy of the fixed-point model")
    parser.add_argument("--crossings", type=int, default=400)
    parser.add_argument("--seed", type=int, default=2024)
    args = parser.parse_args(argv)
    failed = False
    for size_code in range(4):
        checked, misses = measure(size_code, args.crossings, args.seed + size_code)
        failed |= not report("jets", size_code, checked, misses)
    for index, calibration in enumerate(CALIBRATIONS):
        for pu_enable in (1, 0):
            for size_code in range(4):
                seed = args.seed + 300 + 8 * index + 4 * pu_enable + size_code
                checked, misses = measure(size_code, max(1, args.crossings // 6), seed, calibration=calibration,
                                          pu_enable=pu_enable, mix=calibration_mix(size_code, pu_enable),
                                          every_instance=True)
                failed |= not report(f"jets ({run_name(calibration, pu_enable)})", size_code, checked, misses)
    for size_code in range(4):
        checked, misses = measure_lrjets(size_code, args.crossings, args.seed + 100 + size_code)
        failed |= not report("large-radius jets", size_code, checked, misses)
    for size_code in range(4):
        checked, _, misses = measure_ring_lrjets(size_code, max(1, args.crossings // 6), args.seed + 200 + size_code)
        failed |= not report("large-radius jets with merging on", size_code, checked, misses)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

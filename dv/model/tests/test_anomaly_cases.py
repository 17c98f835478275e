# Intent of the anomaly score cases

import argparse
import functools
import json
import sys
from pathlib import Path

if __name__ == "__main__":
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import numpy as np  # noqa: E402
import pytest  # noqa: E402

from model import cases, events, fixed, spec, system  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
WRITTEN_BY = "Written by dv/model/tests/test_anomaly_cases.py --write"

HIDDEN, REGIONS = 16, 32
BIAS_MAX, BIAS_MIN = (1 << 19) - 1, -(1 << 19)
REG_WEIGHTS = 0x3000
CTRL_RESYNC = ["0x0008", "0x1"]
BASE_MENU = {"jet_size": 1, "jet_seed_thr": 32, "jet_thr": 160, "eg_seed_thr": 48, "eg_thr": 96}
BACKGROUND = {"pileup_em": 0.5, "pileup_had": 0.5, "jets": 4, "egs": 2}


# Case construction
def region_origin(region):
    """First eta row and link column of region i = 4k + m."""
    k, m = divmod(region, 4)
    return 4 * k, 4 * m + spec.CORE_FIRST


def sparse(entries):
    """A weight bank with only the listed [unit, region, weight] entries non-zero."""
    return [[int(j), int(i), int(w)] for j, i, w in entries if w]


def filled(value):
    return sparse([(j, i, value) for j in range(HIDDEN) for i in range(REGIONS)])


def random_bank(seed, low=-128, high=127):
    return {"random": {"seed": seed, "min": low, "max": high}}


def weight_address(bank, group, word):
    return REG_WEIGHTS + 0x200 * bank + 0x40 * group + 4 * word


def anomaly_menu(menu_id, bank=1, shift1=0, shift2=0, thr=0, offset=0, bias=None, out=None, enable=1, **extra):
    menu = dict(BASE_MENU, menu_id=menu_id, anomaly_enable=enable, anomaly_bank=bank, anomaly_shift1=shift1,
                anomaly_shift2=shift2, anomaly_thr=thr, anomaly_offset=offset,
                anomaly_bias=list(bias or [0] * HIDDEN), anomaly_out_weight=list(out or [0] * HIDDEN))
    menu.update(extra)
    return menu


def one_region_deposits(region, rotation):
    """Two core towers of one region worth 100 or 70 counts, and halo towers that no region holds."""
    row, col = region_origin(region)
    halo = [[row, 0, 200, 0], [row + 3, 23, 0, 200]]
    if rotation == 0:
        return [[row, col, 60, 0], [row + 3, col + 3, 0, 40]] + halo
    return [[row + 1, col + 1, 30, 27], [row + 2, col + 2, 0, 13]] + halo


def build_one_hot():
    # Region i feeds unit i mod 16 alone, with weight 1 below 16 and 2 above, and v_j = 4 j + 1
    start, passes = 32, 2
    traffic = [{"kind": "empty", "to": start}]
    for n in range(REGIONS * passes):
        traffic.append({"kind": "deposits", "from": start + n, "to": start + n + 1,
                        "deposits": one_region_deposits(n % REGIONS, n // REGIONS)})
    traffic.append({"kind": "empty", "from": start + REGIONS * passes})
    end = start + REGIONS * passes + QUIET_END
    return {
        "description": "One region lit per crossing, each of the 32 in turn and twice with towers at other places "
                       "of the region, with halo towers that no region holds. Each region has one non-zero weight, "
                       "1 in unit i for regions i below 16 and 2 in unit i - 16 above, and the output weights "
                       f"4 j + 1, so every region and unit gives its own score. {WRITTEN_BY}",
        "seed": 5101, "instance": 1, "orbit_length": 32, "crossings": end,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": sparse([(i % HIDDEN, i, 1 if i < HIDDEN else 2) for i in range(REGIONS)])},
        "menus": {"lit": anomaly_menu(0x5101, thr=3000, out=[4 * j + 1 for j in range(HIDDEN)])},
        "menu": "lit",
        "traffic": traffic,
    }


def build_relu():
    rng = np.random.default_rng(5102)
    bias = [int(b) for b in rng.integers(-3000, 1, HIDDEN)]
    out = [int(v) for v in rng.integers(-128, 80, HIDDEN)]
    return {
        "description": "Random events, random weights and output weights of both signs and negative biases, so "
                       "that hidden units are negative before their ReLU in every crossing and the output sum is "
                       f"negative in some crossings and positive in others. {WRITTEN_BY}",
        "seed": 5102, "instance": 3, "orbit_length": 32, "crossings": 96,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": random_bank(5102)},
        "menus": {"relu": anomaly_menu(0x5102, shift1=4, shift2=2, thr=600, bias=bias, out=out, offset=-100)},
        "menu": "relu",
        "l1a_random": {"from": 40, "to": 76, "one_in": 8, "min_spacing": 3},
        "traffic": [{"kind": "random", "mix": BACKGROUND}],
    }


def build_extremes():
    # Units 0 to 7 weigh every region by 127 and units 8 to 15 by -128, every region at 1023
    half = [BIAS_MAX if j % 2 else BIAS_MIN for j in range(HIDDEN)]
    menus = {
        "top": anomaly_menu(0x5103, shift1=15, shift2=4, offset=BIAS_MAX, thr=45000, bias=[BIAS_MAX] * HIDDEN,
                            out=[127] * HIDDEN),
        "top_clip": anomaly_menu(0x5113, shift1=14, shift2=4, offset=BIAS_MAX, thr=45000, bias=[BIAS_MAX] * HIDDEN,
                                 out=[127] * HIDDEN),
        "bottom": anomaly_menu(0x5123, shift1=15, shift2=4, offset=BIAS_MAX, thr=45000, bias=[BIAS_MIN] * HIDDEN,
                               out=[127] * HIDDEN),
        "negative": anomaly_menu(0x5133, shift1=14, shift2=0, offset=BIAS_MIN, thr=1, bias=half,
                                 out=[-128] * HIDDEN),
        "score_clip": anomaly_menu(0x5143, shift1=14, shift2=0, offset=BIAS_MAX, thr=65535, bias=half,
                                   out=[127] * 8 + [-128] * 8),
    }
    order = ["top_clip", "bottom", "score_clip", "negative"]
    actions = [{"at": 32 * (n + 1) + 12, "menu": name} for n, name in enumerate(order)]
    end = 32 * (len(order) + 1) + 20
    return {
        "description": "Every tower saturated, so every region is 1023, with units 0 to 7 weighing every region by "
                       "127 and units 8 to 15 by -128, biases and offsets at 2^19 - 1 and -2^19, output weights of "
                       "127 and -128, and one menu per orbit, which takes both accumulators to their largest and "
                       f"smallest values. {WRITTEN_BY}",
        "seed": 5103, "instance": 0, "orbit_length": 32, "crossings": end,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": sparse([(j, i, 127 if j < 8 else -128) for j in range(HIDDEN)
                                         for i in range(REGIONS)])},
        "menus": menus, "menu": "top",
        "actions": actions,
        "traffic": [{"kind": "saturated"}],
    }


def region_zero(counts):
    """Towers of region 0 whose counts add up to counts, at unit gain one count a region LSB."""
    towers, row = [], 0
    while counts > 0:
        em, had = min(counts, 254), min(max(counts - 254, 0), 254)
        towers.append([row, spec.CORE_FIRST + row, em, had])
        counts -= em + had
        row += 1
    return towers


def counts_traffic(start, values, repeat):
    traffic = [{"kind": "empty", "to": start}]
    index = start
    for _ in range(repeat):
        for value in values:
            traffic.append({"kind": "deposits", "from": index, "to": index + 1, "deposits": region_zero(value)})
            index += 1
    traffic.append({"kind": "empty", "from": index})
    return traffic, index


def build_threshold():
    # Score x_0 with s2 = 0 and round(x_0 / 2) with s2 = 1
    values = [200, 199, 201, 198, 200, 199, 0, 255]
    traffic, end = counts_traffic(32, values, 8)
    end += QUIET_END
    out = [1] + [0] * (HIDDEN - 1)
    return {
        "description": "Region 0 alone feeds unit 0 with weight 1 and the score with weight 1, so the score is "
                       "x_0: 200 and 199 against ANOMALY_THR 200 with s2 = 0, then 199 and 198 against 100 with "
                       f"s2 = 1, where the rounding tie of 199 reaches the threshold. {WRITTEN_BY}",
        "seed": 5104, "instance": 2, "orbit_length": 32, "crossings": end,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": sparse([(0, 0, 1)])},
        "menus": {"exact": anomaly_menu(0x5104, thr=200, out=out),
                  "halved": anomaly_menu(0x5114, shift2=1, thr=100, out=out)},
        "menu": "exact",
        "actions": [{"at": 32 + 14, "menu": "halved"}, {"at": 64 + 14, "menu": "exact"}],
        "traffic": traffic,
    }


def build_clip():
    values = [199, 200, 201, 254, 255, 256, 400, 1023]
    traffic, end = counts_traffic(32, values, 12)
    end += QUIET_END
    out = [127] + [0] * (HIDDEN - 1)
    return {
        "description": "Region 0 alone feeds unit 0 with weight 1 and the score with weight 127, with x_0 from 199 "
                       "to 1023: the offset 65535 - 127 x 200 puts x_0 = 200 exactly on 65535 and 201 past the "
                       "clip, offset 0 shows the hidden clip at 255 alone, and s2 = 1 with the offset 131070 - "
                       f"127 x 255 rounds up to 65536 and clips. {WRITTEN_BY}",
        "seed": 5105, "instance": 5, "orbit_length": 32, "crossings": end,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": sparse([(0, 0, 1)])},
        "menus": {"score_clip": anomaly_menu(0x5105, thr=65535, out=out, offset=65535 - 127 * 200),
                  "hidden_clip": anomaly_menu(0x5115, thr=32385, out=out, offset=0),
                  "rounded_clip": anomaly_menu(0x5125, shift2=1, thr=65535, out=out, offset=131070 - 127 * 255)},
        "menu": "score_clip",
        "actions": [{"at": 32 + 14, "menu": "hidden_clip"}, {"at": 64 + 14, "menu": "rounded_clip"}],
        "traffic": traffic,
    }


def build_saturated():
    segments = [
        # Saturated EM tower in region 9 at a gain that gives 8191 alone
        [[9, 10, 255, 0], [8, 9, 20, 0]],
        # Saturated HAD tower in the halo only
        [[9, 2, 0, 255], [8, 9, 20, 0]],
        # Region 9 past 1023 without saturation
        [[8, 8, 254, 254], [9, 9, 254, 254], [10, 10, 254, 254]],
        # Saturated towers in two regions, one of them beside a large sum
        [[0, 4, 255, 255], [31, 19, 0, 255], [30, 18, 100, 100]],
        [[8, 9, 20, 0]],
    ]
    traffic, index = [{"kind": "empty", "to": 32}], 32
    for _ in range(8):
        for deposits in segments:
            traffic.append({"kind": "deposits", "from": index, "to": index + 1, "deposits": deposits,
                            "background": {"pileup_em": 0.3, "pileup_had": 0.3}})
            index += 1
    rng = np.random.default_rng(5106)
    return {
        "description": "Saturated core towers force their regions to 1023 and set the saturated bit, a saturated "
                       "halo tower sets neither, and a region whose sum passes 1023 without a saturated tower is "
                       f"clipped with the bit clear, on a light random background. {WRITTEN_BY}",
        "seed": 5106, "instance": 4, "orbit_length": 32, "crossings": index + QUIET_END,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": random_bank(5106, -40, 60)},
        "menus": {"sat": anomaly_menu(0x5106, shift1=7, shift2=3, thr=2000,
                                      bias=[int(b) for b in rng.integers(-2000, 1, HIDDEN)],
                                      out=[int(v) for v in rng.integers(-60, 128, HIDDEN)])},
        "menu": "sat",
        "traffic": traffic,
    }


def build_hot_masked():
    # Tower (9, 10) of region 9 is stuck at 255 and masked, link 14 carries a saturated tower of region 22
    deposits = [[9, 10, 255, 255], [8, 9, 40, 20], [10, 11, 30, 0], [20, 14, 255, 0], [21, 15, 25, 25]]
    actions = [{"at": at, "faults": [[14, 1]]} for at in range(33, 80, 3)]
    rng = np.random.default_rng(5107)
    return {
        "description": "A hot-masked tower stuck at 255 in both parts leaves region 9 at the sum of its other "
                       "towers with the saturated bit clear, and a saturated tower on link 14 counts only in "
                       f"crossings where that link is good. {WRITTEN_BY}",
        "seed": 5107, "instance": 2, "orbit_length": 32, "crossings": 84,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": random_bank(5107, -20, 100)},
        "menus": {"masked": anomaly_menu(0x5107, shift1=6, shift2=2, thr=1500, hot_mask={"10": "0x00000200"},
                                         bias=[int(b) for b in rng.integers(-500, 1, HIDDEN)],
                                         out=[int(v) for v in rng.integers(-30, 128, HIDDEN)])},
        "menu": "masked",
        "actions": actions,
        "traffic": [{"kind": "empty", "to": 32},
                    {"kind": "deposits", "from": 32, "deposits": deposits,
                     "background": {"pileup_em": 0.3, "pileup_had": 0.3}}],
    }


def build_oot():
    # Flagged towers: a large one in region 5, a saturated one in region 18, one in the halo
    deposits = [[4, 8, 120, 60, 1], [5, 9, 30, 0], [17, 12, 255, 0, 1], [16, 13, 10, 10], [6, 1, 200, 0, 1],
                [26, 16, 50, 50, 1]]
    rng = np.random.default_rng(5108)
    common = dict(shift1=6, shift2=2, thr=1000, bias=[int(b) for b in rng.integers(-500, 1, HIDDEN)],
                  out=[int(v) for v in rng.integers(-30, 128, HIDDEN)])
    return {
        "description": "Out-of-time rejected towers in the core and the halo leave their regions, a flagged "
                       "saturated tower is kept and forces its region to 1023, in mode 2, mode 1 with a threshold "
                       f"between the flagged towers, and mode 0. {WRITTEN_BY}",
        "seed": 5108, "instance": 1, "orbit_length": 32, "crossings": 132,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": random_bank(5108, -20, 100)},
        "menus": {"all": anomaly_menu(0x5108, oot_mode=2, **common),
                  "below": anomaly_menu(0x5118, oot_mode=1, oot_thr=2400, **common),
                  "off": anomaly_menu(0x5128, oot_mode=0, **common)},
        "menu": "all",
        "actions": [{"at": 32 + 14, "menu": "below"}, {"at": 64 + 14, "menu": "off"},
                    {"at": 96 + 14, "menu": "all"}],
        "traffic": [{"kind": "deposits", "deposits": deposits,
                     "background": {"pileup_em": 0.3, "pileup_had": 0.3}, "timing": {"fraction": 0.05}}],
    }


# Orbits of 32 crossings before bank 0, loaded under traffic, is whole at the slowest transfers
LOAD_ORBITS = 16


def word_writes(rng, bank, at, count, step=6, read=True):
    """Writes with varied strobes, each read back, spaced for the slowest weight RAM transfers."""
    actions = []
    for n in range(count):
        address = f"{weight_address(bank, int(rng.integers(8)), int(rng.integers(16))):#06x}"
        strobes = int(rng.choice([0xF, 0xF, 0x1, 0x6, 0x8]))
        actions.append({"at": at + step * n, "write": [address, f"{int(rng.integers(0, 1 << 32)):#010x}",
                                                       f"{strobes:#x}"]})
        if read:
            actions.append({"at": at + step * n, "read": [address, "0xFFFFFFFF"]})
    return actions


def build_weight_writes():
    rng = np.random.default_rng(5109)
    common = dict(shift1=7, shift2=3, thr=1500, bias=[int(b) for b in rng.integers(-500, 1, HIDDEN)],
                  out=[int(v) for v in rng.integers(-60, 128, HIDDEN)])
    actions = []
    # Bank 1 in use: bank 1 refused, bank 0 loaded and some of its words rewritten
    actions += word_writes(rng, 1, 34, 3)
    actions.append({"at": 52, "anomaly_weights": {"0": random_bank(5110, -60, 100)}})
    actions += word_writes(rng, 0, 100, 10)
    # Switch to bank 0: both banks refused while it is armed and in flight
    switch = 32 * LOAD_ORBITS
    actions.append({"at": switch - 20, "menu": "zero"})
    actions += word_writes(rng, 0, switch - 16, 3, 4, read=False)
    actions += word_writes(rng, 1, switch - 14, 3, 4, read=False)
    # Bank 0 in use: bank 1 rewritten, bank 0 refused, then back to bank 1
    actions += word_writes(rng, 1, switch + 20, 10)
    actions += word_writes(rng, 0, switch + 82, 2, 4, read=False)
    actions.append({"at": switch + 108, "menu": "one"})
    end = switch + 128 + 40
    return {
        "description": "Weight words written and read back under traffic with varied byte strobes: refused to "
                       "the bank in use, bank 0 loaded and rewritten while bank 1 is in use, both banks refused "
                       "while the switch to bank 0 is armed and in flight, then bank 1 rewritten, whose new words "
                       f"decide the scores after the switch back. {WRITTEN_BY}",
        "seed": 5109, "instance": 3, "orbit_length": 32, "crossings": end,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": random_bank(5111, -60, 100)},
        "menus": {"one": anomaly_menu(0x5109, bank=1, **common), "zero": anomaly_menu(0x5119, bank=0, **common)},
        "menu": "one",
        "l1a_random": {"from": 40, "to": end - 20, "one_in": 12, "min_spacing": 3},
        "actions": actions,
        "traffic": [{"kind": "random", "mix": BACKGROUND}],
    }


# One orbit per block of the short-lock case
SHORT_ORBIT = 16
SHORT_FIRST = 2 * SHORT_ORBIT


def short_plan():
    """Strobe step s and a resync r cycles into the last crossing, so the new lock starts s - r cycles later."""
    return [(step, offset) for step in range(2, 10) for offset in range(1, step)]


def build_short_lock():
    rng = np.random.default_rng(5111)
    actions = []
    for block, (step, offset) in enumerate(short_plan()):
        first = SHORT_FIRST + SHORT_ORBIT * block
        actions.append({"at": first - 1, "step": step})
        actions.append({"at": first - 1, "write": CTRL_RESYNC, "phase": 9 + offset - step})

        # A weight write to bank 0 from the cycle after the resync's access on, and its read back
        group, word = block % 8, (3 * block) % 16
        address = f"{weight_address(0, group, word):#06x}"
        data = f"{int(rng.integers(0, 1 << 32)):#010x}"
        actions.append({"at": first - 1, "write": [address, data, "0xF"], "phase": 9 + offset - step + 2 + block % 10,
                        "reads": [[address, "0xFFFFFFFF"]], "step_cycles": 30})
    end = SHORT_FIRST + SHORT_ORBIT * len(short_plan())
    rng_menu = np.random.default_rng(5112)
    menu = anomaly_menu(0x5111, shift1=5, shift2=3, thr=1500,
                        bias=[int(b) for b in rng_menu.integers(-500, 1, HIDDEN)],
                        out=[int(v) for v in rng_menu.integers(-60, 128, HIDDEN)])
    return {
        "description": "Resyncs whose new lock starts its first crossing 1 to 8 cycles after the last crossing "
                       "start, each with a weight write to the inactive bank and its read back, placed across the "
                       "new lock's first crossings, every score checked, and the written bank selected at the end. "
                       f"{WRITTEN_BY}",
        "seed": 5111, "instance": 2, "orbit_length": SHORT_ORBIT, "crossings": end + 2 * SHORT_ORBIT,
        "skew": {"min": 0, "max": 3},
        "setup_before_traffic": True,
        "anomaly_weights": {"1": random_bank(5113, -60, 100)},
        "menus": {"one": menu},
        "menu": "one",
        "actions": actions,
        "traffic": [{"kind": "random", "mix": BACKGROUND}],
    }


def build_switch():
    rng = np.random.default_rng(5115)
    a = anomaly_menu(0x5115, bank=1, shift1=7, shift2=3, thr=1200,
                     bias=[int(b) for b in rng.integers(-800, 1, HIDDEN)],
                     out=[int(v) for v in rng.integers(-40, 128, HIDDEN)])
    b = dict(a, menu_id=0x5125, anomaly_bank=0, anomaly_shift1=8, anomaly_shift2=2)
    fields = ["anomaly_bank", "anomaly_shift1", "anomaly_shift2"]
    actions, contrast = [{"at": 52, "anomaly_weights": {"0": random_bank(5117, -60, 100)}}], []
    for n in range(6):
        name, before = ("b", "a") if n % 2 == 0 else ("a", "b")
        actions.append({"at": 32 * (LOAD_ORBITS + n) - 20, "menu": name})
        contrast.append({"crossing": 32 * (LOAD_ORBITS + n), "from": before, "to": name, "fields": fields,
                         "last_group_fields": fields})
    end = 32 * (LOAD_ORBITS + 6) + 4
    return {
        "description": "The weight bank and both shifts switched together at orbit boundaries under traffic, six "
                       "times, with each field alone shown to decide the score of the crossings on both sides of "
                       f"each switch from region rows 0 and 7. Bank 0 is loaded under traffic first. {WRITTEN_BY}",
        "seed": 5115, "instance": 0, "orbit_length": 32, "crossings": end,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": random_bank(5116, -60, 100)},
        "menus": {"a": a, "b": b}, "menu": "a",
        "l1a_random": {"from": 40, "to": end - 20, "one_in": 10, "min_spacing": 3},
        "actions": actions,
        "menu_contrast": contrast,
        "traffic": [{"kind": "random", "mix": BACKGROUND}],
    }


def build_enable():
    rng = np.random.default_rng(5118)
    on = anomaly_menu(0x5118, shift1=4, shift2=2, thr=400, bias=[int(b) for b in rng.integers(-300, 1, HIDDEN)],
                      out=[int(v) for v in rng.integers(-20, 128, HIDDEN)])
    off = dict(on, menu_id=0x5128, anomaly_enable=0)
    actions = [{"at": 32 * (n + 1) + 12, "menu": name} for n, name in enumerate(["off", "on", "off", "on"])]
    end = 32 * 6 + 4
    return {
        "description": "ANOMALY_CFG.ENABLE set, cleared and set again at orbit boundaries with every other field "
                       "kept, over random events with saturated spots, so the score, flag and saturated bit drop "
                       f"to zero and come back. {WRITTEN_BY}",
        "seed": 5118, "instance": 5, "orbit_length": 32, "crossings": end,
        "setup_before_traffic": True,
        "anomaly_weights": {"1": random_bank(5119, -40, 100)},
        "menus": {"on": on, "off": off}, "menu": "on",
        "l1a_random": {"from": 40, "to": end - 20, "one_in": 10, "min_spacing": 3},
        "actions": actions,
        "traffic": [{"kind": "saturated_spots", "count": 2}],
    }


# Crossings of one reset in the reset case: the reset, the row read back, the switch back to bank 1
# and the rewrite of the cut word, each slow enough for the slowest transfers
RESET_EPISODE = 96
RESET_OFFSETS = [1, 3, 6, 9, 12, 15, 17, 19]
# Phase of the first reset cycle, at a frame boundary with ALIGN_DELAY 40
RESET_PHASE = 9


def reset_episode_base(episode):
    return 32 * LOAD_ORBITS + RESET_EPISODE * episode


def build_reset_write():
    rng = np.random.default_rng(5121)
    common = dict(shift1=7, shift2=3, thr=1500, bias=[int(b) for b in rng.integers(-500, 1, HIDDEN)],
                  out=[int(v) for v in rng.integers(-60, 128, HIDDEN)])
    actions = [{"at": 52, "anomaly_weights": {"0": random_bank(5122, -60, 100)}}]
    accepts = []
    for episode, offset in enumerate(RESET_OFFSETS):
        base = reset_episode_base(episode)
        group, word = episode % 8, (5 * episode + 3) % 16
        address = f"{weight_address(0, group, word):#06x}"
        data = f"{int(rng.integers(0, 1 << 32)):#010x}"

        # A write to bank 0, inactive, cut by a reset offset cycles after its setup phase
        reset = {"at": base + 4, "reset": [6, RESET_PHASE], "cut_write": [address, data, "0xF", offset]}

        # A bank 1 write or a read of the cut word with its setup phase in the first cycle after release
        if episode % 2 == 0:
            other = f"{weight_address(1, (group + 1) % 8, episode):#06x}"
            reset["release_reads"] = [["W", other, f"{int(rng.integers(0, 1 << 32)):#010x}", "0xF"]]
            actions.append({"at": base + 8, "read": [other, "0xFFFFFFFF"]})
        else:
            reset["release_reads"] = [[address, "0xFFFFFFFF"]]
        actions.append(reset)
        actions += [{"at": base + 8, "read": [f"{weight_address(0, group, n):#06x}", "0xFFFFFFFF"]}
                    for n in range(16)]

        # Back on bank 1 from base + 32: rewrite the cut word and read it back
        rewrite = f"{int(rng.integers(0, 1 << 32)):#010x}"
        actions.append({"at": base + 56, "write": [address, rewrite, "0xF"]})
        actions.append({"at": base + 56, "read": [address, "0xFFFFFFFF"]})
        accepts.append({"from": base + 40, "to": base + 88, "one_in": 12, "min_spacing": 3})
    final = reset_episode_base(len(RESET_OFFSETS))
    actions.append({"at": final + 4, "menu": "zero"})
    end = final + 32 + 48
    accepts.append({"from": final + 8, "to": end - 20, "one_in": 12, "min_spacing": 3})
    return {
        "description": "Resets under traffic while a weight write to the inactive bank 0 waits, 1 to 19 cycles after "
                       "its setup phase, with every score checked: each cut word reads its old value or the bytes "
                       "written, the rest of its row keeps its value, a bank 1 write or a read of the cut word has "
                       "its setup phase in the first cycle after release, bank 1 scores again after the switch "
                       "back, and the rewritten bank 0 decides the scores at the end. "
                       f"{WRITTEN_BY}",
        "seed": 5121, "instance": 1, "orbit_length": 32, "crossings": end,
        "align_delay": 40, "skew": {"min": 0, "max": 9},
        "registers": {"l1_latency": 20},
        "setup_before_traffic": True,
        "anomaly_weights": {"1": random_bank(5123, -60, 100)},
        "menus": {"one": anomaly_menu(0x5121, bank=1, **common), "zero": anomaly_menu(0x5131, bank=0, **common)},
        "menu": "one",
        "l1a_random": accepts,
        "actions": actions,
        "traffic": [{"kind": "random", "mix": BACKGROUND}],
    }


# Overlap removal on delta-eta bank 1, as in olr_policies
OLR_MENU = dict(BASE_MENU, jet_seed_thr=48, pu_thr=96, eg_hoe_cut=16, eg_iso_cut=40, sum_tower_thr=16, ht_thr=640,
                olr_enable=1, olr_cut=12, olr_bank=1, dphi2="default")
DETA_OFFSETS = [1, 2, 3, 4, 6, 9, 13, 16, 19]
DETA_ROWS = [3, 17, 30]


def deta_address(bank, row, word):
    return 0x1000 + 0x400 * bank + 0x20 * row + 4 * word


def build_olr_reset_write():
    rng = np.random.default_rng(5131)
    default = cases.default_deta(0)
    actions = [{"at": 50 + row, "write": [f"{deta_address(0, eta, word):#06x}",
                                          f"{sum(default[eta][4 * word + j] << (8 * j) for j in range(4)):#010x}",
                                          "0xF"]}
               for row, eta in enumerate(DETA_ROWS) for word in range(8)]
    accepts = []
    for episode, offset in enumerate(DETA_OFFSETS):
        base = 128 + RESET_EPISODE * episode
        row, word = DETA_ROWS[episode % len(DETA_ROWS)], (3 * episode + 1) % 8
        address = f"{deta_address(0, row, word):#06x}"
        data = f"{int(rng.integers(0, 1 << 32)):#010x}"
        reset = {"at": base + 4, "reset": [6, RESET_PHASE], "cut_write": [address, data, "0xF", offset]}
        if episode % 2 == 0:
            other = f"{deta_address(1, (row + 1) % spec.NUM_ROWS, word):#06x}"
            reset["release_reads"] = [["W", other, f"{int(rng.integers(0, 1 << 32)):#010x}", "0xF"]]
            actions.append({"at": base + 8, "read": [other, "0xFFFFFFFF"]})
        else:
            reset["release_reads"] = [[address, "0xFFFFFFFF"]]
        actions.append(reset)
        actions += [{"at": base + 8, "read": [f"{deta_address(0, row, n):#06x}", "0xFFFFFFFF"]} for n in range(8)]
        rewrite = f"{int(rng.integers(0, 1 << 32)):#010x}"
        actions.append({"at": base + 56, "write": [address, rewrite, "0xF"]})
        actions.append({"at": base + 56, "read": [address, "0xFFFFFFFF"]})
        accepts.append({"from": base + 40, "to": base + 88, "one_in": 12, "min_spacing": 3})
    end = 128 + RESET_EPISODE * len(DETA_OFFSETS) + 16
    return {
        "description": "Resets under traffic while a write to delta-eta bank 0, not in use, waits 1 to 19 cycles after "
                       "its setup phase, with overlap removal on bank 1 and every frame checked: each cut word reads "
                       "its old value or the bytes written, the rest of its row keeps its value, a bank 1 write or a "
                       "read of the cut word has its setup phase in the first cycle after release, and the cut word "
                       f"is rewritten once the menu is back on bank 1. {WRITTEN_BY}",
        "seed": 5131, "instance": 2, "orbit_length": 32, "crossings": end,
        "align_delay": 40, "skew": {"min": 0, "max": 9},
        "registers": {"l1_latency": 20},
        "setup_before_traffic": True,
        "menus": {"one": dict(OLR_MENU, menu_id=0x5131)},
        "menu": "one",
        "l1a_random": accepts,
        "actions": actions,
        "traffic": [{"kind": "overlap"}],
    }


# Empty crossings at the end, so that no frame is counted around the final counter reads
QUIET_END = 12


def quiet(case):
    case["traffic"].insert(0, {"kind": "empty", "from": case["crossings"] - QUIET_END})
    return case


BUILDERS = {
    "an_one_hot": build_one_hot,
    "an_relu": build_relu,
    "an_extremes": build_extremes,
    "an_threshold": build_threshold,
    "an_clip": build_clip,
    "an_saturated": build_saturated,
    "an_hot_masked": build_hot_masked,
    "an_oot_rejected": build_oot,
    "an_weight_writes": build_weight_writes,
    "an_short_lock": build_short_lock,
    "an_switch": build_switch,
    "an_enable": build_enable,
    "an_reset_write": build_reset_write,
}
# Cases of other families that this file writes
OTHER_BUILDERS = {
    "olr_reset_write": build_olr_reset_write,
}


# Intent of each case
@functools.lru_cache(maxsize=None)
def generate(name):
    case = cases.load(CASES / f"{name}.json")
    assert case == quiet({**BUILDERS, **OTHER_BUILDERS}[name]()), f"{name}.json differs from its builder, run --write"
    commands, prediction, builder = cases.generate(case)
    print(f"{name}: {len(prediction.crossings)} crossings played")
    return case, commands, prediction, builder


def scored(name, menu_name=None, traffic_only=False):
    """Crossings with a frame under the named menu, or under any enabled menu, before the quiet end."""
    case, _, prediction, builder = generate(name)
    menus = [builder.menus[menu_name]] if menu_name else [m for m in builder.menus.values() if m.anomaly_enable]
    chosen = [c for c in prediction.crossings if c.beats is not None and any(c.menu == m for m in menus)
              and (not traffic_only or c.index < case["crossings"] - QUIET_END)]
    assert len(chosen) >= 8, f"{name}: only {len(chosen)} crossings under {menu_name or 'an enabled menu'}"
    return chosen


def frame_score(crossing):
    nine = crossing.beats[9] >> 64
    return nine & 0xFFFF, (nine >> 16) & 1, (nine >> 17) & 1


def writes(name, base):
    """Weight writes of the case to one bank, with their pslverr."""
    _, commands, _, _ = generate(name)
    return [cmd for cmd in commands if cmd.kind == "W" and base <= cmd.args[0] < base + 0x200]


def test_every_anomaly_case_is_listed():
    files = {path.stem for path in CASES.glob("an_*.json")} - {"an_example_weights"}
    listed = {line.split()[0] for line in (ROOT / "dv" / "tb" / "tests.txt").read_text().splitlines()
              if line.strip() and not line.startswith("#")}
    print(f"anomaly cases: {sorted(files)}")
    assert files == set(BUILDERS) and files <= listed


def test_one_hot_lights_each_region():
    seen = {}
    for crossing in scored("an_one_hot"):
        anomaly = crossing.result.anomaly
        lit = [i for i in range(REGIONS) if anomaly.regions[i]]
        if not lit:
            assert frame_score(crossing)[0] == 0
            continue
        assert len(lit) == 1
        region, x = lit[0], int(anomaly.regions[lit[0]])
        weight = 1 if region < HIDDEN else 2
        assert frame_score(crossing)[0] == (4 * (region % HIDDEN) + 1) * weight * x
        assert crossing.result.et[:, :spec.CORE_FIRST].any() and crossing.result.et[:, -spec.CORE_FIRST:].any()
        seen.setdefault(region, set()).add(x)
    print(f"regions lit: {len(seen)}, values {sorted(set().union(*seen.values()))}")
    assert sorted(seen) == list(range(REGIONS)) and all(v == {100, 70} for v in seen.values())


def test_relu_clips_both_layers():
    hidden = output = positive = 0
    for crossing in scored("an_relu"):
        anomaly = crossing.result.anomaly
        hidden += bool((anomaly.a < 0).any() and anomaly.score > 0)
        output += bool(anomaly.z < 0 and (anomaly.h > 0).any())
        positive += anomaly.score > 0
    print(f"an_relu: hidden ReLU clips in {hidden} scored crossings, output ReLU in {output}, {positive} scores > 0")
    assert hidden >= 8 and output >= 8 and positive >= 8


def test_extremes_reach_both_ends():
    top, bottom = BIAS_MAX + 32 * 1023 * 127, BIAS_MIN - 32 * 1023 * 128
    _, _, _, builder = generate("an_extremes")
    reached = set()
    for name in builder.menus:
        for crossing in scored("an_extremes", name, traffic_only=True):
            anomaly = crossing.result.anomaly
            assert (anomaly.regions == 1023).all() and frame_score(crossing)[2] == 1
            reached.update(int(a) for a in anomaly.a if a in (top, bottom, BIAS_MIN + 32 * 1023 * 127))
            if name == "score_clip":
                # Odd units clip at 255, even ones start from -2^19 and give 222
                assert anomaly.z == BIAS_MAX + 127 * 4 * (255 + 222) and anomaly.score == 65535
            if name == "negative":
                assert anomaly.z == BIAS_MIN - 128 * int(anomaly.h.sum()) and anomaly.score == 0
    print(f"an_extremes: layer 1 sums reached {sorted(reached)}")
    assert reached == {top, bottom, BIAS_MIN + 32 * 1023 * 127}


@pytest.mark.parametrize("menu_name,threshold", [("exact", 200), ("halved", 100)])
def test_score_on_and_below_threshold(menu_name, threshold):
    found = set()
    for crossing in scored("an_threshold", menu_name):
        score, flag, _ = frame_score(crossing)
        assert crossing.menu.anomaly_thr == threshold and flag == (score >= threshold)
        if score in (threshold, threshold - 1):
            found.add((score, flag))
        if menu_name == "halved" and crossing.result.anomaly.regions[0] == 199:
            assert score == threshold and flag
            found.add("tie")
    print(f"an_threshold {menu_name}: {found}")
    assert {(threshold, 1), (threshold - 1, 0)} <= found and (menu_name == "exact" or "tie" in found)


def test_clips_reached():
    clipped, exact, hidden = 0, 0, 0
    for crossing in scored("an_clip"):
        anomaly = crossing.result.anomaly
        shift2 = crossing.menu.anomaly_shift2
        unclipped = (max(0, anomaly.z) + (1 << shift2 >> 1)) >> shift2
        clipped += unclipped > 65535 and anomaly.score == 65535
        exact += unclipped == 65535
        hidden += bool(anomaly.a[0] > 255 and anomaly.h[0] == 255 and anomaly.score < 65535)
    print(f"an_clip: {clipped} scores clipped, {exact} exactly 65535, {hidden} hidden clips below the score clip")
    assert clipped >= 8 and exact >= 4 and hidden >= 4


def test_saturated_regions():
    forced = halo = clipped = 0
    for crossing in scored("an_saturated"):
        anomaly, sat = crossing.result.anomaly, crossing.result.sat
        core_sat = sat[:, spec.CORE_FIRST:spec.CORE_FIRST + spec.CORE_COLS].any()
        assert frame_score(crossing)[2] == core_sat
        forced += bool(any(anomaly.region_sat[i] and anomaly.sums[i] < 16 * 1023 and anomaly.regions[i] == 1023
                           for i in range(REGIONS)))
        halo += bool(sat.any() and not core_sat)
        clipped += bool(any(not anomaly.region_sat[i] and anomaly.sums[i] >= 16 * 1023 for i in range(REGIONS)))
    print(f"an_saturated: {forced} forced regions, {halo} halo-only saturations, {clipped} clipped regions")
    assert forced >= 8 and halo >= 8 and clipped >= 8


def test_masked_saturated_tower_is_not_forced():
    masked = bad = good = 0
    for crossing in scored("an_hot_masked", traffic_only=True):
        anomaly = crossing.result.anomaly
        assert crossing.em[9, 10] == 255 and crossing.had[9, 10] == 255 and crossing.menu.hot_mask[10] >> 9 & 1
        assert not anomaly.region_sat[9] and anomaly.regions[9] < 1023 and anomaly.regions[9] > 0
        masked += 1
        if crossing.bad_links >> 14 & 1:
            assert not anomaly.region_sat[22]
            bad += 1
        else:
            assert anomaly.region_sat[22] and anomaly.regions[22] == 1023 and frame_score(crossing)[2]
            good += 1
    print(f"an_hot_masked: {masked} crossings with the masked tower, link 14 bad in {bad} and good in {good}")
    assert bad >= 8 and good >= 8


def test_rejected_towers_leave_their_regions():
    _, _, _, builder = generate("an_oot_rejected")
    changed = {}
    for crossing in scored("an_oot_rejected", traffic_only=True):
        plain = fixed.anomaly_from_raw(crossing.em, crossing.had, crossing.menu, crossing.weights, crossing.bad_links)
        anomaly = crossing.result.anomaly
        core = crossing.result.rejected[:, spec.CORE_FIRST:spec.CORE_FIRST + spec.CORE_COLS].any()
        assert (list(plain.regions) != list(anomaly.regions)) == bool(core)
        assert anomaly.region_sat[18], "the flagged saturated tower of region 18 is kept"
        name = next(n for n, m in builder.menus.items() if m == crossing.menu)
        changed[name] = changed.get(name, 0) + (plain.score != anomaly.score)
    print(f"an_oot_rejected: scores changed by rejection per menu: {changed}")
    assert changed["all"] >= 8 and changed["below"] >= 8 and changed["off"] == 0


def test_weight_writes_refused_and_used():
    _, commands, prediction, _ = generate("an_weight_writes")
    results = [(cmd.args[0], cmd.args[3]) for cmd in commands if cmd.kind == "W" and cmd.args[0] >= REG_WEIGHTS]
    refused = sum(err for _, err in results)
    print(f"an_weight_writes: {len(results)} weight writes, {refused} refused")
    assert refused == 3 + 6 + 2 and len(results) - refused >= 128 + 20

    # Bank 1 words written while bank 0 was in use change the scores after the switch back
    ones = [c for c in scored("an_weight_writes", "one")]
    first, last = ones[0], ones[-1]
    assert not (first.weights == last.weights).all()
    differ = sum(fixed.anomaly(c.result.et, c.result.sat, c.menu, first.weights).score != c.result.anomaly.score
                 for c in ones if c.index > 32 * LOAD_ORBITS)
    print(f"an_weight_writes: {differ} late scores differ with the bank as first loaded")
    assert differ >= 8


def short_lock_windows(name):
    """For each short lock: the start of the last crossing before it and of the lock's first crossing."""
    _, commands, prediction, _ = generate(name)
    starts = sorted(c.start for c in prediction.crossings)
    windows = []
    for crossing in prediction.crossings:
        if crossing.lost:
            before = max(t for t in starts if t < crossing.start)
            windows.append((before, crossing.start))
    return windows


def test_short_lock_writes_land_in_the_window():
    _, commands, prediction, _ = generate("an_short_lock")
    windows = [(before, start) for before, start in short_lock_windows("an_short_lock")
               if start - before < spec.XING_CYCLES]
    player = system.Player(commands, system.Timing(slow=False))
    player.run()
    acted = sorted(t for t, ops in player.apb.items() for op in ops if op.kind == "W" and op.args[0] >= REG_WEIGHTS)
    inside = sum(any(before <= t <= start + spec.XING_CYCLES for before, start in windows) for t in acted)
    gaps = sorted({start - before for before, start in windows})
    print(f"an_short_lock: {len(windows)} short locks, gaps {gaps}, {inside} of {len(acted)} writes act inside")
    assert len(windows) == len(short_plan()) and max(gaps) < spec.XING_CYCLES
    assert inside >= len(windows) // 2
    # Each write is accepted and read back before the next one
    written, reads = {}, 0
    for cmd in commands:
        if cmd.kind == "W" and cmd.args[0] >= REG_WEIGHTS:
            assert cmd.args[3] == 0
            written[cmd.args[0]] = cmd.args[1]
        elif cmd.kind == "R" and cmd.args[0] >= REG_WEIGHTS:
            assert cmd.args[1] == written[cmd.args[0]]
            reads += 1
    assert reads == len(windows)


def test_switch_marks_and_changes_bank_and_shifts():
    case, _, prediction, builder = generate("an_switch")
    marked = [c for c in prediction.crossings if c.menu_switch and c.index >= 32 * LOAD_ORBITS]
    assert [c.index for c in marked] == [entry["crossing"] for entry in case["menu_contrast"]]
    for crossing in marked:
        assert (crossing.beats[0] >> 57) & 1


def test_enable_off_gives_zeros():
    _, _, _, builder = generate("an_enable")
    on, off = builder.menus["on"], builder.menus["off"]
    shown = 0
    for crossing in scored("an_enable", "off"):
        assert frame_score(crossing) == (0, 0, 0) and (crossing.beats[0] >> 58) & 3 == 0
        ram, _ = crossing.weight_ram
        enabled = fixed.anomaly(crossing.result.et, crossing.result.sat, on, ram[on.anomaly_bank])
        shown += enabled.score > 0 or enabled.flag or enabled.sat
    flagged = sum(frame_score(c)[1] for c in scored("an_enable", "on"))
    print(f"an_enable: {shown} disabled crossings would show a score, {flagged} enabled crossings flagged")
    assert shown >= 8 and flagged >= 8


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description="Write the anomaly score cases")
    parser.add_argument("--write", action="store_true")
    parser.add_argument("names", nargs="*")
    arguments = parser.parse_args()
    if arguments.write:
        builders = {**BUILDERS, **OTHER_BUILDERS}
        for name in arguments.names or sorted(builders):
            path = CASES / f"{name}.json"
            path.write_text(json.dumps(quiet(builders[name]()), indent=2) + "\n")
            print(f"wrote {path.relative_to(ROOT)}")


def test_long_throughput_scores_every_saturated_crossing():
    case = cases.load(CASES / "long_throughput.json")
    menu = cases.Builder(case).menus[case["menu"]]
    assert menu.anomaly_enable == 1
    rule = case["anomaly_weights"][str(menu.anomaly_bank)]
    assert "random" in rule
    weights = cases.weight_set(rule)
    em, had = events.saturated_ring().instance(case["instance"])
    result = fixed.run(em, had, menu, case["instance"], weights=weights)
    values, region_sat = fixed.anomaly_regions(result.et, result.sat)
    print(f"long_throughput: saturated crossing scores {result.anomaly}")
    assert len(np.unique(weights)) > 100
    assert (values == spec.ANOMALY_REGION_MAX).all() and region_sat.all()
    assert result.anomaly.sat


def test_cut_write_leaves_either_value():
    player = system.Player([], system.Timing(slow=False))
    address, neighbour = weight_address(1, 2, 5), weight_address(1, 2, 6)
    assert player.write_register(address, 0x11223344, 0xF, 0) == 0
    assert player.write_register(neighbour, 0x01020304, 0xF, 0) == 0
    assert player.write_register(address, 0x55667788, 0x5, 1, cut=True) == 0
    assert player.read_register(address, 2) == (0x11223344, 0)
    assert player.read_alternative(address) == 0x11663388
    assert player.read_alternative(neighbour) is None
    assert player.weight_either[1].sum() == 2
    with pytest.raises(system.CaseError):
        player.write_register(address, 0x0, 0xF, 3, cut=True)

    # A rewrite decides the bytes it writes, and a whole one the word
    assert player.write_register(address, 0xAA, 0x1, 4) == 0
    assert player.read_register(address, 5) == (0x112233AA, 0) and player.read_alternative(address) == 0x116633AA
    assert player.write_register(address, 0xCAFEF00D, 0xF, 6) == 0
    assert player.read_alternative(address) is None and not player.weight_either.any()

    # A cut write equal to the old bytes leaves nothing undecided, and one to the bank in use changes nothing
    assert player.write_register(neighbour, 0x01020304, 0xF, 7, cut=True) == 0
    assert player.write_register(weight_address(0, 0, 0), 0x1, 0xF, 8, cut=True) == 1
    assert not player.weight_either.any()

    # The same for a delta-eta word of the bank not in use
    deta = 0x1400 + 0x20 * 3 + 4 * 2
    assert player.write_register(deta, 0x0A0B0C0D, 0xF, 9) == 0
    assert player.write_register(deta, 0x1A1B1C1D, 0xC, 10, cut=True) == 0
    assert player.read_register(deta, 11) == (0x0A0B0C0D, 0) and player.read_alternative(deta) == 0x1A1B0C0D
    assert player.write_register(deta, 0x0, 0xF, 12) == 0 and player.read_alternative(deta) is None
    with pytest.raises(system.CaseError):
        player.write_register(system.REG_L1_LATENCY, 20, 0xF, 13, cut=True)


def cut_reads(name, offsets, low, high):
    """Check every table read of a reset case against the words written, and count the reads of a
    cut word, which must list the old word and the written one."""
    _, commands, _, _ = generate(name)
    cut = [cmd for cmd in commands if cmd.kind == "U"]
    assert len(cut) == len(offsets) and all(cmd.args[1] == offset + 1 and cmd.args[5] == 0
                                            for cmd, offset in zip(cut, offsets))
    written, either = {}, 0
    pending = {}
    for cmd in commands:
        if cmd.kind == "W" and low <= cmd.args[0] < high and not cmd.args[3]:
            written[cmd.args[0]] = cmd.args[1]
            pending.pop(cmd.args[0], None)
        elif cmd.kind == "U":
            pending[cmd.args[2]] = cmd.args[3]
        elif cmd.kind == "R" and low <= cmd.args[0] < high:
            alternative = cmd.args[4] if len(cmd.args) > 4 else None
            if cmd.args[0] in pending:
                assert cmd.args[1] == written[cmd.args[0]] and alternative == pending[cmd.args[0]]
                either += 1
            else:
                assert alternative is None and cmd.args[1] == written[cmd.args[0]]
    print(f"{name}: {len(cut)} cut writes, {either} reads of either value")
    assert either == len(offsets) + len(offsets) // 2 and not pending


def test_reset_write_cuts_and_reads():
    _, _, prediction, _ = generate("an_reset_write")
    cut_reads("an_reset_write", RESET_OFFSETS, REG_WEIGHTS, REG_WEIGHTS + 0x400)

    # Bank 1 scores after every reset, and the rewritten bank 0 at the end
    ones, zeros = scored("an_reset_write", "one"), scored("an_reset_write", "zero")
    after = [c for c in ones if c.index > reset_episode_base(0)]
    assert len({c.epoch for c in after}) >= len(RESET_OFFSETS)
    first = prediction.crossings[0].weight_ram[0]
    final = zeros[-1].weights
    assert not (first[0] == final).all()
    print(f"an_reset_write: {len(after)} crossings on bank 1 after the first reset, {len(zeros)} on bank 0")


def test_olr_reset_write_cuts_and_reads():
    _, _, prediction, _ = generate("olr_reset_write")
    cut_reads("olr_reset_write", DETA_OFFSETS, 0x1000, 0x1800)

    # Overlap removal on bank 1 after every reset, with the bank 1 words written in the first cycle after release
    used = [c for c in prediction.crossings if c.beats is not None and c.deta is not None]
    epochs = {c.epoch for c in used}
    tables = {str(c.deta) for c in used}
    print(f"olr_reset_write: {len(used)} crossings with overlap removal in {len(epochs)} locks, {len(tables)} tables")
    assert len(epochs) == len(DETA_OFFSETS) + 1 and len(tables) == len(DETA_OFFSETS) // 2 + 2

# Cycle-level vectors of the global stage

import copy
import math
import os

import numpy as np

INPUTS = 6
BEATS = 10
XING = 10
GL_LATENCY = 40
BEAT_MASK = (1 << 128) - 1

POWER_ON_RESET = 16
FRAME_DELAY_RESET = 109
FRAME_DELAY_MIN = 10
FRAME_DELAY_MAX = 159
ORBIT_LENGTH_RESET = 3564
ORBIT_LENGTH_MIN = 16
ORBIT_LENGTH_MAX = 4095
APB_CYCLES = 2
CONDS = 32

# Register map
REG_IDENT = 0x0000
REG_VERSION = 0x0004
REG_CTRL = 0x0008
REG_STATUS = 0x000C
REG_ORBIT_LENGTH = 0x0014
REG_FRAME_DELAY = 0x0018
REG_ACTIVE_MENU_ID = 0x0030
REG_REQUEST_COUNT = 0x0040
REG_FRAMES_SKIPPED = 0x0044
REG_STROBE_ERRORS = 0x0050
REG_BC0_ERRORS = 0x0054
REG_INPUT_MISSED = 0x0080
REG_COND_PASSED = 0x0100
REG_COND_ACCEPTED = 0x0180
MENU_FIRST = 0x0800
MENU_LAST = 0x0DFF
IDENT_VALUE = 0x45525947
VERSION_VALUE = 0x00010200
CTRL_RESYNC = 1 << 0
CTRL_MENU_ARM = 1 << 2
CTRL_COUNTER_CLEAR = 1 << 3
COUNTER_MAX = (1 << 32) - 1

# Instance frame fields
IN_INSTANCE_LSB = 12
IN_MENU_LSB = 16
IN_LOCKED_BIT = 56
IN_FLAG_BIT = 58
IN_SCORE_LSB = 64
IN_FLAG9_BIT = 80
JET_ET_W, EG_ET_W, TAU_ET_W, LRJ_ET_W = 21, 14, 18, 17
IN_ET_W, IN_HT_W, IN_EXY_W = 23, 30, 24
LIST_SIZES = {"jet": 12, "eg": 8, "tau": 4, "lrj": 4}
ET_WIDTHS = {"jet": JET_ET_W, "eg": EG_ET_W, "tau": TAU_ET_W, "lrj": LRJ_ET_W}

# Global frame fields for the summary
GL_ABSENT_LSB = 32
GL_CUT_LSB = 40


class GlobalCaseError(ValueError):
    pass


# Instance frame packing

def pack_jet(obj):
    return (1 | (obj["et"] << 1) | (obj["phi"] << 22) | (obj["eta"] << 26) | (obj.get("sat", 0) << 31))


def pack_eg(obj):
    return (1 | (obj["et"] << 1) | (obj["phi"] << 15) | (obj["eta"] << 19) | (obj.get("iso", 0) << 24)
            | (obj.get("hoe", 0) << 25) | (obj.get("sat", 0) << 26))


def pack_tau(obj):
    return (1 | (obj["et"] << 1) | (obj["phi"] << 19) | (obj["eta"] << 23) | (obj.get("iso", 0) << 28)
            | (obj.get("sat", 0) << 29))


def pack_lrj(obj):
    return (1 | (obj["et"] << 1) | (obj["phi"] << 18) | (obj["eta"] << 22) | (obj.get("subjets", 1) << 27)
            | (obj.get("sat", 0) << 31))



def instance_order(objects):
    """Valid slots first, never a larger ET after a smaller one; equal ETs keep their order."""
    return sorted(objects, key=lambda obj: -obj["et"])


def signed_field(value, width):
    if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
        raise GlobalCaseError(f"value {value} does not fit {width} bits signed")
    return value & ((1 << 31) - 1)


def out_of_order(objects, size):
    """Smallest ET first, behind an empty slot when the list has room."""
    listed = list(reversed(instance_order(objects)))
    return ([None] + listed) if len(listed) < size else listed


def instance_frame(content, bcid, instance, menu_id, seq, locked=1, disorder=()):
    """The 10 beats of one instance frame, in the format of the instance's trigger frame. The lists named in
    disorder break the instance's order."""
    lists = {kind: instance_order(content.get(kind, [])) for kind in LIST_SIZES}
    for kind in disorder:
        lists[kind] = out_of_order(lists[kind], LIST_SIZES[kind])
    for kind, size in LIST_SIZES.items():
        if len(lists[kind]) > size:
            raise GlobalCaseError(f"{len(lists[kind])} {kind} objects in one instance frame")
        for obj in [entry for entry in lists[kind] if entry is not None]:
            if not 0 <= obj["et"] < (1 << ET_WIDTHS[kind]) or not 0 <= obj["phi"] < 16 or not 0 <= obj["eta"] < 32:
                raise GlobalCaseError(f"{kind} object {obj} out of range")
    flag = content.get("flag", 0)
    beats = [0] * BEATS
    counts = {kind: sum(1 for entry in lists[kind] if entry is not None) for kind in LIST_SIZES}
    beats[0] = ((bcid & 0xFFF) | ((instance & 7) << IN_INSTANCE_LSB) | ((menu_id & 0xFFFF) << IN_MENU_LSB)
                | (locked << IN_LOCKED_BIT) | (flag << IN_FLAG_BIT) | (counts["jet"] << 64)
                | (counts["eg"] << 68) | ((seq & 0xFF) << 72) | (counts["tau"] << 80))
    for slot, obj in enumerate(lists["jet"]):
        if obj is not None:
            beats[1 + slot // 4] |= pack_jet(obj) << (32 * (slot % 4))
    for slot, obj in enumerate(lists["eg"]):
        if obj is not None:
            beats[4 + slot // 4] |= pack_eg(obj) << (32 * (slot % 4))
    for slot, obj in enumerate(lists["tau"]):
        if obj is not None:
            beats[7] |= pack_tau(obj) << (32 * slot)
    for slot, obj in enumerate(lists["lrj"]):
        if obj is not None:
            beats[8] |= pack_lrj(obj) << (32 * slot)

    # Sums and anomaly words
    et, ht = content.get("et", 0), content.get("ht", 0)
    if not 0 <= et < (1 << IN_ET_W) or not 0 <= ht < (1 << IN_HT_W):
        raise GlobalCaseError(f"ET {et} or HT {ht} out of range")
    sat = content.get("sum_sat", (0, 0, 0, 0))
    beats[6] = (et | (sat[0] << 31) | (ht << 32) | (sat[1] << 63)
                | (signed_field(content.get("ex", 0), IN_EXY_W) << 64) | (sat[2] << 95)
                | (signed_field(content.get("ey", 0), IN_EXY_W) << 96) | (sat[3] << 127))
    score = content.get("score", 0)
    if not 0 <= score < (1 << 16):
        raise GlobalCaseError(f"anomaly score {score} out of range")
    beats[9] = (score << IN_SCORE_LSB) | (flag << IN_FLAG9_BIT)
    return beats


# Traffic builders: each returns the content of the six inputs of one source crossing

def random_objects(rng, kind, count, et_max, style):
    objects = []
    for _ in range(count):
        obj = {"et": int(rng.integers(0, et_max + 1)), "phi": int(rng.integers(0, 16)),
               "eta": int(rng.integers(0, 32))}
        if kind in ("eg", "tau"):
            obj["iso"] = int(rng.integers(0, 2))
        if kind == "eg":
            obj["hoe"] = int(rng.integers(0, 2))
        if kind == "lrj":
            obj["subjets"] = int(rng.integers(1, 16))
        obj["sat"] = int(rng.random() < style.get("sat_rate", 0.02))
        objects.append(obj)
    return objects


def random_sums(rng, style):
    scale = style.get("sum_scale", 1.0)
    et = int(rng.integers(0, int((1 << IN_ET_W) * scale)))
    ht = int(rng.integers(0, int((1 << IN_HT_W) * scale)))
    half = int((1 << (IN_EXY_W - 1)) * scale)
    sat_rate = style.get("sum_sat_rate", 0.02)
    return {"et": min(et, (1 << IN_ET_W) - 1), "ht": min(ht, (1 << IN_HT_W) - 1),
            "ex": int(rng.integers(-half, half)), "ey": int(rng.integers(-half, half)),
            "sum_sat": tuple(int(rng.random() < sat_rate) for _ in range(4))}


def traffic_random(rng, tick, style):
    occupancy = style.get("occupancy", 0.5)
    et_scale = style.get("et_scale", 1.0)
    inputs = []
    for _ in range(INPUTS):
        content = {}
        for kind, size in LIST_SIZES.items():
            count = int(rng.binomial(size, occupancy))
            et_max = max(1, int(((1 << ET_WIDTHS[kind]) - 1) * et_scale))
            content[kind] = random_objects(rng, kind, count, et_max, style)
        content.update(random_sums(rng, style))
        content["score"] = int(rng.integers(0, 1 << 16))
        content["flag"] = int(rng.random() < style.get("flag_rate", 0.2))
        inputs.append(content)
    return inputs


def traffic_ties(rng, tick, style):
    """ETs from a short list, so that many objects tie across inputs and slots."""
    values = style.get("values", [0, 64, 64, 200, 200, 200])
    inputs = traffic_random(rng, tick, style)
    for content in inputs:
        for kind in LIST_SIZES:
            for obj in content[kind]:
                obj["et"] = int(values[int(rng.integers(0, len(values)))])
        if rng.random() < 0.5:
            content["score"] = int(style.get("score", 1000))
    return inputs


def traffic_et0(rng, tick, style):
    """Every other crossing is empty; the others hold valid objects of ET 0 beside empty slots."""
    inputs = []
    for _ in range(INPUTS):
        content = {}
        if tick % 2 == 1:
            for kind, size in LIST_SIZES.items():
                count = int(rng.integers(0, size + 1))
                content[kind] = random_objects(rng, kind, count, 0, {"sat_rate": 0})
                if count and rng.random() < 0.3:
                    content[kind][0]["et"] = int(rng.integers(1, 4))
        inputs.append(content)
    return inputs


def full_content(rng, largest):
    content = {}
    for kind, size in LIST_SIZES.items():
        et_max = (1 << ET_WIDTHS[kind]) - 1
        objects = random_objects(rng, kind, size, et_max, {"sat_rate": 0.3})
        if largest:
            for obj in objects:
                obj.update(et=et_max, phi=15, eta=31, sat=1)
                if kind in ("eg", "tau"):
                    obj["iso"] = 1
                if kind == "eg":
                    obj["hoe"] = 1
                if kind == "lrj":
                    obj["subjets"] = 15
        content[kind] = objects
    half = 1 << (IN_EXY_W - 1)
    if largest:
        content.update(et=(1 << IN_ET_W) - 1, ht=(1 << IN_HT_W) - 1, ex=half - 1, ey=-half, sum_sat=(1, 1, 1, 1),
                       score=0xFFFF, flag=1)
    else:
        content.update(random_sums(rng, {"sum_sat_rate": 0.3}))
        content.update(score=int(rng.integers(0, 1 << 16)), flag=int(rng.integers(0, 2)))
    return content


def traffic_full(rng, tick, style):
    """Full lists from every input; every third crossing carries the largest value in every field."""
    largest = tick % 3 == 0
    inputs = [full_content(rng, largest) for _ in range(INPUTS)]
    if tick % 3 == 1:
        # Largest unsaturated sums, both signs
        half = 1 << (IN_EXY_W - 1)
        for index, content in enumerate(inputs):
            negative = index % 2 == 1
            content.update(et=(1 << IN_ET_W) - 1, ht=(1 << IN_HT_W) - 1, ex=-half if negative else half - 1,
                           ey=half - 1 if negative else -half, sum_sat=(0, 0, 0, 0))
    return inputs


def traffic_saturated(rng, tick, style):
    """Every tower-derived field saturated, from one of a few fixed bodies."""
    bodies = style.setdefault("_bodies", [])
    if not bodies:
        body_rng = np.random.default_rng(style.get("body_seed", 7))
        for _ in range(style.get("bodies", 4)):
            body = []
            for _ in range(INPUTS):
                content = full_content(body_rng, False)
                for kind in LIST_SIZES:
                    for obj in content[kind]:
                        obj["sat"] = 1
                        obj["et"] = (1 << ET_WIDTHS[kind]) - 1 - int(body_rng.integers(0, 4))
                content["sum_sat"] = (1, 1, 1, 1)
                content["flag"] = 1
                body.append(content)
            bodies.append(body)
    return bodies[tick % len(bodies)]


def traffic_windows(rng, tick, style):
    """Objects on the eta edges of the menu's windows, with every flag pattern."""
    edges = style.get("etas", [0, 1, 4, 5, 9, 10, 15, 16, 30, 31])
    inputs = traffic_random(rng, tick, dict(style, occupancy=style.get("occupancy", 0.25)))
    for content in inputs:
        for kind in LIST_SIZES:
            for obj in content[kind]:
                obj["eta"] = int(edges[int(rng.integers(0, len(edges)))])
                obj["et"] = int(rng.integers(0, style.get("et_max", 400)))
    return inputs


def axis_pairs():
    """Global phi pairs whose bin centres straddle each axis and each octant boundary."""
    return [((12 * k + 95) % 96, 12 * k) for k in range(8)]


def traffic_met_axes(rng, tick, style):
    """MET along each axis and octant boundary, and MHT from jet pairs straddling them."""
    magnitude = style.get("magnitude", 40000)
    directions = [(1, 0), (1, 1), (0, 1), (-1, 1), (-1, 0), (-1, -1), (0, -1), (1, -1)]
    step = tick % (2 * len(directions))
    dx, dy = directions[step % len(directions)]
    nudge = (step // len(directions)) * (1 if tick % 4 < 2 else -1)
    inputs = [{} for _ in range(INPUTS)]

    # Sums split across two inputs, with the sign of the missing vector
    total_x = -dx * magnitude
    total_y = -dy * magnitude + (nudge if dx and dy else 0)
    first = tick % INPUTS
    second = (first + 3) % INPUTS
    inputs[first].update(ex=total_x // 2, ey=total_y // 2, et=magnitude, ht=magnitude)
    inputs[second].update(ex=total_x - total_x // 2, ey=total_y - total_y // 2, et=magnitude, ht=magnitude)

    # A jet pair, or a single jet, on each direction
    low, high = axis_pairs()[(tick // 2) % 8]
    et = style.get("jet_et", 3000)
    for g, jet_et in ((low, et), (high, et + (nudge if tick % 3 == 0 else 0))):
        inputs[g // 16].setdefault("jet", []).append({"et": jet_et, "phi": g % 16, "eta": int(rng.integers(0, 32))})
    if tick % 5 == 4:
        inputs[(tick * 7) % INPUTS]["jet"] = [{"et": et, "phi": int(rng.integers(0, 16)), "eta": 3}]
        for index in range(INPUTS):
            if index != (tick * 7) % INPUTS:
                inputs[index].pop("jet", None)
    return inputs


def traffic_saturated_sums(rng, tick, style):
    """Saturated sums and jets in some inputs, clean full-scale values in the others."""
    inputs = traffic_random(rng, tick, dict(style, occupancy=0.3))
    pattern = tick % 6
    for index, content in enumerate(inputs):
        sat = [0, 0, 0, 0]
        if pattern == 0 or (pattern == index % 6):
            sat = [1, 1, 1, 1]
        elif pattern == 1:
            sat[index % 4] = 1
        content["sum_sat"] = tuple(sat)
        if pattern in (2, 3):
            for obj in content["jet"]:
                obj["sat"] = int(index == pattern)
        if pattern == 4:
            content.update(et=(1 << IN_ET_W) - 1, ht=(1 << IN_HT_W) - 1, ex=(1 << 23) - 1, ey=-(1 << 23))
    return inputs


def traffic_mass(rng, tick, style):
    """Two leading jets at the rows and phi pairs of the case, near the mass threshold."""
    pairs = style["pairs"]
    pair = pairs[tick % len(pairs)]
    inputs = [{} for _ in range(INPUTS)]
    for et, row, g in pair:
        inputs[g // 16].setdefault("jet", []).append({"et": et, "phi": g % 16, "eta": row})
    if style.get("soft_jets", True) and tick % 2:
        for index in range(INPUTS):
            inputs[index].setdefault("jet", []).append({"et": 32, "phi": int(rng.integers(0, 16)),
                                                         "eta": int(rng.integers(0, 32))})
    return inputs


def traffic_ranks(rng, tick, style):
    """Rank patterns: one input above the rest, strict interleaving both ways, full ties, a single object."""
    pattern = tick % 6
    leader = (tick // 6) % INPUTS
    inputs = [{} for _ in range(INPUTS)]
    for kind, size in LIST_SIZES.items():
        top = (1 << ET_WIDTHS[kind]) - 1
        for index in range(INPUTS):
            objects = []
            for slot in range(size):
                if pattern == 0:
                    et = top - slot if index == leader else slot
                elif pattern == 1:
                    et = top - (slot * INPUTS + index)
                elif pattern == 2:
                    et = top - (slot * INPUTS + INPUTS - 1 - index)
                elif pattern == 3:
                    et = 777
                elif pattern == 4:
                    et = top if index == leader and slot == 0 else None
                else:
                    et = top - slot * INPUTS if index % 2 else None
                if et is None:
                    continue
                objects.append({"et": et, "phi": (slot + index) % 16, "eta": (3 * slot + index) % 32,
                                "iso": slot % 2, "hoe": index % 2, "subjets": 1 + slot % 15})
            inputs[index][kind] = objects
    return inputs


TRAFFIC = {
    "random": traffic_random,
    "ties": traffic_ties,
    "et0": traffic_et0,
    "full": traffic_full,
    "saturated": traffic_saturated,
    "windows": traffic_windows,
    "met_axes": traffic_met_axes,
    "saturated_sums": traffic_saturated_sums,
    "mass": traffic_mass,
    "ranks": traffic_ranks,
}


# Menus

ETA_STEP = 0.0870


def geometry(name):
    """Eta of each row centre."""
    if name == "uniform":
        return [(row - 15.5) * ETA_STEP for row in range(32)]
    if name == "forward":
        # Rows widen toward both ends, as in the forward calorimeter
        return [math.copysign(0.5 * ETA_STEP * abs(row - 15.5) + 0.004 * (row - 15.5) ** 2, row - 15.5)
                for row in range(32)]
    raise GlobalCaseError(f"unknown geometry {name}")


def pair_mass2(cosh, sinh, pair):
    """Dijet mass squared in GeV squared of two (ET, row, global phi) jets, from the menu's table values."""
    (et_a, row_a, phi_a), (et_b, row_b, phi_b) = pair
    cosh_deta = (cosh[row_a] * cosh[row_b] - sinh[row_a] * sinh[row_b]) / 4096.0 ** 2
    cos_dphi = math.cos(2 * math.pi * (phi_a - phi_b) / 96)
    return 2 * (et_a / 32.0) * (et_b / 32.0) * (cosh_deta - cos_dphi)


def build_menu(model, description, pairs=None):
    description = copy.deepcopy(description)
    etas = geometry(description.get("geometry", "uniform"))
    cosh = [int(round(4096 * math.cosh(eta))) for eta in etas]
    sinh = [int(round(4096 * math.sinh(eta))) for eta in etas]

    # Tables given row by row, repeated over the 32 rows
    if "cosh" in description:
        cosh = [number(description["cosh"][row % len(description["cosh"])]) for row in range(32)]
    if "sinh" in description:
        sinh = [number(description["sinh"][row % len(description["sinh"])]) for row in range(32)]
    for entry in description.get("conds", []):
        # Place a mass threshold relative to the mass of a pair of the case
        if entry is not None and "mass_near" in entry:
            near = entry["mass_near"]
            mass2 = pair_mass2(cosh, sinh, pairs[near["pair"]])
            entry["mass"] = max(0, int(math.floor(mass2 * near.get("scale", 1.0))) + int(near.get("offset", 0)))
    conds = []
    for index in range(CONDS):
        entries = description.get("conds", [])
        entry = entries[index] if index < len(entries) and entries[index] is not None else None
        if entry is None:
            conds.append(model.Condition(enable=False, kind=0, count=0, iso=False, hoe=False, score=False, eta_low=0,
                                         eta_high=0, min_deta=0, thr=0, mass=0, prescale=0))
            continue
        conds.append(model.Condition(enable=bool(entry.get("enable", True)), kind=int(entry["kind"]),
                                     count=int(entry.get("count", 0)), iso=bool(entry.get("iso", False)),
                                     hoe=bool(entry.get("hoe", False)), score=bool(entry.get("score", False)),
                                     eta_low=int(entry.get("eta_low", 0)), eta_high=int(entry.get("eta_high", 31)),
                                     min_deta=int(entry.get("min_deta", 0)), thr=int(entry.get("thr", 0)),
                                     mass=int(entry.get("mass", 0)), prescale=int(entry.get("prescale", 1))))
    return model.GlobalMenu(menu_id=int(description["menu_id"]), inst_menu_id=int(description["inst_menu_id"]),
                            mht_jet_thr=int(description.get("mht_jet_thr", 0)), cosh=cosh, sinh=sinh, conds=conds)


def build_reset_menu(model):
    """The menu after reset: every register at its reset value."""
    conds = [model.Condition(enable=False, kind=0, count=0, iso=False, hoe=False, score=False, eta_low=0, eta_high=0,
                             min_deta=0, thr=0, mass=0, prescale=0) for _ in range(CONDS)]
    return model.GlobalMenu(menu_id=0, inst_menu_id=0, mht_jet_thr=0, cosh=[0x1000] * 32, sinh=[0] * 32, conds=conds)


def expand_menus(case):
    """Menus by name; "extends" copies another, "conds_repeat" repeats a list of conditions."""
    raw = case.get("menus", {})
    done = {}

    def resolve(name, depth=0):
        if name in done:
            return done[name]
        if name not in raw or depth > 8:
            raise GlobalCaseError(f"unknown menu {name}")
        entry = dict(raw[name])
        if "extends" in entry:
            base = dict(resolve(entry.pop("extends"), depth + 1))
            base.update(entry)
            entry = base
        if "conds_repeat" in entry:
            pattern = entry.pop("conds_repeat")
            entry["conds"] = [dict(pattern[index % len(pattern)]) for index in range(CONDS)]
        done[name] = entry
        return entry

    return {name: resolve(name) for name in raw}


# APB transfers and stimulus

class Transfer:
    def __init__(self, write, addr, data=0, strb=0xF, earliest=0, exact=False, label="", held=False):
        self.held = held
        self.release = None
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.earliest = earliest
        self.exact = exact
        self.setup = None
        self.error = None
        self.read_value = None
        self.label = label


class Script:
    """Everything the testbench drives, by cycle."""

    def __init__(self):
        self.resets = [(0, POWER_ON_RESET)]
        self.strobes = {}
        self.streams = [dict() for _ in range(INPUTS)]
        self.transfers = []
        self.disordered = {}
        self.end = 0

    def in_reset(self, cycle):
        return any(first <= cycle < first + length for first, length in self.resets)

    def reset_starts(self):
        return {first for first, _ in self.resets}

    def place_frame(self, instance, cycle, beats, faults):
        stream = self.streams[instance]
        for beat, data in enumerate(beats):
            valid, sof = 1, int(beat == 0)
            kind = faults.get("kind")
            at = faults.get("beat", 0)
            if kind == "absent_valid":
                return
            if kind == "absent_sof" and beat == 0:
                sof = 0
            if kind == "cut_valid" and (beat == at or (beat > at and not faults.get("resume", False))):
                stream.pop(cycle + beat, None)
                continue
            if kind == "cut_sof" and beat == at:
                sof = 1
            if kind == "sof_only" and beat == 0:
                valid = 0
            stream[cycle + beat] = (valid, sof, data & BEAT_MASK)

    def schedule(self, transfers):
        """Give every transfer its setup cycle, in order, two cycles each."""
        next_free = 0
        for item in transfers:
            setup = max(item.earliest, next_free)
            if item.exact and setup != item.earliest:
                raise GlobalCaseError(f"transfer {item.label} {item.addr:04x} cannot start at cycle {item.earliest}")
            if item.held:
                # Hold the access phase through the reset, until the port answers after it
                cut = [first + length for first, length in self.resets if first <= setup < first + length]
                if not item.exact or not cut:
                    raise GlobalCaseError(f"held transfer {item.addr:04x} at cycle {setup} is not set up in a reset")
                item.setup = setup
                item.release = cut[0]
                next_free = item.release + 2
                continue
            if self.in_reset(setup) or self.in_reset(setup + 1):
                raise GlobalCaseError(f"transfer {item.addr:04x} at cycle {setup} meets a reset")
            item.setup = setup
            next_free = setup + APB_CYCLES
        self.transfers = transfers


# Cycle model of the global stage

SLOT_PLACES = {"jet": [(1 + slot // 4, slot % 4) for slot in range(12)],
               "eg": [(4 + slot // 4, slot % 4) for slot in range(8)],
               "tau": [(7, slot) for slot in range(4)], "lrj": [(8, slot) for slot in range(4)]}


def out_of_order_kinds(frames, result):
    """List kinds in which a used input breaks the instance's order: a valid slot after an empty one, or a larger
    ET after a smaller one. A cut input counts with its used beats only."""
    kinds = set()
    for index, beats in enumerate(frames):
        if beats is None or (result.absent >> index) & 1:
            continue
        for kind, places in SLOT_PLACES.items():
            last = None
            for beat, lane in places:
                word = (beats[beat] >> (32 * lane)) & 0xFFFFFFFF if beat < len(beats) else 0
                valid = word & 1
                et = (word >> 1) & ((1 << ET_WIDTHS[kind]) - 1)
                if valid and (last == "empty" or (last is not None and et > last)):
                    kinds.add(kind)
                    break
                last = et if valid else "empty"
    return kinds


class Pending:
    """Effects of one sent crossing, due at later cycles."""

    def __init__(self, crossing, frame_start, bcid, result, first_of_menu):
        self.crossing = crossing
        self.frame_start = frame_start
        self.bcid = bcid
        self.result = result
        self.first_of_menu = first_of_menu
        self.undefined = set()


class GlobalCycleModel:
    def __init__(self, model, script, reset_menu):
        self.model = model
        self.script = script
        self.reset_menu = reset_menu
        self.frames = []
        self.dont_care = []
        self.latencies = set()
        self.notes = []
        self.skipped_total = 0
        self.sent_total = 0
        self.crossings_total = 0
        self.switches = []
        self.reset_state(None)

    def reset_state(self, cycle):
        self.phase_locked = False
        self.id_locked = False
        self.next_start = None
        self.last_bcid = None
        self.last_frame_start = None
        self.orbit_length = ORBIT_LENGTH_RESET
        self.frame_delay = FRAME_DELAY_RESET
        self.shadow = self.reset_menu.copy()
        self.stage = self.model.GlobalStage()
        self.active_menu_id = self.reset_menu.menu_id
        self.armed = False
        self.arm_time = None
        self.switch_due = False
        self.busy_until = None
        self.resync_time = None
        self.counters = {}
        self.events = {}

    def count(self, cycle, name, amount=1):
        self.events.setdefault(cycle, []).append(("count", name, amount))

    def in_flight(self, cycle):
        return self.busy_until is not None and cycle <= self.busy_until

    def switch_busy(self, cycle):
        return self.armed or self.in_flight(cycle) or self.switch_due

    def status(self, cycle):
        return (int(self.phase_locked) | (int(self.id_locked) << 1) | (int(self.armed) << 2)
                | (int(self.in_flight(cycle)) << 3))

    # Registers
    def counter_names(self):
        names = {REG_REQUEST_COUNT: "REQUEST_COUNT", REG_FRAMES_SKIPPED: "FRAMES_SKIPPED",
                 REG_STROBE_ERRORS: "STROBE_ERRORS", REG_BC0_ERRORS: "BC0_ERRORS"}
        for index in range(INPUTS):
            names[REG_INPUT_MISSED + 4 * index] = f"INPUT_MISSED[{index}]"
        for index in range(CONDS):
            names[REG_COND_PASSED + 4 * index] = f"COND_PASSED[{index}]"
            names[REG_COND_ACCEPTED + 4 * index] = f"COND_ACCEPTED[{index}]"
        return names

    def read(self, addr, cycle):
        # Bits 1:0 of the byte address are ignored
        addr &= ~3
        fixed = {REG_IDENT: IDENT_VALUE, REG_VERSION: VERSION_VALUE, REG_CTRL: 0, REG_STATUS: self.status(cycle),
                 REG_ORBIT_LENGTH: self.orbit_length, REG_FRAME_DELAY: self.frame_delay,
                 REG_ACTIVE_MENU_ID: self.active_menu_id}
        if addr in fixed:
            return fixed[addr], 0
        counters = self.counter_names()
        if addr in counters:
            return self.counters.get(counters[addr], 0), 0
        if MENU_FIRST <= addr <= MENU_LAST:
            try:
                return self.shadow.read_word(addr), 0
            except KeyError:
                return 0, 1
        return 0, 1

    def write(self, item, cycle):
        addr, data, strb = item.addr & ~3, item.data, item.strb
        read_only = {REG_IDENT, REG_VERSION, REG_STATUS, REG_ACTIVE_MENU_ID} | set(self.counter_names())
        in_menu = MENU_FIRST <= addr <= MENU_LAST
        if addr in read_only:
            return 1
        if addr not in (REG_CTRL, REG_ORBIT_LENGTH, REG_FRAME_DELAY) and not in_menu:
            return 1
        if strb != 0xF:
            return 1
        if addr == REG_ORBIT_LENGTH:
            value = data & 0xFFF
            if not ORBIT_LENGTH_MIN <= value <= ORBIT_LENGTH_MAX:
                return 1
            self.orbit_length = value
            return 0
        if addr == REG_FRAME_DELAY:
            value = data & 0xFF
            if not FRAME_DELAY_MIN <= value <= FRAME_DELAY_MAX:
                return 1
            self.frame_delay = value
            return 0
        if addr == REG_CTRL:
            if data & CTRL_MENU_ARM and self.switch_busy(cycle):
                return 1
            if data & CTRL_MENU_ARM:
                self.armed = True
                self.arm_time = cycle
            if data & CTRL_COUNTER_CLEAR:
                self.counters = {}
            return 0

        # Shadow menu, through the model's own register decoding
        if self.switch_busy(cycle):
            return 1
        trial = self.shadow.copy()
        if not trial.apply_write(addr, data):
            return 1
        self.shadow = trial
        return 0

    # Crossings
    def take_inputs(self, frame_start):
        frames = []
        for stream in self.script.streams:
            valid, sof, data = stream.get(frame_start, (0, 0, 0))
            if not (valid and sof):
                frames.append(None)
                continue
            beats = [data]
            for beat in range(1, BEATS):
                valid, sof, data = stream.get(frame_start + beat, (0, 0, 0))
                if not valid or sof:
                    break
                beats.append(data)
            frames.append(beats)
        return frames

    def start_crossing(self, cycle, bc0):
        if self.last_bcid is None:
            bcid = 0
        else:
            bcid = (self.last_bcid + 1) % self.orbit_length
        if bc0:
            if not self.id_locked:
                self.id_locked = True
                bcid = 0
            elif bcid != 0:
                self.count(cycle + 1, "BC0_ERRORS")
        self.last_bcid = bcid
        self.next_start = cycle + XING
        self.crossings_total += 1

        # Menu switch at crossing ID 0, or at the next crossing sent when that one is skipped
        if self.armed and self.id_locked and bcid == 0 and cycle > self.arm_time:
            self.switch_due = True

        frame_start = cycle + self.frame_delay
        if self.last_frame_start is not None and frame_start < self.last_frame_start + BEATS:
            self.count(cycle + 1, "FRAMES_SKIPPED")
            self.skipped_total += 1
            return
        self.last_frame_start = frame_start
        self.sent_total += 1
        first = False
        if self.switch_due:
            self.stage.switch(self.shadow)
            self.switch_due = False
            self.armed = False
            first = True
            self.busy_until = frame_start + GL_LATENCY + BEATS - 1
            self.events.setdefault(self.busy_until, []).append(("active", self.shadow.menu_id, 0))
            self.switches.append({"crossing": self.crossings_total - 1, "start": cycle, "taken": frame_start,
                                  "last": self.busy_until})
        frames = self.take_inputs(frame_start)
        result = self.stage.crossing(frames, bcid, self.id_locked)
        pending = Pending(self.crossings_total - 1, frame_start, bcid, result, first)
        pending.undefined = out_of_order_kinds(frames, result)
        self.events.setdefault(frame_start + BEATS + 1, []).append(("missed", pending, 0))
        self.events.setdefault(frame_start + GL_LATENCY, []).append(("frame", pending, 0))

    def apply_event(self, cycle, event):
        kind, what, amount = event
        if kind == "count":
            self.counters[what] = min(COUNTER_MAX, self.counters.get(what, 0) + amount)
        elif kind == "missed":
            lost = what.result.absent | what.result.cut
            for index in range(INPUTS):
                if (lost >> index) & 1:
                    self.apply_event(cycle, ("count", f"INPUT_MISSED[{index}]", 1))
        elif kind == "frame":
            result = what.result
            self.frames.append({"cycle": cycle, "frame_start": what.frame_start, "crossing": what.crossing, "bcid": what.bcid,
                                "request": int(result.request), "beats": list(result.beats), "length": BEATS,
                                "first_of_menu": what.first_of_menu,
                                "undefined": what.undefined | self.script.disordered.get(what.frame_start, set())})
            self.latencies.add(cycle - what.frame_start)
            if result.request:
                self.apply_event(cycle, ("count", "REQUEST_COUNT", 1))
            for index in range(CONDS):
                if (result.passed >> index) & 1:
                    self.apply_event(cycle, ("count", f"COND_PASSED[{index}]", 1))
                if (result.accepted >> index) & 1:
                    self.apply_event(cycle, ("count", f"COND_ACCEPTED[{index}]", 1))
        elif kind == "active":
            # Shown from the cycle after the last beat, so reads set up in that cycle see it
            self.active_menu_id = what
        else:
            raise AssertionError(kind)

    def run(self):
        script = self.script
        by_setup = {}
        held = {}
        for item in script.transfers:
            if item.held:
                held[item.release] = item
            else:
                by_setup.setdefault(item.setup, []).append(item)
        by_access = {item.setup + 1: item for item in script.transfers if not item.held}
        reset_starts = script.reset_starts()

        for cycle in range(script.end + 1):
            if script.in_reset(cycle):
                if cycle in reset_starts:
                    # Frames in progress stop at the first reset edge, and this cycle may still show the old beat
                    self.dont_care.append(cycle)
                    for frame in self.frames:
                        if frame["cycle"] + frame["length"] > cycle:
                            frame["length"] = max(0, cycle - frame["cycle"])
                self.reset_state(cycle)
                continue

            # An access phase without its setup phase since reset is refused in the next cycle, reads
            # zero and writes nothing
            item = held.get(cycle)
            if item is not None:
                item.read_value, item.error = 0, 1

            # Reads see the state held in their setup cycle
            for item in by_setup.get(cycle, []):
                if not item.write:
                    item.read_value, item.error = self.read(item.addr, cycle)

            # Effects counted in this cycle
            for event in self.events.pop(cycle, []):
                self.apply_event(cycle, event)

            # Crossing timing
            access = by_access.get(cycle)
            resync = access is not None and access.write and access.addr == REG_CTRL and access.strb == 0xF \
                and access.data & CTRL_RESYNC and not (access.data & CTRL_MENU_ARM and self.switch_busy(cycle))
            strobe = cycle in script.strobes
            bc0 = strobe and script.strobes[cycle]
            if resync:
                self.phase_locked = False
                self.id_locked = False
                self.resync_time = cycle
            elif self.phase_locked:
                if cycle == self.next_start:
                    self.start_crossing(cycle, bc0)
                else:
                    if strobe:
                        self.count(cycle + 1, "STROBE_ERRORS")
                    if bc0:
                        self.count(cycle + 1, "BC0_ERRORS")
            elif strobe:
                self.phase_locked = True
                self.last_bcid = None
                self.start_crossing(cycle, bc0)

            # Writes change their register at the end of the access cycle
            if access is not None and access.write:
                access.error = self.write(access, cycle)

        # Frames past the end are checked up to the last cycle
        for frame in self.frames:
            frame["length"] = max(0, min(frame["length"], script.end + 1 - frame["cycle"]))
        for item in script.transfers:
            if item.error is None:
                raise GlobalCaseError(f"transfer {item.addr:04x} at cycle {item.setup} was never served")


# Case to script

class Beats:
    """Beat dictionary shared by the lines of one file."""

    def __init__(self):
        self.ids = {0: 0}
        self.values = [0]

    def id(self, value):
        if value not in self.ids:
            self.ids[value] = len(self.values)
            self.values.append(value)
        return self.ids[value]


def add_junk(beats, rng):
    """Set the fields that the global stage does not take: bad links, new menu, no score, the list counts, the
    sequence, the spare bits of e/gamma and tau slots and of the sum lanes, and the monitor words of beat 9."""
    beats = list(beats)
    junk0 = ((int(rng.integers(0, 1 << 24)) << 32) | (1 << 57) | (1 << 59) | (int(rng.integers(0, 1 << 16)) << 64)
             | (int(rng.integers(0, 1 << 8)) << 72) | (int(rng.integers(0, 16)) << 80)
             | (int(rng.integers(0, 1 << 44)) << 84))
    count_bits = (0xF << 64) | (0xF << 68) | (0xFF << 72) | (0xF << 80)
    beats[0] = (beats[0] & ~count_bits & BEAT_MASK) | junk0
    for beat in (4, 5):
        for lane in range(4):
            beats[beat] |= int(rng.integers(0, 32)) << (32 * lane + 27)
    for lane in range(4):
        beats[7] |= int(rng.integers(0, 4)) << (32 * lane + 30)

    # Sum lanes above their fields: ET 30:23, HT 30, Ex and Ey 30:24 of each lane
    sum_lanes = (int(rng.integers(0, 1 << 8)) << 23) | (int(rng.integers(0, 2)) << 62)
    sum_lanes |= (int(rng.integers(0, 1 << 7)) << 88) | (int(rng.integers(0, 1 << 7)) << 120)
    beats[6] ^= sum_lanes
    beats[9] |= (int(rng.integers(0, 1 << 10)) | (int(rng.integers(0, 1 << 10)) << 16)
                 | (int(rng.integers(0, 1 << 23)) << 32) | (1 << 81) | (3 << 96))
    return beats


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def build_script(case, menus, rng):
    script = Script()
    orbit = int(case.get("orbit_length", 64))
    orbit_start = int(case.get("orbit_start", 0))
    ticks = int(case["ticks"])
    frame_delay = int(case.get("frame_delay", FRAME_DELAY_RESET))
    source_delay = int(case.get("source_delay", frame_delay))
    skew = case.get("skew", [0] * INPUTS)
    source_menu = int(case.get("source_menu_id", 0))
    traffic = dict(case.get("traffic", {"style": "random"}))
    builder = TRAFFIC[traffic.get("style", "random")]
    transfers = []

    # Setup after the power-on reset: orbit, delay and the first menu
    cycle = POWER_ON_RESET
    setup = []
    if orbit != ORBIT_LENGTH_RESET:
        setup.append(Transfer(True, REG_ORBIT_LENGTH, orbit))
    if frame_delay != FRAME_DELAY_RESET:
        setup.append(Transfer(True, REG_FRAME_DELAY, frame_delay))
    if "first_menu" in case:
        name = case["first_menu"]
        for addr, value in menus[name].register_writes():
            setup.append(Transfer(True, addr, value, label=f"menu:{name}"))
    for item in setup:
        item.earliest = cycle
    transfers += setup
    first_tick = POWER_ON_RESET + APB_CYCLES * len(setup) + 20
    first_tick += (-first_tick) % XING
    if "first_menu" in case:
        # Arm once the crossing ID is locked, so that the switch falls on the next orbit boundary
        first_bc0 = (orbit - orbit_start) % orbit
        transfers.append(Transfer(True, REG_CTRL, CTRL_MENU_ARM, earliest=first_tick + XING * (first_bc0 + 1) + 2,
                                  label="arm"))

    # Actions by source crossing
    actions = {}
    for action in case.get("actions", []) + random_actions(case.get("random_actions"), rng):
        actions.setdefault(int(action["tick"]), []).append(action)
    faults = {}
    for fault in (case.get("faults", []) + sweep_faults(case.get("fault_sweeps", []))
                  + random_faults(case.get("random_faults"), ticks, rng)):
        ticks_of = fault.get("ticks", [fault.get("tick")])
        if isinstance(ticks_of, dict):
            ticks_of = range(int(ticks_of["from"]), int(ticks_of["to"]), int(ticks_of.get("step", 1)))
        for tick in ticks_of:
            faults.setdefault(int(tick), []).append(fault)

    for tick in range(ticks):
        start = first_tick + XING * tick
        position = (orbit_start + tick) % orbit
        strobe, bc0 = True, position == 0
        for action in actions.get(tick, []):
            kind = action["do"]
            at = start + int(action.get("offset", 0))
            if kind == "strobe":
                script.strobes[at] = int(action.get("bc0", 0))
            elif kind == "drop_strobe":
                strobe = False
            elif kind == "force_bc0":
                bc0 = True
            elif kind == "orbit_length":
                transfers.append(Transfer(True, REG_ORBIT_LENGTH, int(action["value"]), earliest=at,
                                          exact=action.get("exact", False), label="orbit length"))
            elif kind == "source_delay":
                source_delay = int(action["value"])
            elif kind == "source_menu":
                source_menu = int(action["value"])
            elif kind == "write":
                transfers.append(Transfer(True, number(action["addr"]), number(action.get("data", 0)),
                                          number(action.get("strb", 0xF)), at, action.get("exact", False), "write"))
            elif kind == "read":
                transfers.append(Transfer(False, number(action["addr"]), earliest=at, exact=action.get("exact", False),
                                          label="read"))
            elif kind == "frame_delay":
                transfers.append(Transfer(True, REG_FRAME_DELAY, int(action["value"]), earliest=at,
                                          exact=action.get("exact", False), label="frame delay"))
            elif kind == "load":
                name = action["menu"]
                previous = menus[action["from"]] if "from" in action else None
                for addr, value in menus[name].register_writes(previous):
                    transfers.append(Transfer(True, addr, value, earliest=at, label=f"menu:{name}"))
                if action.get("arm", True):
                    transfers.append(Transfer(True, REG_CTRL, CTRL_MENU_ARM, earliest=at, label="arm"))
            elif kind == "arm":
                transfers.append(Transfer(True, REG_CTRL, CTRL_MENU_ARM, earliest=at, exact=action.get("exact", False),
                                          label="arm"))
            elif kind == "clear":
                transfers.append(Transfer(True, REG_CTRL, CTRL_COUNTER_CLEAR, earliest=at,
                                          exact=action.get("exact", False), label="clear"))
            elif kind == "resync":
                transfers.append(Transfer(True, REG_CTRL, CTRL_RESYNC, earliest=at,
                                          exact=action.get("exact", False), label="resync"))
            elif kind == "reset":
                length = int(action.get("cycles", 4))
                script.resets.append((at, length))
                after = at + length
                if "held" in action:
                    entry = action["held"]
                    transfers.append(Transfer(entry.get("write", False), number(entry["addr"]),
                                              number(entry.get("data", 0)), 0xF if entry.get("write", False) else 0,
                                              at + int(entry.get("offset", 0)), True, "held through reset", held=True))
                for entry in action.get("after", []):
                    transfers.append(Transfer(entry.get("write", False), number(entry["addr"]),
                                              number(entry.get("data", 0)), number(entry.get("strb", 0xF)),
                                              after + int(entry.get("offset", 0)), bool(entry.get("exact", True)),
                                              "after reset"))
            elif kind == "counters":
                transfers += counter_reads(at)
            else:
                raise GlobalCaseError(f"unknown action {kind}")

        # Source crossing: strobe, bc0 and the six frames
        if strobe:
            script.strobes[start] = int(bc0)
        contents = builder(rng, tick, traffic)
        for instance in range(INPUTS):
            fault = {}
            locked, bcid, menu_id, inst = 1, position, source_menu, instance
            for entry in faults.get(tick, []):
                if int(entry.get("input", instance)) != instance:
                    continue
                kind = entry["kind"]
                if kind == "bcid":
                    bcid = (position + int(entry.get("delta", 1))) % 4096
                elif kind == "instance":
                    inst = (instance + int(entry.get("delta", 1))) % 8
                elif kind == "menu":
                    menu_id = (source_menu + int(entry.get("delta", 1))) % 65536
                elif kind == "unlocked":
                    locked = 0
                else:
                    fault = entry
            beats = instance_frame(contents[instance], bcid, inst, menu_id, tick, locked)
            shift = 0
            for entry in faults.get(tick, []):
                if int(entry.get("input", instance)) != instance:
                    continue
                if entry["kind"] == "shift":
                    shift = int(entry["delta"])
                elif entry["kind"] == "junk":
                    beats = add_junk(beats, rng)
                elif entry["kind"] == "disorder":
                    kinds = tuple(entry.get("lists", LIST_SIZES))
                    beats = instance_frame(contents[instance], bcid, inst, menu_id, tick, locked, kinds)
                    at = start + source_delay + int(skew[instance])
                    script.disordered[at] = script.disordered.get(at, set()) | set(kinds)
            script.place_frame(instance, start + source_delay + int(skew[instance]) + shift, beats, fault)

    # Fill the idle cycles of the traffic with data, and start bits now and then, under valid low
    if case.get("idle_junk"):
        last_source = first_tick + XING * ticks + FRAME_DELAY_MAX + BEATS
        for stream in script.streams:
            for cycle in range(first_tick, last_source):
                if cycle not in stream:
                    stream[cycle] = (0, int(rng.random() < 0.25), int(rng.integers(0, 1 << 62)) << 64
                                     | int(rng.integers(0, 1 << 62)))

    # Drain, then read every counter
    last = first_tick + XING * ticks + FRAME_DELAY_MAX + GL_LATENCY + 2 * BEATS
    final = counter_reads(last)
    transfers += final
    script.schedule(transfers)
    script.end = max(item.setup for item in transfers) + 4 * XING
    return script, first_tick


def sweep_faults(sweeps):
    """One fault a crossing: each kind on each input, and the cuts at each beat 1 to 9."""
    faults = []
    for sweep in sweeps:
        tick = int(sweep["first_tick"])
        step = int(sweep.get("step", 1))
        beats = sweep.get("beats", list(range(1, BEATS)))
        for kind in sweep["kinds"]:
            for instance in sweep.get("inputs", range(INPUTS)):
                for beat in (beats if kind.startswith("cut") else [0]):
                    fault = {"tick": tick, "input": instance, "kind": kind, "beat": beat}
                    fault.update(sweep.get("extra", {}))
                    faults.append(fault)
                    tick += step
    return faults


def random_actions(rule, rng):
    """Actions at random ticks: FRAME_DELAY with the sources following, menu loads, clears, reads, resyncs and
    source menu changes."""
    if not rule:
        return []
    actions = []
    delay = int(rule.get("frame_delay", FRAME_DELAY_RESET))
    menus = rule.get("menus", [])
    loaded = rule.get("first_menu")
    source_menus = rule.get("source_menus", [])
    counters = [REG_REQUEST_COUNT, REG_FRAMES_SKIPPED, REG_STROBE_ERRORS, REG_BC0_ERRORS, REG_ACTIVE_MENU_ID]
    counters += [REG_INPUT_MISSED + 4 * index for index in range(INPUTS)]
    counters += [REG_COND_PASSED + 4 * index for index in range(CONDS)]
    counters += [REG_COND_ACCEPTED + 4 * index for index in range(CONDS)]
    for tick in range(int(rule["from"]), int(rule["to"]), int(rule["every"])):
        kind = rule["kinds"][int(rng.integers(0, len(rule["kinds"])))]
        offset = int(rng.integers(0, XING))
        if kind == "frame_delay":
            delay = int(rng.integers(FRAME_DELAY_MIN, FRAME_DELAY_MAX + 1))
            actions.append({"tick": tick, "do": "frame_delay", "value": delay, "offset": offset})
            actions.append({"tick": tick + 1, "do": "source_delay", "value": delay})
        elif kind == "load" and len(menus) > 1:
            name = menus[(menus.index(loaded) + 1) % len(menus)] if loaded in menus else menus[0]
            actions.append({"tick": tick, "do": "load", "menu": name, "from": loaded, "offset": offset})
            loaded = name
        elif kind == "read":
            for _ in range(int(rng.integers(1, 4))):
                addr = counters[int(rng.integers(0, len(counters)))]
                actions.append({"tick": tick, "do": "read", "addr": addr, "offset": offset})
        elif kind == "source_menu" and source_menus:
            value = source_menus[int(rng.integers(0, len(source_menus)))]
            actions.append({"tick": tick, "do": "source_menu", "value": value})
        elif kind in ("clear", "resync"):
            actions.append({"tick": tick, "do": kind, "offset": offset})
    return actions


def random_faults(rule, ticks, rng):
    """A fault of a random kind on a random input, in a share of the ticks."""
    if not rule:
        return []
    faults = []
    kinds = rule["kinds"]
    for tick in range(int(rule.get("from", 0)), ticks):
        while rng.random() < float(rule["rate"]):
            kind = kinds[int(rng.integers(0, len(kinds)))]
            fault = {"tick": tick, "input": int(rng.integers(0, INPUTS)), "kind": kind,
                     "beat": int(rng.integers(1, BEATS)), "delta": int(rng.integers(1, 4)) * int(rng.choice([-1, 1]))}
            if kind == "cut_valid":
                fault["resume"] = bool(rng.integers(0, 2))
            faults.append(fault)
    return faults


def counter_reads(at):
    addresses = [REG_IDENT, REG_STATUS, REG_ACTIVE_MENU_ID, REG_FRAME_DELAY, REG_REQUEST_COUNT, REG_FRAMES_SKIPPED,
                 REG_STROBE_ERRORS, REG_BC0_ERRORS]
    addresses += [REG_INPUT_MISSED + 4 * index for index in range(INPUTS)]
    addresses += [REG_COND_PASSED + 4 * index for index in range(CONDS)]
    addresses += [REG_COND_ACCEPTED + 4 * index for index in range(CONDS)]
    return [Transfer(False, addr, earliest=at, label="counters") for addr in addresses]


# Files

UNDEFINED_FIELDS = {"jet": [(128, 408), (1189, 39)], "eg": [(536, 232)], "tau": [(768, 128)],
                    "lrj": [(896, 136)]}


def compare_mask(kinds):
    """Beats of the compare mask of a frame whose used inputs break the list order of the given kinds. The
    lists of those kinds are undefined, and MHT with the jet list."""
    mask = (1 << (BEATS * 128)) - 1
    for kind in kinds:
        for lsb, width in UNDEFINED_FIELDS[kind]:
            mask &= ~(((1 << width) - 1) << lsb)
    return [(mask >> (128 * beat)) & BEAT_MASK for beat in range(BEATS)]


def write_files(folder, script, cycle_model):
    os.makedirs(folder, exist_ok=True)
    beats = Beats()
    lines = [f"P end {script.end}"]
    for first, length in script.resets:
        lines.append(f"Z {first} {length}")
    for cycle in sorted(script.strobes):
        lines.append(f"S {cycle} {script.strobes[cycle]}")
    for item in script.transfers:
        if item.held:
            data = item.data if item.write else item.read_value
            lines.append(f"H {item.setup} {int(item.write)} {item.addr:04x} {data:08x} {item.strb:x} {item.error} "
                         f"{item.release - item.setup}")
        elif item.write:
            lines.append(f"W {item.setup} {item.addr:04x} {item.data:08x} {item.strb:x} {item.error}")
        else:
            lines.append(f"R {item.setup} {item.addr:04x} {item.read_value:08x} ffffffff {item.error}")
    cycles = sorted(set().union(*[stream.keys() for stream in script.streams]))
    body = []
    for cycle in cycles:
        valid = sof = 0
        ids = []
        for index, stream in enumerate(script.streams):
            v, s, data = stream.get(cycle, (0, 0, 0))
            valid |= v << index
            sof |= s << index
            ids.append(str(beats.id(data)))
        body.append(f"I {cycle} {valid:02x} {sof:02x} {' '.join(ids)}")
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        handle.write("# Global stage stimulus, written by dv/model/gen_global.py\n")
        handle.write("\n".join(lines) + "\n")
        for index, value in enumerate(beats.values):
            handle.write(f"B {index} {value:032x}\n")
        handle.write("\n".join(body) + "\n")

    out = Beats()
    frame_lines = []
    for frame in cycle_model.frames:
        ids = " ".join(str(out.id(value)) for value in frame["beats"])
        frame_lines.append(f"F {frame['cycle']} {frame['frame_start']} {frame['crossing']} {frame['bcid']} "
                           f"{frame['request']} "
                           f"{frame['length']} {ids}")
        if frame["undefined"]:
            masks = " ".join(str(out.id(value)) for value in compare_mask(sorted(frame["undefined"])))
            frame_lines.append(f"K {frame['cycle']} {masks}")
    with open(os.path.join(folder, "expect.txt"), "w") as handle:
        handle.write("# Global frames expected by the model, written by dv/model/gen_global.py\n")
        for index, value in enumerate(out.values):
            handle.write(f"B {index} {value:032x}\n")
        for cycle in cycle_model.dont_care:
            handle.write(f"X {cycle}\n")
        handle.write("\n".join(frame_lines) + "\n")


def load_edges(case, name, script, cycle_model):
    """Print where crossings are taken and shadow writes set up around the last beat L of each switch frame,
    and refuse a case that asks for ``load_edges`` offsets that none of its switches reaches."""
    rule = case.get("load_edges")
    if rule is None:
        return
    reach = int(rule.get("reach", 3))
    takings, first_writes = set(), set()
    sent = {frame["crossing"]: frame["frame_start"] for frame in cycle_model.frames}
    for index, switch in enumerate(cycle_model.switches):
        last = switch["last"]
        near = [(crossing, taken - last) for crossing, taken in sorted(sent.items())
                if crossing > switch["crossing"] and -reach <= taken - last <= reach]
        takings.update(offset for _, offset in near)
        served = [item for item in script.transfers if item.write and item.error == 0 and item.setup >= last
                  and (MENU_FIRST <= item.addr <= MENU_LAST or item.addr == REG_CTRL)]
        writes, arm = [], None
        for item in served:
            if item.addr == REG_CTRL:
                arm = item.setup - last
                break
            writes.append((item.setup - last, item.addr))
        if writes:
            first_writes.add(writes[0][0])
        after = [f"{crossing} taken at L{offset:+d}" for crossing, offset in near] or ["none taken"]
        listed = ", ".join(f"L+{offset} ({addr:04x})" for offset, addr in writes) or "none"
        line = (f"gen_global: {name}: switch {index + 1} from crossing {switch['crossing']} (taken in cycle "
                f"{switch['taken']}), L = {last}: {', '.join(after)}; shadow writes at {listed}")
        if arm is not None:
            line += f"; arm at L+{arm}"
        following = cycle_model.switches[index + 1] if index + 1 < len(cycle_model.switches) else None
        if following is not None and arm is not None:
            line += f"; next switch starts at L+{following['start'] - last}, taken at L+{following['taken'] - last}"
        print(line)
    missing = sorted(set(rule.get("takings", [])) - takings)
    if missing:
        raise GlobalCaseError(f"no crossing is taken at L{missing[0]:+d} of any switch")
    missing = sorted(set(rule.get("writes", [])) - first_writes)
    if missing:
        raise GlobalCaseError(f"no switch has its first shadow write set up at L+{missing[0]}")


def generate(case, folder, name="case"):
    from model import global_stage  # noqa: PLC0415

    rng = np.random.default_rng(int(case.get("seed", 1)))
    descriptions = expand_menus(case)
    pairs = case.get("traffic", {}).get("pairs")
    menus = {key: build_menu(global_stage, value, pairs) for key, value in descriptions.items()}
    reset_menu = build_reset_menu(global_stage)
    script, first_tick = build_script(case, menus, rng)
    cycle_model = GlobalCycleModel(global_stage, script, reset_menu)
    cycle_model.run()
    write_files(folder, script, cycle_model)

    frames = cycle_model.frames
    requests = sum(frame["request"] for frame in frames)
    absent = sum(bin((frame["beats"][0] >> GL_ABSENT_LSB) & 0x3F).count("1") for frame in frames)
    cut = sum(bin((frame["beats"][0] >> GL_CUT_LSB) & 0x3F).count("1") for frame in frames)
    refused = sum(1 for item in script.transfers if item.error)
    checks = case.get("expect", {})
    summary = {"frames": len(frames), "requests": requests, "skipped": cycle_model.skipped_total,
               "absent": absent, "cut": cut, "refused": refused, "switches": sum(f["first_of_menu"] for f in frames)}
    print(f"gen_global: {name}: {script.end + 1} cycles, {cycle_model.crossings_total} crossings started, "
          f"{len(frames)} frames ({requests} with a request), {cycle_model.skipped_total} skipped, "
          f"{absent} absent and {cut} cut inputs, {len(script.transfers)} APB transfers ({refused} refused), "
          f"{summary['switches']} menu switches, latency {sorted(cycle_model.latencies)}")

    # Passing crossings of each condition, and the conditions that must both pass and fail
    passed = [sum((frame["beats"][0] >> (64 + index)) & 1 for frame in frames) for index in range(CONDS)]
    print(f"gen_global: {name}: frames passing each condition: {' '.join(str(count) for count in passed)}")
    for index in case.get("mixed", []):
        if not 0 < passed[index] < len(frames):
            raise GlobalCaseError(f"condition {index} passes in {passed[index]} of {len(frames)} frames, "
                                  "so the case does not test its edge")

    load_edges(case, name, script, cycle_model)

    # Refuse a case that no longer reaches what it was written for
    for key, minimum in checks.items():
        if summary.get(key, 0) < minimum:
            raise GlobalCaseError(f"case reaches {summary.get(key, 0)} {key}, fewer than its {minimum}")
    return summary

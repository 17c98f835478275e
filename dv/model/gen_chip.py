# Global vectors of the chip cases

import math
import os

from . import spec, system

GLOBAL_KEYS = ("menus", "menu", "arm_at", "actions", "frame_delay", "writes_per_crossing", "final_reads")
MENU_KEYS = ("extends", "menu_id", "inst_menu_id", "mht_jet_thr", "eta_pitch", "cosh", "sinh", "conditions")
CONDITION_KEYS = ("enable", "kind", "count", "iso", "hoe", "score", "eta_low", "eta_high", "min_deta", "thr",
                  "mass", "prescale")
KINDS = {"jet": 0, "eg": 1, "tau": 2, "lrj": 3, "et": 4, "ht": 5, "met": 6, "mht": 7, "anomaly": 8, "mass": 9}

# Registers of the global stage
REG_CTRL = 0x0008
REG_ORBIT_LENGTH = 0x0014
REG_FRAME_DELAY = 0x0018
REG_ACTIVE_MENU_ID = 0x0030
REG_REQUEST_COUNT = 0x0040
REG_FRAMES_SKIPPED = 0x0044
REG_INPUT_MISSED = 0x0080
REG_COND_PASSED = 0x0100
REG_COND_ACCEPTED = 0x0180
COSH_RESET = 0x1000
CTRL_RESYNC = 1 << 0
FRAME_DELAY_MIN = 10
FRAME_DELAY_MAX = 159
GL_LATENCY = 40
GL_INPUTS = 6
GL_CONDS = 32
ROWS = 32

# Frame header fields
BIT_FIRST = 13
BIT_REQUEST = 14
ABSENT_LSB = 32
CUT_LSB = 40
PASSED_LSB = 64
ACCEPTED_LSB = 96


class Unplayable(system.CaseError):
    pass


def note(name, text):
    print(f"gen_chip: {name}: {text}", flush=True)


def model_api():
    # Import late, so that a ring case without a global part needs no global model
    from . import global_stage
    return global_stage


def eta_tables(pitch):
    """cosh and sinh of each row's eta centre, rows symmetric about eta 0, 12 fraction bits."""
    centres = [(row - (ROWS - 1) / 2) * pitch for row in range(ROWS)]
    cosh = [int(round(math.cosh(eta) * 4096)) for eta in centres]
    sinh = [int(round(math.sinh(eta) * 4096)) for eta in centres]
    return cosh, sinh


def condition(api, fields):
    unknown = set(fields) - set(CONDITION_KEYS)
    if unknown:
        raise ValueError(f"unknown condition keys {sorted(unknown)}")
    values = {key: 0 for key in CONDITION_KEYS}
    values["enable"] = 1
    values["eta_high"] = ROWS - 1
    values.update(fields)
    if isinstance(values["kind"], str):
        values["kind"] = KINDS[values["kind"]]
    return api.Condition(**values)


def disabled(api):
    return api.Condition()


def build_menus(api, described):
    menus, raw = {}, {}
    for name, fields in described.items():
        unknown = set(fields) - set(MENU_KEYS)
        if unknown:
            raise ValueError(f"global menu {name}: unknown keys {sorted(unknown)}")
        merged = dict(raw[fields["extends"]]) if "extends" in fields else {}
        merged.update({key: value for key, value in fields.items() if key != "extends"})
        if "conditions" in fields and "extends" in fields:
            conditions = dict(raw[fields["extends"]].get("conditions", {}))
            conditions.update(fields["conditions"])
            merged["conditions"] = conditions
        raw[name] = merged
        cosh, sinh = [COSH_RESET] * ROWS, [0] * ROWS
        if "eta_pitch" in merged:
            cosh, sinh = eta_tables(merged["eta_pitch"])
        cosh = merged.get("cosh", cosh)
        sinh = merged.get("sinh", sinh)
        conds = [disabled(api) for _ in range(GL_CONDS)]
        for index, cond in merged.get("conditions", {}).items():
            conds[int(index)] = condition(api, cond)
        menus[name] = api.GlobalMenu(menu_id=merged.get("menu_id", 0), inst_menu_id=merged.get("inst_menu_id", 0),
                                     mht_jet_thr=merged.get("mht_jet_thr", 0), cosh=list(cosh), sinh=list(sinh),
                                     conds=conds)
    return menus


def crossing_starts(commands, frame_delay):
    """Start cycle and bc0 of every crossing whose input frames are due before the end of the script, in the
    model's cycles. The phase runs on after the last strobe, so crossings without a strobe follow it."""
    result, last, tail = [], None, 0
    for cmd in commands:
        if cmd.kind == "S":
            raise Unplayable("a strobe step is not played in a chip case")
        if cmd.kind == "X":
            start = 0 if last is None else last + spec.XING_CYCLES
            result.append((start, bool(cmd.args[2])))
            last, tail = start, 0
        elif cmd.kind == "D" and last is not None:
            tail += cmd.args[0]
    end = last + spec.XING_CYCLES + tail
    strobes = len(result)
    start = last + spec.XING_CYCLES
    while start + frame_delay < end:
        result.append((start, False))
        start += spec.XING_CYCLES
    return result, strobes


def crossing_ids(marks, orbit):
    """Crossing ID and lock of the global stage's crossings, by the crossing timing rules."""
    bcid, locked, ids = 0, False, []
    for index, (_, bc0) in enumerate(marks):
        if index > 0:
            bcid = (bcid + 1) % orbit
        if bc0 and not locked:
            locked, bcid = True, 0
        ids.append((bcid, locked))
    return ids


def frames_by_cycle(prediction):
    """Beat lists of an instance's sent frames by the cycle of beat 0. A frame that a reset stops
    lists the beats up to the one due in the reset's first cycle."""
    frames = {}
    for crossing in prediction.crossings:
        if crossing.frame_time is None:
            continue
        if crossing.lost and crossing.reset_beat is None:
            continue
        if crossing.dont_care:
            frames[crossing.frame_time] = "undefined"
        elif crossing.lost:
            frames[crossing.frame_time] = list(crossing.beats[:crossing.reset_beat + 1])
        else:
            frames[crossing.frame_time] = list(crossing.beats)
    return frames


class Schedule:
    """APB transfers of the global stage, by the crossing in which they are posted."""

    def __init__(self, api, per_crossing):
        self.per_crossing = per_crossing
        self.setup = []
        self.by_crossing = {}
        self.shadow = api.GlobalMenu()
        self.arms = []

    def count(self, index):
        return sum(1 for line in self.by_crossing.get(index, []) if line[0] in ("W", "K"))

    def post(self, index, line):
        self.by_crossing.setdefault(index, []).append(line)

    def load(self, index, menu):
        """Post the writes that change the shadow menu, a few per crossing; return the crossing after them."""
        for address, value in menu.register_writes(self.shadow):
            while self.count(index) >= self.per_crossing:
                index += 1
            self.post(index, ("W", address, value & 0xFFFFFFFF))
        self.shadow = menu
        return index + 1

    def arm(self, index):
        if self.count(index) != 0:
            raise Unplayable(f"the global arm at crossing {index} shares its crossing with other writes")
        self.post(index, ("K",))
        self.arms.append(index)


def plan(case, sets, name):
    """Return the global script, the expected global frames and the figures of the run."""
    api = model_api()
    described = case["global"]
    unknown = set(described) - set(GLOBAL_KEYS)
    if unknown:
        raise ValueError(f"unknown global keys {sorted(unknown)}")
    menus = build_menus(api, described.get("menus", {}))
    aligns = {builder.align_delay for _, _, builder in sets}
    if len(aligns) != 1:
        raise Unplayable("the instances of a chip case must share one ALIGN_DELAY")
    frame_delay = described.get("frame_delay", aligns.pop() + spec.FRAME_OFFSET)
    if not FRAME_DELAY_MIN <= frame_delay <= FRAME_DELAY_MAX:
        raise Unplayable(f"FRAME_DELAY {frame_delay} is out of range")
    orbit = case.get("orbit_length", spec.ORBIT_LENGTH_RESET)
    actions = list(described.get("actions", []))
    delay_writes = {action["at"]: action["frame_delay"] for action in actions if "frame_delay" in action}
    for value in delay_writes.values():
        if not FRAME_DELAY_MIN <= value <= FRAME_DELAY_MAX:
            raise Unplayable(f"FRAME_DELAY {value} is out of range")
    last_delay = delay_writes[max(delay_writes)] if delay_writes else frame_delay

    # Strobes shared by the ring
    marks = [crossing_starts(commands, last_delay) for commands, _, _ in sets]
    if any(other != marks[0] for other in marks):
        raise Unplayable("the instances do not share their strobes")
    marks, strobe_count = marks[0]
    ids = crossing_ids(marks, orbit)
    frames = [frames_by_cycle(prediction) for _, prediction, _ in sets]

    # Global transfers: setup before traffic, then menus and arms under traffic
    schedule = Schedule(api, described.get("writes_per_crossing", 4))
    schedule.setup = [("W", REG_ORBIT_LENGTH, orbit), ("W", REG_FRAME_DELAY, frame_delay)]
    switches = {}
    loaded = None
    first = described.get("menu")
    if first is not None:
        actions.insert(0, {"at": 0, "menu": first, "arm_at": described.get("arm_at")})

    # A shadow write or an arm is refused until the first frame of the last switch is out
    busy_crossings = (frame_delay + GL_LATENCY + spec.FRAME_BEATS) // spec.XING_CYCLES + 2
    last_switch = None
    for action in actions:
        index = action["at"]
        if "frame_delay" in action:
            if schedule.count(index) != 0:
                raise Unplayable(f"the FRAME_DELAY write at crossing {index} shares its crossing with other writes")
            schedule.post(index, ("W", REG_FRAME_DELAY, action["frame_delay"]))
            continue
        if last_switch is not None and index < last_switch + busy_crossings:
            raise Unplayable(f"the global action at crossing {index} meets the switch at crossing {last_switch}")
        if "menu" in action:
            loaded = menus[action["menu"]]
            after = schedule.load(index, loaded)
            arm_at = action.get("arm_at") or after
            if arm_at < after:
                raise Unplayable(f"global menu {action['menu']} is still being written at crossing {arm_at}")
            index = arm_at
        elif not action.get("arm") or loaded is None:
            raise ValueError(f"global action {action} arms no loaded menu")
        schedule.arm(index)
        switch = next((n for n in range(index + 1, len(marks)) if ids[n] == (0, True)), None)
        if switch is None:
            raise Unplayable(f"the global arm at crossing {index} meets no crossing ID 0 before the end")
        if switch in switches:
            raise Unplayable(f"two global arms meet crossing {switch}")
        switches[switch] = loaded
        last_switch = switch
        note(name, f"global arm at crossing {index}, first crossing of the new menu {switch}")

    # Stop the phase in the last crossing of the case, so that no later frame adds to the counters read at the end
    last = len(marks) - 1
    if schedule.count(last) != 0:
        raise Unplayable(f"the resync at crossing {last} shares its crossing with other writes")
    schedule.post(last, ("W", REG_CTRL, CTRL_RESYNC))

    # Play the global stage on the instance frames of each crossing
    stage = api.GlobalStage()
    expected = []
    missed = [0] * GL_INPUTS
    passed = [0] * GL_CONDS
    accepted = [0] * GL_CONDS
    requests = 0
    skipped = 0
    delay = frame_delay
    last_sent = None
    for index, (start, _) in enumerate(marks):
        if index in switches:
            stage.switch(switches[index])

        # A FRAME_DELAY write applies from the next crossing, which is skipped when its frames would overlap
        if index - 1 in delay_writes:
            delay = delay_writes[index - 1]
        beat_zero = start + delay
        if api.skip_rule(beat_zero, last_sent):
            skipped += 1
            note(name, f"crossing {index} is skipped")
            continue
        last_sent = beat_zero
        inputs = []
        for instance in range(GL_INPUTS):
            frame = frames[instance].get(beat_zero)
            if frame == "undefined":
                raise Unplayable(f"instance {instance} sends a frame of undefined content at crossing {index}")
            inputs.append(frame)
        bcid, locked = ids[index]
        result = stage.crossing(inputs, bcid, locked)
        beats = [int(beat) for beat in result.beats]
        request = int(bool(result.request))
        if (beats[0] >> BIT_REQUEST) & 1 != request:
            raise Unplayable(f"the model's request and frame bit 14 differ at crossing {index}")
        expected.append((index, bcid, request, delay, beats))
        requests += request
        for instance in range(GL_INPUTS):
            missed[instance] += (beats[0] >> (ABSENT_LSB + instance)) & 1 | (beats[0] >> (CUT_LSB + instance)) & 1
        for cond in range(GL_CONDS):
            passed[cond] += (beats[0] >> (PASSED_LSB + cond)) & 1
            accepted[cond] += (beats[0] >> (ACCEPTED_LSB + cond)) & 1

    # Counters read once every frame is out, as the model counts them
    if (stage.request_count, stage.input_missed, stage.cond_passed, stage.cond_accepted) != \
            (requests, missed, passed, accepted):
        raise Unplayable("the model's counters differ from its frames")
    reads = [("R", REG_REQUEST_COUNT, stage.request_count), ("R", REG_FRAMES_SKIPPED, skipped)]
    reads += [("R", REG_INPUT_MISSED + 4 * k, stage.input_missed[k]) for k in range(GL_INPUTS)]
    last_menu = next((beats[0] >> 16 & 0xFFFF for *_, beats in reversed(expected)
                      if (beats[0] >> BIT_FIRST) & 1), 0)
    reads.append(("R", REG_ACTIVE_MENU_ID, last_menu))
    if described.get("final_reads", True):
        for cond in range(GL_CONDS):
            if passed[cond] or any(menu.conds[cond].enable for menu in menus.values()):
                reads += [("R", REG_COND_PASSED + 4 * cond, stage.cond_passed[cond]),
                          ("R", REG_COND_ACCEPTED + 4 * cond, stage.cond_accepted[cond])]
    figures = {"frames": len(expected), "crossings": len(marks), "strobes": strobe_count, "skipped": skipped, "requests": requests, "missed": missed, "passed": passed,
               "accepted": accepted}
    return schedule, reads, expected, frame_delay, figures


def write(case, sets, out, name):
    schedule, reads, expected, frame_delay, figures = plan(case, sets, name)
    folder = os.path.join(out, "global")
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        handle.write(f"P frame_delay {frame_delay}\n")
        handle.write(f"P strobes {figures['strobes']}\n")
        handle.write(f"P crossings {figures['crossings']}\n")
        for _, address, value in schedule.setup:
            handle.write(f"W {address:04x} {value:08x} f 0\n")
        for index in sorted(schedule.by_crossing):
            handle.write(f"C {index}\n")
            for line in schedule.by_crossing[index]:
                if line[0] == "K":
                    handle.write("K\n")
                else:
                    handle.write(f"W {line[1]:04x} {line[2]:08x} f 0\n")
        handle.write("E\n")
        for _, address, value in reads:
            handle.write(f"R {address:04x} {value:08x} ffffffff 0\n")
    with open(os.path.join(folder, "expect.txt"), "w") as handle:
        for index, bcid, request, delay, beats in expected:
            handle.write(f"G {index} {bcid:03x} {request} {delay} " + " ".join(f"{beat:032x}" for beat in beats)
                         + "\n")
    absent = sum(1 for *_, beats in expected if (beats[0] >> ABSENT_LSB) & 0x3F)
    note(name, f"{figures['frames']} global frames, {figures['skipped']} crossings skipped, "
               f"{figures['requests']} requests, "
               f"{absent} with an absent input, inputs missed {figures['missed']}, "
               f"FRAME_DELAY {frame_delay}, {figures['strobes']} strobes")
    kinds_passed = sum(1 for count in figures["passed"] if count)
    note(name, f"{kinds_passed} conditions pass at least once, "
               f"{sum(1 for count in figures['accepted'] if count)} are accepted at least once")

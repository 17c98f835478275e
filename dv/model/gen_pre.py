# Cycle-level vectors of the tower preprocessor

import os

import numpy as np

from model import pre_pulses, preproc as pre
from model.pre_cycle import POWER_ON_RESET, PreCaseError, PreCycleModel, Script, Transfer

ORBIT_LENGTH_DEFAULT = 64
SETUP_GAP = 20
TAIL = 60


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


# Settings sets of a case

def random_fields(rule, rng):
    """Per-channel settings drawn around the standard ones, with a share of channels far from them."""
    coef = np.array(pre.STANDARD_COEF) + rng.integers(-int(rule.get("coef", 0)), int(rule.get("coef", 0)) + 1,
                                                      size=(pre.CHANNELS, pre.TAPS))
    wild = rng.random(pre.CHANNELS) < float(rule.get("wild", 0.0))
    coef[wild] = rng.integers(-32, 32, size=(int(wild.sum()), pre.TAPS))
    coef = np.clip(coef, -32, 31)
    pedestal_spread = int(rule.get("pedestal", 0))
    pedestal = pre.STANDARD_PEDESTAL * coef.sum(axis=1) + rng.integers(-pedestal_spread, pedestal_spread + 1,
                                                                       size=pre.CHANNELS)
    pedestal[wild] = rng.integers(-(1 << 18), 1 << 18, size=int(wild.sum()))
    gain_low, gain_high = rule.get("gain", [pre.standard_gain(), pre.standard_gain()])
    gain = rng.integers(int(gain_low), int(gain_high) + 1, size=pre.CHANNELS)
    cut_low, cut_high = rule.get("noise_cut", [0, 15])
    noise_cut = rng.integers(int(cut_low), int(cut_high) + 1, size=pre.CHANNELS)
    mask = rng.random(pre.CHANNELS) < float(rule.get("mask", 0.0))
    fields = {"coef": {channel: [int(tap) for tap in taps] for channel, taps in enumerate(coef)},
              "pedestal": [int(value) for value in np.clip(pedestal, -(1 << 18), (1 << 18) - 1)],
              "gain": [int(value) for value in gain], "noise_cut": [int(value) for value in noise_cut],
              "mask": [int(value) for value in mask]}
    for key in ("sat_high", "timing_limit", "timing_min_et"):
        if key in rule:
            fields[key] = int(rng.integers(int(rule[key][0]), int(rule[key][1]) + 1))
    return fields


def build_settings(case):
    descriptions = case.get("settings", {})
    built = {}
    seed = int(case.get("seed", 1))

    def resolve(name, depth=0):
        if name in built:
            return built[name]
        if depth > 8 or name not in descriptions:
            raise PreCaseError(f"unknown settings {name}")
        fields = dict(descriptions[name])
        rule = fields.pop("random", None)
        if rule is not None:
            draw = np.random.default_rng([seed, list(descriptions).index(name)])
            fields = random_fields(rule, draw) | fields
        base = fields.pop("extends", None)
        standard = fields.pop("standard", True)
        if base is not None:
            settings = resolve(base, depth + 1).copy(name)
            pre.apply_fields(settings, fields)
        elif standard:
            settings = pre.standard_settings(name, **fields)
        else:
            settings = pre.Settings()
            settings.name = name
            pre.apply_fields(settings, fields)
        settings.reset_copy = False
        built[name] = settings
        return settings

    for key in descriptions:
        resolve(key)
    return built


# Source of strobes and ADC frames

class Source:
    def __init__(self, case, start):
        self.crossings = int(case["crossings"])
        self.orbit_length = int(case.get("orbit_length", ORBIT_LENGTH_DEFAULT))
        self.orbit_start = int(case.get("orbit_start", 0))
        self.delay = int(case.get("source_delay", case.get("adc_delay", 0)))
        self.start = start
        self.steps = {}
        self.delays = {}
        for action in case.get("actions", []):
            if action.get("do") == "step":
                self.steps[int(action["at"])] = self.steps.get(int(action["at"]), 0) + int(action["cycles"])
            if action.get("do") == "source_delay":
                self.delays[int(action["at"])] = int(action["delay"])

    def strobe(self, crossing):
        shift = sum(cycles for at, cycles in self.steps.items() if at <= crossing)
        return self.start + pre.XING * crossing + shift

    def frame_delay(self, crossing):
        changes = [at for at in self.delays if at <= crossing]
        return self.delays[max(changes)] if changes else self.delay

    def bc0(self, crossing):
        return (crossing + self.orbit_start) % self.orbit_length == 0


def traffic_samples(case, rng, crossings):
    pulses = [pre_pulses.Pulse(int(item[0]), int(item[1]), float(item[2]), float(item[3]) if len(item) > 3 else 0.0)
              for item in case.get("pulses", [])]
    for rule in case.get("pulse_sweeps", []):
        channels = range(pre.CHANNELS) if rule.get("channels", "all") == "all" else rule["channels"]
        for order, channel in enumerate(channels):
            pulses.append(pre_pulses.Pulse(int(rule["first"]) + int(rule["every"]) * order, int(channel),
                                           float(rule["amplitude"]), float(rule.get("phase", 0.0))))
    for rule in case.get("random_pulses", []):
        channels = range(pre.CHANNELS) if rule.get("channels", "all") == "all" else rule["channels"]
        pulses += pre_pulses.random_pulses(rng, crossings, channels, float(rule["rate"]),
                                           tuple(rule["amplitude"]), tuple(rule.get("phase", (0.0, 0.0))),
                                           int(rule.get("spacing", 1)), int(rule.get("from", 0)),
                                           int(rule.get("to", crossings)))
    level = pre_pulses.analog(crossings, pulses, float(case.get("pedestal", pre.STANDARD_PEDESTAL)))
    noise = float(case.get("noise", 1.0))
    samples = pre_pulses.samples_from(level, rng if noise > 0 else None, noise)
    for crossing, channel, value in case.get("raw", []):
        samples[int(crossing), int(channel)] = int(value)
    for rule in case.get("raw_ranges", []):
        for crossing in range(int(rule["from"]), int(rule["to"])):
            for channel in (range(pre.CHANNELS) if rule.get("channels", "all") == "all" else rule["channels"]):
                samples[crossing, int(channel)] = int(rule["value"])
    return pulses, samples


FAULT_KINDS = ("missing", "cut", "valid_low", "beat_error", "error_invalid", "no_sof", "extra_sof")


def random_faults(case, rng):
    """Faults of the listed kinds on a share rate of the crossings, each at a random beat."""
    faults = []
    for rule in case.get("random_faults", []):
        kinds = rule.get("kinds", FAULT_KINDS)
        for crossing in range(int(rule["from"]), int(rule["to"])):
            if rng.random() < float(rule["rate"]):
                kind = kinds[int(rng.integers(len(kinds)))]
                low = 1 if kind == "extra_sof" else 0
                faults.append({"at": crossing, "kind": kind, "beat": int(rng.integers(low, pre.BEATS))})
    return faults


def place_frames(script, case, source, samples, rng):
    faults = {}
    for fault in case.get("faults", []) + random_faults(case, rng):
        crossings = fault["at"] if isinstance(fault["at"], list) else [fault["at"]]
        for crossing in crossings:
            faults.setdefault(int(crossing), []).append(fault)
    frame_source = {}
    for crossing in range(source.crossings):
        first = source.strobe(crossing) + source.frame_delay(crossing)
        frame_source[first] = crossing
        beats = []
        for beat in range(pre.BEATS):
            data = 0
            for lane in range(pre.LANES):
                data |= int(samples[crossing, pre.LANES * beat + lane]) << (pre.ADC_SAMPLE_W * lane)
            beats.append([1, int(beat == 0), 0, data])
        for fault in faults.get(crossing, []):
            kind, at = fault["kind"], int(fault.get("beat", 0))
            if kind == "missing":
                beats = []
            elif kind == "cut":
                for beat in range(at, pre.BEATS):
                    beats[beat][0] = 0
                    beats[beat][1] = 0
            elif kind == "valid_low":
                beats[at][0] = 0
            elif kind == "beat_error":
                beats[at][2] = 1
            elif kind == "error_invalid":
                beats[at][0] = 0
                beats[at][2] = 1
            elif kind == "no_sof":
                beats[0][1] = 0
            elif kind == "extra_sof":
                beats[at][1] = 1
            else:
                raise PreCaseError(f"unknown fault {kind}")
        for beat, (valid, sof, error, data) in enumerate(beats):
            cycle = first + beat
            if cycle in script.adc:
                raise PreCaseError(f"ADC frames overlap at cycle {cycle}")
            if not valid:
                # Drive junk under valid low, which the block must ignore
                data = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 18)) << 62)
            script.adc[cycle] = (valid, sof, error, data)
    script.frame_source = frame_source


# Transfers of the actions

def settings_writes(target, current, earliest, label):
    """Writes that bring the shadow from current to target, in address order."""
    transfers = []
    now, wanted = current.words(), target.words()
    for addr in sorted(wanted):
        if wanted[addr] != now[addr]:
            transfers.append(Transfer(True, addr, wanted[addr], 0xF, earliest, label))
    return transfers


def counter_reads(earliest, rates=True):
    addresses = sorted(pre.COUNTERS) + [pre.REG_STATUS]
    if rates:
        addresses += [pre.REG_RATE_BASE + 4 * channel for channel in range(pre.CHANNELS)]
    return [Transfer(False, addr, earliest=earliest, label="counters") for addr in addresses]


def register_map_transfers(earliest):
    """Reads of every register at its reset value, and accesses that must be refused."""
    reads = [pre.REG_IDENT, pre.REG_VERSION, pre.REG_CTRL, pre.REG_STATUS, pre.REG_ORBIT_LENGTH, pre.REG_ADC_DELAY,
             pre.REG_SPY_BCID] + sorted(pre.COUNTERS)
    reads += sorted(pre.SHADOW_ADDRESSES)
    reads += [pre.REG_RATE_BASE + 4 * channel for channel in range(pre.CHANNELS)]
    reads += [pre.REG_SPY_BASE, pre.REG_SPY_BASE + 4, pre.REG_SPY_BASE + 8, pre.REG_SPY_BASE + 16 * 127 + 8]
    transfers = [Transfer(False, addr, earliest=earliest, label="reset value") for addr in reads]
    refused_reads = [0x0010, 0x0020, 0x003C, 0x0058, 0x0810, 0x0FFC, 0x100C, 0x13FC, 0x1400, 0x2100,
                     0x400C, 0x47FC, 0x4800, 0x8000, 0xFFFC]
    transfers += [Transfer(False, addr, earliest=earliest, label="unmapped") for addr in refused_reads]
    refused_writes = [(pre.REG_IDENT, 0), (pre.REG_VERSION, 0), (pre.REG_STATUS, 0xFF),
                      (pre.REG_MISSING_FRAMES, 5), (pre.REG_RATE_BASE, 1), (pre.REG_SPY_BASE, 1),
                      (pre.REG_ORBIT_LENGTH, 15), (pre.REG_ORBIT_LENGTH, 0), (pre.REG_ADC_DELAY, 10),
                      (pre.REG_ADC_DELAY, 15), (0x0010, 1), (0x100C, 1), (0x8000, 1)]
    transfers += [Transfer(True, addr, data, 0xF, earliest, "refused") for addr, data in refused_writes]
    for addr in (pre.REG_SAT_HIGH, pre.REG_ORBIT_LENGTH, pre.REG_CTRL, 0x1008):
        transfers.append(Transfer(True, addr, 0x55, 0x7, earliest, "partial strobes"))
    transfers += [Transfer(False, addr, earliest=earliest, label="after refusals")
                  for addr in (pre.REG_ORBIT_LENGTH, pre.REG_ADC_DELAY, pre.REG_SAT_HIGH, 0x1008, pre.REG_STATUS)]

    # Each field at its largest value and back, with bits outside the fields set
    probes = [(pre.REG_ORBIT_LENGTH, 0xFFFFFFFF), (pre.REG_ADC_DELAY, 0xFFFFFFF9), (pre.REG_SPY_BCID, 0xFFFFFFFF),
              (pre.REG_SAT_HIGH, 0xFFFFFFFF), (pre.REG_TIMING_LIMIT, 0xFFFFFFFF), (pre.REG_TIMING_MIN_ET, 0xFFFFFFFF),
              (pre.REG_LINK_CFG, 0xFFFFFFFF), (0x1000, 0xFFFFFFFF), (0x1004, 0x0004_0000), (0x1004, 0xFFF3_FFFF),
              (0x13F8, 0xFFFFFFFF), (0x13F4, 0x0003_FFFF)]
    for addr, data in probes:
        transfers.append(Transfer(True, addr, data, 0xF, earliest, "field"))
        transfers.append(Transfer(False, addr, earliest=earliest, label="field"))
    restore = [(pre.REG_ORBIT_LENGTH, pre.ORBIT_LENGTH_RESET), (pre.REG_ADC_DELAY, 0)]
    transfers += [Transfer(True, addr, data, 0xF, earliest, "restore") for addr, data in restore]
    return transfers


def spy_reads(action, earliest):
    first, last = action.get("words", [0, pre.SPY_WORDS - 1])
    parts = action.get("parts", [0, 1, 2])
    return [Transfer(False, pre.REG_SPY_BASE + pre.REG_SPY_STRIDE * word + 4 * part, earliest=earliest, label="spy")
            for word in range(int(first), int(last) + 1) for part in parts]


def build_script(case, settings_sets, rng):
    script = Script()
    shadow = pre.Settings()
    setup = []
    orbit_length = int(case.get("orbit_length", ORBIT_LENGTH_DEFAULT))
    adc_delay = int(case.get("adc_delay", 0))
    if orbit_length != pre.ORBIT_LENGTH_RESET:
        setup.append(Transfer(True, pre.REG_ORBIT_LENGTH, orbit_length, 0xF, POWER_ON_RESET, "setup"))
    if adc_delay:
        setup.append(Transfer(True, pre.REG_ADC_DELAY, adc_delay, 0xF, POWER_ON_RESET, "setup"))
    setup += [Transfer(True, addr, data, 0xF, POWER_ON_RESET, "setup")
              for addr, data in case.get("setup_writes", [])]
    first = case.get("first_settings")
    if first is not None:
        setup += settings_writes(settings_sets[first], shadow, POWER_ON_RESET, "setup")
        shadow = settings_sets[first].copy()
        setup.append(Transfer(True, pre.REG_CTRL, pre.CTRL_SET_ARM, 0xF, POWER_ON_RESET, "setup arm"))
    setup_end = POWER_ON_RESET + 2 * len(setup)
    start = max(int(case.get("first_strobe", 0)), setup_end + SETUP_GAP)
    source = Source(case, start)
    pulses, samples = traffic_samples(case, rng, source.crossings)
    for crossing in range(source.crossings):
        script.strobes[source.strobe(crossing)] = int(source.bc0(crossing))
    place_frames(script, case, source, samples, rng)

    transfers = list(setup)
    placed = len(transfers)
    for action in sorted(case.get("actions", []), key=lambda item: (int(item["at"]), int(item.get("offset", 0)))):
        kind = action["do"]
        at = source.strobe(int(action["at"])) + int(action.get("offset", 0))
        label = f"{kind} at crossing {action['at']}"
        if kind == "write":
            transfers.append(Transfer(True, number(action["addr"]), number(action["data"]),
                                      number(action.get("strb", 0xF)), at, label))
        elif kind == "read":
            transfers.append(Transfer(False, number(action["addr"]), earliest=at, label=label))
        elif kind in ("load", "arm"):
            if kind == "load":
                target = settings_sets[action["settings"]]
                transfers += settings_writes(target, shadow, at, label)
                shadow = target.copy()
            if kind == "arm" or action.get("arm", True):
                transfers.append(Transfer(True, pre.REG_CTRL, pre.CTRL_SET_ARM, 0xF, at, label))
        elif kind == "change":
            # One field of the shadow, then the arm
            target = shadow.copy()
            pre.apply_fields(target, action["fields"])
            transfers += settings_writes(target, shadow, at, label)
            shadow = target
            transfers.append(Transfer(True, pre.REG_CTRL, pre.CTRL_SET_ARM, 0xF, at, label))
        elif kind == "resync":
            transfers.append(Transfer(True, pre.REG_CTRL, pre.CTRL_RESYNC, 0xF, at, label))
        elif kind == "clear":
            transfers.append(Transfer(True, pre.REG_CTRL, pre.CTRL_COUNTER_CLEAR, 0xF, at, label))
        elif kind == "counters":
            transfers += counter_reads(at, action.get("rates", True))
        elif kind == "status":
            transfers.append(Transfer(False, pre.REG_STATUS, earliest=at, label=label))
        elif kind == "spy_arm":
            if "bcid" in action:
                transfers.append(Transfer(True, pre.REG_SPY_BCID, int(action["bcid"]), 0xF, at, label))
            transfers.append(Transfer(True, pre.REG_CTRL, pre.CTRL_SPY_ARM, 0xF, at, label))
        elif kind == "spy_read":
            transfers += spy_reads(action, at)
        elif kind == "register_map":
            transfers += register_map_transfers(at)
        elif kind == "reset":
            length = int(action.get("cycles", 3))
            script.resets.append((at, length))
            shadow = pre.Settings()
            release = at + length
            for index, item in enumerate(action.get("after", [])):
                transfer = Transfer(bool(item.get("write", False)), number(item["addr"]), number(item.get("data", 0)),
                                    number(item.get("strb", 0xF)), release + 2 * index, f"after reset at {action['at']}")
                transfer.exact = True
                transfers.append(transfer)
        elif kind in ("step", "source_delay"):
            pass
        elif kind == "strobe":
            script.strobes[at] = int(action.get("bc0", 0))
        elif kind == "bc0":
            # A bc0 without a strobe takes the place of the source's strobe in its cycle
            script.strobes.pop(at, None)
            script.bc0_alone.add(at)
        else:
            raise PreCaseError(f"unknown action {kind}")
        if action.get("exact"):
            for item in transfers[placed:]:
                item.exact = True
        placed = len(transfers)
    script.schedule(transfers)
    for item in transfers:
        if getattr(item, "exact", False) and item.setup != item.earliest:
            raise PreCaseError(f"transfer {item.label} {item.addr:04x} cannot start in cycle {item.earliest}")
    last_frame = max(script.adc) if script.adc else start
    last_transfer = max((item.setup + item.cycles for item in transfers), default=0)
    script.end = max(last_frame + pre.HEADER_DELAY + pre.LINK_WORDS + TAIL, last_transfer + 4)
    return script, source, pulses, samples


# Files

def write_files(folder, name, script, model):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "stim.txt"), "w") as handle:
        handle.write("# Preprocessor stimulus, written by dv/model/gen_pre.py\n")
        handle.write(f"P end {script.end}\n")
        for first, length in script.resets:
            handle.write(f"Z {first} {length}\n")
        for cycle in sorted(script.strobes):
            handle.write(f"S {cycle} {script.strobes[cycle]}\n")
        for cycle in sorted(script.bc0_alone):
            handle.write(f"S {cycle} 2\n")
        for item in script.transfers:
            if item.write:
                handle.write(f"W {item.setup} {item.addr:04x} {item.data & 0xFFFFFFFF:08x} {item.strb:x} {item.error}\n")
            elif item.other is not None and item.other != item.read_value:
                handle.write(f"E {item.setup} {item.addr:04x} {item.read_value:08x} {item.other:08x} {item.error}\n")
            else:
                handle.write(f"R {item.setup} {item.addr:04x} {item.read_value:08x} ffffffff {item.error}\n")
        for cycle in sorted(script.adc):
            valid, sof, error, data = script.adc[cycle]
            handle.write(f"A {cycle} {valid} {sof} {error} {data:020x}\n")

    with open(os.path.join(folder, "expect.txt"), "w") as handle:
        handle.write("# Preprocessor link words expected by the model, written by dv/model/gen_pre.py\n")
        handle.write(f"P case {name}\n")
        for cycle in sorted(model.dont_care):
            handle.write(f"X {cycle}\n")
        for record in model.frames_out:
            for link in (0, 1):
                if record["words"][link] is not None and record["length"] > 0:
                    handle.write(f"F {record['cycle']} {link} {record['seq']} {record['bcid']} {record['beat7']} "
                                 f"{record['length']} {record['settings']}\n")
        for link in (0, 1):
            for cycle in sorted(model.links[link]):
                start, word, _ = model.links[link][cycle]
                handle.write(f"L {cycle} {link} {start} {word:016x}\n")


def accuracy(case, name, model, script, pulses, samples, settings_sets):
    rule = case.get("accuracy")
    if not rule:
        return []
    settings = settings_sets[rule.get("settings", case.get("first_settings"))]
    et, decided = {}, {}
    for record in model.decisions:
        crossing = script.frame_source.get(record["beat7"] - (pre.BEATS - 1))
        if crossing is None:
            continue
        m = crossing - pre.LOOKAHEAD
        et[m] = record["decisions"].et
        decided[m] = record["settings"] == settings.name and not record["decisions"].bad.any()
    blank = np.zeros(pre.CHANNELS, dtype=np.int64)
    table = [et.get(m, blank) for m in range(samples.shape[0])]
    misses, counts = pre_pulses.accuracy_report(pulses, samples, table, settings, decided,
                                                label=f"gen_pre: {name}: accuracy")
    for key, minimum in rule.get("minimum", {}).items():
        if counts.get(key, 0) < minimum:
            raise PreCaseError(f"accuracy check reaches {counts.get(key, 0)} {key}, fewer than {minimum}")
    return misses


def generate(case, folder, name="case"):
    rng = np.random.default_rng(int(case.get("seed", 1)))
    settings_sets = build_settings(case)
    script, source, pulses, samples = build_script(case, settings_sets, rng)
    print(f"gen_pre: {name}: {source.crossings} source crossings, {len(script.transfers)} transfers, "
          f"{script.end + 1} cycles, playing the model")
    model = PreCycleModel(script, settings_sets.values())
    model.run()
    write_files(folder, name, script, model)

    totals = dict(model.totals)
    totals["frames"] = len(model.frames_out)
    totals["refused"] = sum(1 for item in script.transfers if item.error)
    totals["halo"] = sum(1 for record in model.frames_out if record["words"][1] is not None)
    totals["error_frames"] = sum(1 for record in model.frames_out if record["error"])
    totals["cut"] = sum(1 for record in model.frames_out if record["length"] < pre.LINK_WORDS)
    totals["either"] = sum(1 for item in script.transfers if item.other is not None and item.other != item.read_value)
    print(f"gen_pre: {name}: " + ", ".join(f"{totals[key]} {key}" for key in sorted(totals)))
    for note in sorted(set(model.notes)):
        print(f"gen_pre: {name}: note: {note}")

    misses = accuracy(case, name, model, script, pulses, samples, settings_sets)
    if misses:
        raise PreCaseError(f"{len(misses)} accuracy misses")

    # Refuse a case that no longer reaches what it was written for
    for key, minimum in case.get("expect", {}).items():
        if totals.get(key, 0) < minimum:
            raise PreCaseError(f"case reaches {totals.get(key, 0)} {key}, fewer than its {minimum}")
    return totals

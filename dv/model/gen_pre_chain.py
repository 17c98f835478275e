# Chain of 24 preprocessors into one instance

import os

import numpy as np

from model import cases, gen_pre, pre_pulses, preproc as pre, spec, stim, system
from model.pre_cycle import CORE, HALO, PreCaseError, PreCycleModel

ORBIT_LENGTH_DEFAULT = 32
# Cycle of the first crossing of the instance testbench before its leading idle cycles
HARNESS_FIRST_CROSSING = 18
HALO_SIDE = 4
CORE_FIRST = HALO_SIDE
CORE_LAST = HALO_SIDE + spec.CORE_COLS - 1
FAULT_SOURCE_ERROR = 5


# Columns of the chain

def link_source(link):
    """Core column, owner (-1, 0 or +1 instance) and the link of its preprocessor that feeds instance link."""
    column = (link - CORE_FIRST) % spec.CORE_COLS
    owner = -1 if link < CORE_FIRST else (1 if link > CORE_LAST else 0)
    return column, owner, HALO if owner else CORE


def link_ids(column):
    """CORE_ID, HALO_ID and HALO_ENABLE of the preprocessor of a core column."""
    if column < HALO_SIDE:
        return CORE_FIRST + column, CORE_LAST + 1 + column, 1
    if column >= spec.CORE_COLS - HALO_SIDE:
        return CORE_FIRST + column, column - (spec.CORE_COLS - HALO_SIDE), 1
    return CORE_FIRST + column, 0, 0


# Pulses of jets over neighbouring columns and rows

def jet_pulses(rule, rng):
    """In-time pulses of 3 x 3 tower clusters, by instance link: {link: [Pulse, ...]}."""
    pulses = {link: [] for link in range(spec.NUM_LINKS)}
    shares = rule.get("shares", [[0.15, 0.35, 0.15], [0.35, 1.0, 0.35], [0.15, 0.35, 0.15]])
    low, high = rule["amplitude"]
    em_share = rule.get("em_share", [0.5, 0.9])
    for crossing in range(int(rule["from"]), int(rule["to"]), int(rule.get("every", 8))):
        for _ in range(int(rule.get("per_crossing", 2))):
            centre_link = int(rng.integers(1, spec.NUM_LINKS - 1))
            centre_row = int(rng.integers(1, pre.ROWS - 1))
            peak = float(rng.uniform(low, high))
            em = float(rng.uniform(*em_share))
            for d_row in (-1, 0, 1):
                for d_link in (-1, 0, 1):
                    amplitude = peak * shares[d_row + 1][d_link + 1]
                    row, link = centre_row + d_row, centre_link + d_link
                    pulses[link].append(pre_pulses.Pulse(crossing, 2 * row, amplitude * em))
                    pulses[link].append(pre_pulses.Pulse(crossing, 2 * row + 1, amplitude * (1 - em)))
    return pulses


# Preprocessor scripts

def pre_case(case, link, pulses, first_strobe, crossings):
    column, owner, _ = link_source(link)
    core_id, halo_id, halo_enable = link_ids(column)
    single = {
        "kind": "pre",
        "seed": int(case.get("seed", 1)) * 100 + link,
        "crossings": crossings,
        "orbit_length": int(case.get("orbit_length", ORBIT_LENGTH_DEFAULT)),
        "adc_delay": int(case.get("adc_delay", 0)),
        "first_strobe": first_strobe,
        "settings": {"std": {"core_id": core_id, "halo_id": halo_id, "halo_enable": halo_enable}},
        "first_settings": "std",
        "pulses": [[p.crossing, p.channel, p.amplitude, p.phase] for p in pulses],
        "random_pulses": case.get("random_pulses", []),
        "noise": case.get("noise", 1.0),
        "actions": [{"at": at, "do": "counters"} for at in case.get("pre_counters_at", [])],
    }
    return single, (column, owner)


def build_pres(case, crossings, rng):
    jets = jet_pulses(case["jets"], rng) if "jets" in case else {link: [] for link in range(spec.NUM_LINKS)}

    # Give every preprocessor the strobes of the latest setup
    first_strobe = 0
    for _ in range(2):
        built = []
        for link in range(spec.NUM_LINKS):
            single, place = pre_case(case, link, jets[link], first_strobe, crossings)
            settings_sets = gen_pre.build_settings(single)
            script, source, pulses, samples = gen_pre.build_script(single, settings_sets,
                                                                   np.random.default_rng(single["seed"]))
            built.append((single, place, settings_sets, script, source, pulses))
        starts = {item[4].start for item in built}
        if len(starts) == 1:
            return built
        first_strobe = max(starts)
    raise PreCaseError(f"the preprocessors start at cycles {sorted(starts)}")


# Instance crossings from the preprocessors' link words

class ChainImages:
    """Towers and timing bits of the instance's X lines, read from the modelled link words."""

    def __init__(self, em, had, timing):
        self.em, self.had, self.timing = em, had, timing

    def view(self, index, instance):
        return self.em[index], self.had[index], self.timing[index]


def instance_bcid(index, origin, orbit):
    return (index + origin) % orbit


def link_skew(words, link, first_strobe, origin, orbit, total):
    """Offset of every header from the strobe of the instance crossing whose ID it carries."""
    skews = set()
    for cycle in sorted(words):
        start, word, record = words[cycle]
        if not start:
            continue
        bcid = word & 0xFFF
        index = (cycle - first_strobe) // pre.XING
        while index >= 0 and instance_bcid(index, origin, orbit) != bcid:
            index -= 1
        if index < 0 or cycle - (first_strobe + pre.XING * index) > pre.XING * (spec.LINK_LAG_MAX + 1):
            if not record["error"]:
                raise PreCaseError(f"link {link}: clean header at cycle {cycle} has no instance crossing")
            continue
        if index < total:
            skews.add(cycle - (first_strobe + pre.XING * index))
    if len(skews) != 1:
        raise PreCaseError(f"link {link}: headers arrive at offsets {sorted(skews)}")
    return skews.pop()


def read_links(models, first_strobe, origin, orbit, total):
    em = np.zeros((total, spec.NUM_ROWS, spec.NUM_LINKS), dtype=np.int64)
    had = np.zeros_like(em)
    timing = np.zeros_like(em)
    faults = {}
    skews = []
    first_clean = []
    for link, (model, which) in enumerate(models):
        words = model.links[which]
        skew = link_skew(words, link, first_strobe, origin, orbit, total)
        skews.append(skew)
        covered = set()
        clean = None
        for index in range(total):
            first = first_strobe + pre.XING * index + skew
            present = [first + offset in words for offset in range(pre.LINK_WORDS)]
            if not any(present):
                faults.setdefault(index, {})[link] = system.FAULT_SILENT
                continue
            if not all(present):
                raise PreCaseError(f"link {link}: frame of crossing {index} is cut")
            frame = [words[first + offset] for offset in range(pre.LINK_WORDS)]
            if [item[0] for item in frame] != [1] + [0] * (pre.LINK_WORDS - 1):
                raise PreCaseError(f"link {link}: start flags of crossing {index} are out of place")
            values = [item[1] for item in frame]
            header = values[0]
            error = (header >> 24) & 1

            # A flagged frame starts no lock attempt, so before the first clean one it is as good as
            # silence, whatever its header holds (the reset settings send link ID 0)
            if error and clean is None:
                faults.setdefault(index, {})[link] = system.FAULT_SILENT
                covered.update(range(first, first + pre.LINK_WORDS))
                continue
            if header & 0xFFF != instance_bcid(index, origin, orbit) or (header >> 16) & 0x1F != link:
                raise PreCaseError(f"link {link}: header {header:016x} of crossing {index} is not the instance's")
            if pre.crc16(values[:-1]) != values[-1]:
                raise PreCaseError(f"link {link}: CRC of crossing {index} does not match")
            if error:
                faults.setdefault(index, {})[link] = FAULT_SOURCE_ERROR
            elif clean is None:
                clean = first
            for beat in range(pre.BEATS):
                for j in range(4):
                    tower = (values[beat + 1] >> (16 * j)) & 0xFFFF
                    em[index, 4 * beat + j, link] = tower & 0xFF
                    had[index, 4 * beat + j, link] = tower >> 8
            for row in range(spec.NUM_ROWS):
                timing[index, row, link] = (header >> (32 + row)) & 1
            covered.update(range(first, first + pre.LINK_WORDS))

        # Words outside the crossings may only be flagged frames. Before the lock no attempt starts on
        # them, and after the last crossing they make a link bad as silence does.
        for cycle, (_, _, record) in words.items():
            if cycle not in covered and not record["error"]:
                raise PreCaseError(f"link {link}: clean word at cycle {cycle} lies outside the instance's crossings")
        if clean is None:
            raise PreCaseError(f"link {link} never sends a clean frame")
        first_clean.append(clean)
    return ChainImages(em, had, timing), faults, skews, first_clean


# Files

def write_chain(folder, case, skews, first_strobe, origin):
    with open(os.path.join(folder, "chain.txt"), "w") as handle:
        handle.write("# Chain settings, written by dv/model/gen_pre_chain.py\n")
        handle.write(f"P orbit_length {int(case.get('orbit_length', ORBIT_LENGTH_DEFAULT))}\n")
        handle.write(f"P adc_delay {int(case.get('adc_delay', 0))}\n")
        handle.write(f"P bc0_delay {-origin}\n")
        handle.write(f"P first_strobe {first_strobe}\n")
        handle.write(f"P lag {int(case['lag'])}\n")
        handle.write(f"P phase {int(case['phase'])}\n")
        for link in range(spec.NUM_LINKS):
            column, owner, which = link_source(link)
            handle.write(f"L {link} {owner} {column} {'halo' if which == HALO else 'core'} {skews[link]}\n")


def generate(case, folder, name="case"):
    orbit = int(case.get("orbit_length", ORBIT_LENGTH_DEFAULT))
    delay = int(case.get("instance_bc0_delay", 0))
    origin = -delay
    tail = int(case.get("tail_crossings", 4))
    total = int(case["crossings"]) + tail
    rng = np.random.default_rng(int(case.get("seed", 1)))

    # Preprocessors, one per instance link
    built = build_pres(case, total, rng)
    first_strobe = built[0][4].start
    models = []
    for link, (single, place, settings_sets, script, source, pulses) in enumerate(built):
        model = PreCycleModel(script, settings_sets.values())
        model.run()
        gen_pre.write_files(os.path.join(folder, f"pre{link}"), f"{name}/pre{link}", script, model)
        models.append((model, link_source(link)[2]))
        print(f"gen_pre_chain: {name}: link {link} from column {place[0]} of instance {place[1]:+d}: "
              f"{len(model.frames_out)} frames, {model.totals['nonzero']} nonzero decisions, "
              f"{model.totals['timing']} timing bits")

    # Instance on the towers and link timing of the preprocessors
    images, faults, skews, first_clean = read_links(models, first_strobe, origin, orbit, total)
    lag, phase = divmod(max(skews), pre.XING)
    print(f"gen_pre_chain: {name}: headers {min(skews)} to {max(skews)} cycles after the strobe of their "
          f"crossing, lag {lag} phase {phase}, first clean header at cycle {min(first_clean)}")
    if (lag, phase) != (int(case["lag"]), int(case["phase"])) or min(skews) != max(skews):
        raise PreCaseError(f"the model gives lag {lag} phase {phase}, the case lag {case['lag']} phase {case['phase']}")
    align = int(case["align_delay"])
    if align < max(skews) + 11:
        raise PreCaseError(f"ALIGN_DELAY {align} is below the latest arrival {max(skews)} plus 11")

    single = {key: case[key] for key in ("instance", "menus", "menu", "actions", "l1a_random", "ready_pct")
              if key in case}
    single.update({"seed": int(case.get("seed", 1)), "orbit_length": orbit, "crossings": int(case["crossings"]),
                   "tail_crossings": tail, "final_reads": False, "align_delay": align, "skew": skews,
                   "lead_idle": first_strobe - HARNESS_FIRST_CROSSING, "bcid_origin": origin})
    builder = cases.Builder(single)
    builder.images = images
    for index, links in faults.items():
        builder.faults.setdefault(index, {}).update(links)
    commands = builder.build()
    crossings = sum(1 for cmd in commands if cmd.kind == "X")
    if crossings != total:
        raise PreCaseError(f"the instance plays {crossings} crossings, the preprocessors {total}")
    fast = system.play(commands, slow=False)
    fast_view = cases.snapshot(commands, fast)
    slow = system.play(commands, slow=True)
    commands, prediction, builder = cases.conclude(single, builder, commands, fast, fast_view, slow)

    # The top folder's expect.txt is written last, because it marks the set done
    write_chain(folder, case, skews, first_strobe, origin)
    stim.write_stim(os.path.join(folder, "stim.txt"), commands)
    stim.write_neighbours(os.path.join(folder, "neighbour.txt"), prediction.outputs.neighbours)
    stim.write_outputs(os.path.join(folder, "expect.txt"), prediction.outputs)

    frames = prediction.outputs.frames
    jets = sum(len(crossing.result.jets_sent) for crossing in prediction.crossings
               if crossing.result is not None and not crossing.dont_care)
    bad = sum(1 for crossing in prediction.crossings if crossing.bad_links)
    print(f"gen_pre_chain: {name}: {crossings} crossings, {len(frames)} frames, {jets} jets sent, "
          f"{bad} crossings with a bad link, ALIGN_DELAY {align}")
    for note in sorted(set(prediction.notes)):
        print(f"gen_pre_chain: {name}: note: {note}")
    totals = {"frames": len(frames), "jets": jets}
    for key, minimum in case.get("expect", {}).items():
        if totals.get(key, 0) < minimum:
            raise PreCaseError(f"case reaches {totals.get(key, 0)} {key}, fewer than its {minimum}")
    return totals

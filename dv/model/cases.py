# Case descriptions into scripts

import json
import os

import numpy as np

from . import events, fixed, spec, system
from .menu import MENU_RESET, Menu, menu_from_dict
from .stim import Command

ROW_FIELDS = ("em_gain", "em_offset", "had_gain", "had_offset")
UNIT_FIELDS = ("anomaly_bias", "anomaly_out_weight")
ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DEFAULT_DPHI2 = [min(255, 2 * d * d) for d in range(spec.CORE_COLS)]
DEFAULT_LRJ_DETA2 = [min(255, 2 * d * d) for d in range(spec.LRJ_DETA_ENTRIES)]
REGISTER_OPS_PER_XING = 3
TIMING_STREAM = 1
BURST_STREAM = 2
COUNTER_READS = (0x0040, 0x0044, 0x004C, 0x0050, 0x0054, 0x0020, 0x0030, 0x000C)


def default_deta(bank):
    return [[min(255, (2 + bank) * (eta_e - eta_j) ** 2) for eta_j in range(spec.NUM_ROWS)]
            for eta_e in range(spec.NUM_ROWS)]


def load_network(path):
    """A weight set file: "weights" (16 lists of 32 W[j][i]) and optional "menu" fields."""
    with open(path if os.path.isabs(path) else os.path.join(ROOT, path)) as handle:
        network = json.load(handle)
    if "weights" not in network:
        raise ValueError(f"{path} holds no weights")
    return network


def random_weights(rule):
    rng = np.random.default_rng(rule.get("seed", 1))
    low, high = rule.get("min", -128), rule.get("max", 127)
    return rng.integers(low, high + 1, (spec.ANOMALY_HIDDEN, spec.ANOMALY_REGIONS))


def one_hot_weights(rule):
    """Unit j weighs region regions[j] alone, with the given value."""
    weights = np.zeros((spec.ANOMALY_HIDDEN, spec.ANOMALY_REGIONS), dtype=np.int64)
    regions = rule.get("regions", list(range(spec.ANOMALY_HIDDEN)))
    if len(regions) > spec.ANOMALY_HIDDEN:
        raise ValueError("one_hot lists more regions than hidden units")
    for unit, region in enumerate(regions):
        weights[unit, region] = rule.get("value", 1)
    return weights


def weight_set(rule):
    """The 16 x 32 weights W[j][i] of one bank from its case entry."""
    if isinstance(rule, list):
        weights = np.zeros((spec.ANOMALY_HIDDEN, spec.ANOMALY_REGIONS), dtype=np.int64)
        for unit, region, value in rule:
            weights[unit, region] = value
    elif "random" in rule:
        weights = random_weights(rule["random"])
    elif "one_hot" in rule:
        weights = one_hot_weights(rule["one_hot"])
    elif "file" in rule:
        weights = np.asarray(load_network(rule["file"])["weights"], dtype=np.int64)
    else:
        raise ValueError(f"unknown weight set {rule}")
    return fixed.check_weights(weights)


def weight_ops(bank, rule):
    words = fixed.weight_words(weight_set(rule))
    return [Command("W", [spec.anomaly_w_address(bank, row, word), words[row][word], 0xF, None])
            for row in range(spec.ANOMALY_REGION_ROWS) for word in range(spec.ANOMALY_ROW_WORDS)]


def menu_from_json(fields, menus):
    fields = dict(fields)
    base = menus[fields.pop("extends")] if "extends" in fields else MENU_RESET
    if "anomaly_from" in fields:
        network = load_network(fields.pop("anomaly_from")).get("menu", {})
        fields = {**{name: value for name, value in network.items() if name.startswith("anomaly_")}, **fields}
    for name in UNIT_FIELDS:
        if isinstance(fields.get(name), (int, float)):
            fields[name] = [int(fields[name])] * spec.ANOMALY_HIDDEN
        elif isinstance(fields.get(name), dict):
            values = list(getattr(base, name))
            for unit, value in fields[name].items():
                values[int(unit)] = value
            fields[name] = values
    for name in ROW_FIELDS:
        if isinstance(fields.get(name), (int, float)):
            fields[name] = [int(fields[name])] * spec.NUM_ROWS
        elif isinstance(fields.get(name), dict):
            values = list(getattr(base, name))
            for row, value in fields[name].items():
                values[int(row)] = value
            fields[name] = values
    if fields.get("dphi2") == "default":
        fields["dphi2"] = DEFAULT_DPHI2
    if fields.get("lrj_deta2") == "default":
        fields["lrj_deta2"] = DEFAULT_LRJ_DETA2
    if isinstance(fields.get("hot_mask"), dict):
        mask = list(base.hot_mask)
        for col, bits in fields["hot_mask"].items():
            mask[int(col)] = int(bits, 0) if isinstance(bits, str) else bits
        fields["hot_mask"] = mask
    return menu_from_dict(fields, base)


class Builder:
    def __init__(self, case):
        self.case = case
        self.rng = np.random.default_rng(case.get("seed", 1))
        # Draw timing bits from their own stream, so that they leave the towers of the case unchanged
        self.timing_rng = np.random.default_rng([case.get("seed", 1), TIMING_STREAM])
        self.instance = case.get("instance", 0)
        self.orbit = case.get("orbit_length", spec.ORBIT_LENGTH_RESET)
        self.crossings = case["crossings"]
        self.menus = {}
        for name, fields in case.get("menus", {}).items():
            self.menus[name] = menu_from_json(fields, self.menus)
        self.skews = self.make_skews(case.get("skew", {"min": 1, "max": 9}))
        align = case.get("align_delay")
        self.align_delay = align if align is not None else max(max(self.skews) + 11, spec.ALIGN_DELAY_MIN)
        self.pending = {}
        self.faults = {}
        self.towers = {}
        self.current_menu = MENU_RESET
        self.notes = []
        self.images = None

    def make_skews(self, spec_skew):
        if isinstance(spec_skew, list):
            return list(spec_skew)
        low, high = spec_skew.get("min", 1), spec_skew["max"]
        skews = [int(s) for s in self.rng.integers(low, high + 1, spec.NUM_LINKS)]
        skews[int(self.rng.integers(spec.NUM_LINKS))] = high
        skews[int(self.rng.integers(spec.NUM_LINKS))] = low
        return skews

    def at(self, index):
        return self.pending.setdefault(index, [])

    # Register programming spread over crossings
    def spread(self, first, ops, per_crossing=REGISTER_OPS_PER_XING):
        index = first
        slot = len([op for op in self.at(index) if op.kind in ("W", "R", "K")])
        for op in ops:
            if slot >= per_crossing:
                index += 1
                slot = len([o for o in self.at(index) if o.kind in ("W", "R", "K")])
            self.at(index).append(op)
            slot += 1
        return index

    def menu_ops(self, menu, previous):
        ops = [Command("W", [addr, data, 0xF, None]) for addr, data in menu.writes_from(previous)]
        ops.append(Command("K"))
        return ops

    def setup_ops(self, menu, after_reset=False):
        ops = []
        if self.orbit != spec.ORBIT_LENGTH_RESET:
            ops.append(Command("W", [system.REG_ORBIT_LENGTH, self.orbit, 0xF, None]))
        if not after_reset:
            if self.align_delay != spec.ALIGN_DELAY_RESET:
                ops.append(Command("W", [system.REG_ALIGN_DELAY, self.align_delay, 0xF, None]))
            for bank in sorted(self.banks_used()):
                table = self.case.get("deta", {}).get(str(bank)) or default_deta(bank)
                for row in range(spec.NUM_ROWS):
                    for word in range(8):
                        data = sum(table[row][4 * word + j] << (8 * j) for j in range(4))
                        addr = system.REG_DETA_BASE + 0x400 * bank + 0x20 * row + 4 * word
                        ops.append(Command("W", [addr, data, 0xF, None]))
            for bank, rule in sorted(self.case.get("anomaly_weights", {}).items()):
                if int(bank) == MENU_RESET.anomaly_bank:
                    raise system.CaseError(f"weight bank {bank} is in use after reset, so the setup cannot load it")
                ops += weight_ops(int(bank), rule)
        for name, value in self.case.get("registers", {}).items():
            addr = {"l1_latency": system.REG_L1_LATENCY, "busy_threshold": system.REG_BUSY_THRESHOLD,
                    "link_enable": system.REG_LINK_ENABLE}[name]
            ops.append(Command("W", [addr, value, 0xF, None]))
        for op in self.case.get("setup_extra", []):
            ops.append(self.raw_op(op))
        ops += self.menu_ops(menu, MENU_RESET)
        return ops

    def banks_used(self):
        banks = {menu.olr_bank for menu in self.menus.values() if menu.olr_enable}
        return banks | {int(b) for b in self.case.get("write_banks", [])}

    def raw_op(self, op):
        if op[0] == "W":
            return Command("W", [int(op[1], 0), int(op[2], 0), int(op[3], 0) if len(op) > 3 else 0xF, None])
        if op[0] == "R":
            return Command("R", [int(op[1], 0), None, int(op[2], 0) if len(op) > 2 else 0xFFFFFFFF, None])
        raise ValueError(f"unknown operation {op}")

    # Traffic
    def make_towers(self, index, segment):
        kind = segment.get("kind", "random")
        menu = self.menus.get(segment.get("menu"), self.current_menu)
        if kind == "random":
            ring = events.random_ring(self.rng, segment.get("mix", {}))
            return ring.instance(self.instance)
        if kind == "empty":
            return events.empty_towers()
        if kind == "saturated":
            return events.saturated_ring().instance(self.instance)
        return getattr(self, "towers_" + kind)(segment, menu)

    def towers_halo_seeds(self, segment, menu):
        ring = events.random_ring(self.rng, segment.get("mix", {"pileup_em": 0.3, "pileup_had": 0.3}))
        em, had = ring.instance(self.instance)
        for col in (0, 2, 3, 20, 21, 23, 4, 19):
            row = int(self.rng.choice([0, 1, 30, 31, int(self.rng.integers(2, 30))]))
            em[row, col] = int(self.rng.integers(60, 200))
            had[row, col] = int(self.rng.integers(0, 120))
        return em, had

    def towers_plateau(self, segment, menu):
        em, had = events.empty_towers()
        value = int(self.rng.integers(5, 60))
        row = int(self.rng.integers(0, 28))
        col = int(self.rng.integers(0, 18))
        height = int(self.rng.integers(1, 4))
        width = int(self.rng.integers(2, 7))
        em[row:row + height, col:col + width] = value
        if segment.get("full_row"):
            em[int(self.rng.integers(0, 32)), :] = value + 1
        return em, had

    def towers_seam(self, segment, menu):
        ring = events.Ring()
        row = segment.get("row", int(self.rng.integers(0, 32)))
        for phi in (94, 95, 0):
            ring.em[row, phi] = segment.get("value", 40)
        return ring.instance(self.instance)

    def towers_electron_cut(self, segment, menu):
        """Electrons on the H/E and isolation cuts and one step either side, unit gains assumed."""
        em, had = events.empty_towers()
        hoe = menu.eg_hoe_cut
        iso = menu.eg_iso_cut
        # E = 64 counts, so the cut is met exactly with H or R of cut counts
        placements = [(3, 6), (3, 13), (3, 18), (13, 6), (13, 13), (13, 18), (24, 6), (24, 13), (24, 18)]
        for index, (row, col) in enumerate(placements):
            step = index % 3 - 1
            em[row, col] = 60
            em[row + 1, col] = 4
            if index < 3:
                had[row, col] = max(0, hoe + step)
            elif index < 6:
                ring_counts = max(0, iso + step)
                first = min(ring_counts, 254)
                had[row - 2, col - 2] = first
                had[row + 2, col + 2] = ring_counts - first
            else:
                total = menu.eg_thr // 16 + step
                em[row, col] = max(1, total - 4)
        return em, had

    def towers_hot_halo(self, segment, menu):
        em, had = self.towers_random_light()
        for col in range(spec.NUM_COLS):
            mask = menu.hot_mask[col]
            for row in range(spec.NUM_ROWS):
                if (mask >> row) & 1:
                    em[row, col] = 250
                    had[row, col] = 255 if (row + col) % 3 == 0 else 120
        return em, had

    def towers_overlap(self, segment, menu):
        ring = events.random_ring(self.rng, {"pileup_em": 0.4, "pileup_had": 0.4, "jets": 0, "egs": 2})
        for _ in range(int(self.rng.integers(4, 9))):
            eta = int(self.rng.integers(0, 32))
            phi = int(self.rng.integers(0, 16)) + spec.CORE_COLS * self.instance
            events.jet(self.rng, ring, eta + self.rng.uniform(-0.4, 0.4), phi + self.rng.uniform(-0.4, 0.4),
                       self.rng.uniform(25, 90), sigma=0.9)
            if self.rng.integers(3):
                offset_eta = int(self.rng.integers(-3, 4))
                offset_phi = int(self.rng.integers(-3, 4))
                events.electron(self.rng, ring, min(31, max(0, eta + offset_eta)), phi + offset_phi,
                                self.rng.uniform(8, 40), leak=self.rng.uniform(0, 0.25),
                                had_fraction=self.rng.uniform(0, 0.3))
        return ring.instance(self.instance)

    def towers_deposits(self, segment, menu):
        """Listed towers [row, column, EM, HAD] or [row, column, EM, HAD, timing] on an empty or random background."""
        mix = segment.get("background")
        em, had = events.random_ring(self.rng, mix).instance(self.instance) if mix else events.empty_towers()
        for row, col, em_count, had_count, *_ in segment["deposits"]:
            em[row, col] = em_count
            had[row, col] = had_count
        return em, had

    # Timing bits of one crossing of a segment
    def make_timing(self, segment):
        timing = np.zeros((spec.NUM_ROWS, spec.NUM_LINKS), dtype=np.int64)
        if segment is None:
            return timing
        rule = segment.get("timing")
        if rule == "all":
            timing[:] = 1
        elif isinstance(rule, dict):
            fraction = rule["fraction"]
            if not 0 <= fraction <= 1:
                raise ValueError(f"timing fraction {fraction} is not a probability")
            timing[:] = self.timing_rng.random(timing.shape) < fraction
        elif isinstance(rule, list):
            for row, col in rule:
                timing[row, col] = 1
        elif rule is not None:
            raise ValueError(f"unknown timing rule {rule}")
        if segment.get("kind") == "deposits":
            for deposit in segment["deposits"]:
                if len(deposit) == 5 and deposit[4]:
                    timing[deposit[0], deposit[1]] = 1
                elif len(deposit) not in (4, 5):
                    raise ValueError(f"deposit {deposit} needs 4 or 5 values")
        return timing

    def towers_random_light(self):
        ring = events.random_ring(self.rng, {"pileup_em": 0.5, "pileup_had": 0.5, "jets": 3, "egs": 2})
        return ring.instance(self.instance)

    def towers_near_full(self, segment, menu):
        em, had = events.empty_towers()
        em[:] = self.rng.integers(200, 255, em.shape)
        had[:] = self.rng.integers(200, 255, had.shape)
        return em, had

    def towers_saturated_spots(self, segment, menu):
        em, had = self.towers_random_light()
        for _ in range(int(segment.get("count", 12))):
            row, col = int(self.rng.integers(32)), int(self.rng.integers(24))
            if self.rng.integers(2):
                em[row, col] = 255
            else:
                had[row, col] = 255
        return em, had

    # Transfers pinned to a setup cycle, counted from the start of crossing index
    def pin(self, index, phase, op):
        crossing = index + phase // spec.XING_CYCLES
        self.at(crossing).append(Command("A", [phase % spec.XING_CYCLES]))
        self.at(crossing).append(op)

    def pinned_action(self, action):
        index, phase = action["at"], action["phase"]
        ops = []
        if "write" in action:
            ops.append(self.raw_op(["W"] + [str(v) for v in action["write"]]))
        for read in action.get("reads", []):
            ops.append(self.raw_op(["R"] + [str(v) for v in read]))
        step = action.get("step_cycles", 2)
        for op in ops:
            self.pin(index, phase, op)
            phase += step

    # Bursts of resyncs, each locking on a strobe before the next resync
    def resync_bursts(self, rule):
        rng = np.random.default_rng([self.case.get("seed", 1), BURST_STREAM])
        low, high = rule["count"]
        gap_low, gap_high = rule["spacing"]
        if gap_low < 2:
            raise system.CaseError("resyncs of a burst must be 2 or more cycles apart")
        for index in rule["at"]:
            count = int(rng.integers(low, high + 1))
            access = [int(rng.integers(spec.XING_CYCLES))]
            for _ in range(count - 1):
                access.append(access[-1] + int(rng.integers(gap_low, gap_high + 1)))

            # Draw each strobe between its resync and the next, and take a crossing start on the way
            strobes = []
            for number, at in enumerate(access):
                last = access[number + 1] - 1 if number + 1 < count else at + gap_high - 1
                strobe = int(rng.integers(at + 1, last + 1))
                start = (at // spec.XING_CYCLES + 1) * spec.XING_CYCLES
                strobes.append(min(strobe, start))
            for at, strobe in zip(access, strobes):
                self.pin(index, at - 1, Command("W", [system.REG_CTRL, 1, 0xF, None]))
                if strobe % spec.XING_CYCLES:
                    crossing, phase = divmod(strobe, spec.XING_CYCLES)
                    self.at(index + crossing).append(Command("B", [None, phase, 0]))

            # Bring the links onto the phase of the last lock
            crossing, phase = divmod(strobes[-1], spec.XING_CYCLES)
            if phase:
                self.at(index + crossing + 1).append(Command("S", [phase]))
            self.notes.append(f"resync burst at crossing {index}: {count} resyncs, access phases {access}, "
                              f"strobes {strobes}")

    # Actions
    def apply_action(self, action):
        index = action["at"]
        if "phase" in action:
            self.pinned_action(action)
            return
        if "menu" in action:
            menu = self.menus[action["menu"]]
            self.spread(index, self.menu_ops(menu, self.current_menu))
            self.current_menu = menu
        if "write" in action:
            self.spread(index, [self.raw_op(["W"] + [str(v) for v in action["write"]])])
        for bank, rule in sorted(action.get("anomaly_weights", {}).items()):
            self.spread(index, weight_ops(int(bank), rule))
        if "read" in action:
            self.spread(index, [self.raw_op(["R"] + [str(v) for v in action["read"]])])
        if action.get("arm"):
            self.spread(index, [Command("K")])
        if "l1a" in action:
            phases = action["l1a"] if isinstance(action["l1a"], list) else [action["l1a"]]
            for phase in phases:
                self.at(index).append(Command("L", [phase]))
        if "ready" in action:
            self.at(index).append(Command("T", [action["ready"]]))
        if "step" in action:
            self.at(index).append(Command("S", [action["step"]]))
        if "strobe" in action:
            self.at(index).append(Command("B", [None, action["strobe"], int(action.get("strobe_bc0", False))]))
        if action.get("resync"):
            self.spread(index, [Command("W", [system.REG_CTRL, 1, 0xF, None])])
        if "reset" in action:
            cycles, phase = action["reset"]
            self.at(index).insert(0, Command("Z", [cycles, phase]))
            if "probe" in action:
                self.at(index).insert(1, Command("Q", list(action["probe"])))
            if "cut_write" in action:
                self.cut_write(index, phase, cycles, action["cut_write"])
            if "held" in action:
                self.held(index, phase, cycles, action["held"])
            release = index + (phase + cycles + spec.XING_CYCLES - 1) // spec.XING_CYCLES
            menu = self.menus[action.get("menu_after", self.case["menu"])]
            first_reads = [self.raw_op(["R", addr]) for addr in action.get("first_reads", [])]
            self.at(release).extend(first_reads + self.setup_ops(menu, after_reset=True))
            self.current_menu = menu
            if "release_reads" in action:
                self.release_reads(index, cycles + phase, action["release_reads"])
        for link, code in action.get("faults", []):
            self.faults.setdefault(index, {})[link] = code
        if "silent" in action:
            link, count = action["silent"]
            for offset in range(count):
                self.faults.setdefault(index + offset, {})[link] = 6
        if action.get("counters"):
            self.spread(index, self.counter_reads())
        # Read the tower words and then the timing words
        if action.get("spy_dump"):
            reads = [Command("R", [system.REG_SPY_BASE + 4 * word, None, 0xFFFFFFFF, None])
                     for word in range(system.SPY_WORDS)]
            self.spread(index, reads, action.get("per_crossing", REGISTER_OPS_PER_XING))

    # A table write whose setup phase is offset cycles before the reset, held into the reset's second cycle
    def cut_write(self, index, phase, cycles, entry):
        addr, data, strobes, offset = entry
        if offset < 1 or cycles < 2:
            raise system.CaseError("a cut write needs its setup phase before the reset and a reset of 2 cycles or more")
        crossing, write_phase = divmod(index * spec.XING_CYCLES + phase - offset, spec.XING_CYCLES)
        pending = self.at(crossing)
        first = next((n for n, op in enumerate(pending) if op.kind not in ("Z", "Q")), len(pending))
        pending.insert(first, Command("U", [write_phase, offset + 1, int(addr, 0), int(data, 0), int(strobes, 0), None]))

    # A transfer whose setup phase is offset cycles after the start of the reset, -1 for the cycle
    # before it, and whose access phase is held through the reset: ["R", addr, offset] or
    # ["W", addr, data, offset]
    def held(self, index, phase, cycles, entry):
        write = entry[0] == "W"
        addr = int(entry[1], 0)
        data = int(entry[2], 0) if write else 0
        offset = int(entry[-1])
        if not -1 <= offset < cycles:
            raise system.CaseError("a held transfer needs its setup phase in the reset or in the cycle before it")
        crossing, setup_phase = divmod(index * spec.XING_CYCLES + phase + offset, spec.XING_CYCLES)
        pending = self.at(crossing)
        first = next((n for n, op in enumerate(pending) if op.kind not in ("Z", "Q")), len(pending))
        pending.insert(first, Command("H", [setup_phase, int(write), addr, data, 0xF if write else 0, None, None]))

    # Transfers whose setup phase is in the first cycle after a reset: reads, and writes given as ["W", ...]
    def release_reads(self, index, release, addresses):
        crossing = index + release // spec.XING_CYCLES
        reads = [self.raw_op(list(entry)) if not isinstance(entry, str) and entry[0] == "W"
                 else self.raw_op(["R"] + ([entry] if isinstance(entry, str) else list(entry))) for entry in addresses]
        ops = [Command("A", [release % spec.XING_CYCLES])] + reads
        pending = self.at(crossing)
        first = next((n for n, op in enumerate(pending) if op.kind in ("W", "R", "K")), len(pending))
        pending[first:first] = ops

    def counter_reads(self):
        ops = [Command("R", [addr, None, 0xFFFFFFFF, None]) for addr in COUNTER_READS]
        links = {link for faults in self.faults.values() for link in faults}
        links = sorted(links | set(self.case.get("read_link_errors", [])))
        for link in links:
            codes = {faults[link] for faults in self.faults.values() if link in faults}
            for kind in range(len(spec.LINK_ERR_KINDS)):
                if kind == 0 and 8 in codes:
                    continue
                ops.append(Command("R", [system.REG_LINK_ERR_BASE + 0x80 * kind + 4 * link, None, 0xFFFFFFFF, None]))
        return ops

    def random_accepts(self, spec_accepts):
        if "burst" in spec_accepts:
            self.burst_accepts(spec_accepts)
            return
        last = -100
        for index in range(spec_accepts["from"], spec_accepts["to"]):
            if index - last < spec_accepts.get("min_spacing", 3):
                continue
            if self.rng.integers(spec_accepts.get("one_in", 40)) == 0:
                self.at(index).append(Command("L", [int(self.rng.integers(10))]))
                last = index

    # Bursts of accepts at the given spacing, with random phases, separated by random gaps
    def burst_accepts(self, spec_accepts):
        spacing = spec_accepts.get("min_spacing", 3)
        low, high = spec_accepts["burst"]
        gap_low, gap_high = spec_accepts["gap"]
        index = spec_accepts["from"]
        while True:
            count = int(self.rng.integers(low, high + 1))
            if index + spacing * (count - 1) >= spec_accepts["to"]:
                break
            for _ in range(count):
                self.at(index).append(Command("L", [int(self.rng.integers(spec.XING_CYCLES))]))
                index += spacing
            index += int(self.rng.integers(gap_low, gap_high + 1)) - spacing

    def build(self):
        case = self.case
        first_menu = self.menus[case["menu"]]
        ops = self.setup_ops(first_menu)
        # Arm after the read of crossing 0, whose ID is 0 already, so the first switch waits for the next orbit
        default_arm = self.align_delay // spec.XING_CYCLES + 2
        self.at(case.get("first_arm_at", default_arm)).append(ops.pop())
        idle_setup = ops if case.get("setup_before_traffic") else []
        if not idle_setup:
            self.at(0).extend(ops)
        self.current_menu = first_menu
        for action in case.get("actions", []):
            self.apply_action(action)
        if "resync_bursts" in case:
            self.resync_bursts(case["resync_bursts"])
        randoms = case.get("l1a_random", [])
        for spec_accepts in randoms if isinstance(randoms, list) else [randoms]:
            self.random_accepts(spec_accepts)
        tail = case.get("tail_crossings", 4)
        end_reads = case.get("final_reads", True)
        total = self.crossings + tail
        if end_reads:
            self.spread(self.crossings, self.counter_reads())
            # Leave room for slow APB transfers to finish while the links still send
            total = max(total, max(self.pending) + 8)

        segments = case.get("traffic", [{"kind": "random", "mix": {"pileup_em": 0.4, "pileup_had": 0.4,
                                                                  "jets": 4, "egs": 3}}])
        commands = [Command("P", ["instance", self.instance]), Command("P", ["align_delay", self.align_delay]),
                    Command("P", ["ready_pct", case.get("ready_pct", 100)]), Command("P", ["seed", case.get("seed", 1)])]
        for name in ("ready_pattern", "busy_check"):
            if case.get(name):
                commands.append(Command("P", [name, 1]))
        commands += [Command("P", [f"skew{i}", skew]) for i, skew in enumerate(self.skews)]
        commands += idle_setup
        commands.append(Command("D", [case.get("lead_idle", 10)]))
        bcid_origin = case.get("bcid_origin", 0)
        for index in range(total):
            commands += self.pending.get(index, [])
            segment = next((s for s in segments if s.get("from", 0) <= index < s.get("to", total)), None)
            if self.images is not None:
                em, had, timing = self.images.view(index, self.instance)
            else:
                em, had = self.make_towers(index, segment) if segment else events.empty_towers()
                timing = self.make_timing(segment)
            bcid = (index + bcid_origin) % self.orbit
            faults = [0] * spec.NUM_LINKS
            for link, code in self.faults.get(index, {}).items():
                faults[link] = code
            x = Command("X", [None, bcid, int(bcid == 0), faults], em=np.asarray(em), had=np.asarray(had),
                        timing=timing)
            commands.append(x)
        extra = [k for k in self.pending if k >= total]
        if extra:
            raise system.CaseError(f"actions at crossings {extra} fall after the last crossing")
        commands.append(Command("D", [case.get("tail_idle", self.align_delay + spec.FRAME_OFFSET + 10)]))
        return commands


def fill(commands, prediction):
    for cmd in commands:
        if cmd.kind in ("X", "B"):
            cmd.args[0] = cmd.dut_seq
        elif cmd.kind == "W":
            if cmd.result is None:
                raise system.CaseError(f"write {cmd.args[0]:#06x} is never played")
            cmd.args[3] = cmd.result[0]
        elif cmd.kind == "R":
            if cmd.result is None:
                raise system.CaseError(f"read {cmd.args[0]:#06x} is never played")
            cmd.args[1] = cmd.result[0] & cmd.args[2]
            cmd.args[3] = cmd.result[1]
            alternative = cmd.result[2] & cmd.args[2] if len(cmd.result) > 2 and cmd.result[2] is not None else None
            cmd.args[4:] = [alternative if alternative != cmd.args[1] else None]
        elif cmd.kind == "U":
            if cmd.result is None:
                raise system.CaseError(f"write {cmd.args[2]:#06x} cut by a reset is never played")
            cmd.args[5] = cmd.result[0]
        elif cmd.kind == "H":
            if cmd.result is None:
                raise system.CaseError(f"transfer {cmd.args[2]:#06x} held through a reset is never played")
            if not cmd.args[1]:
                cmd.args[3] = cmd.result[0]
            cmd.args[5:7] = cmd.result[1:3]


def snapshot(commands, prediction):
    ops = [(cmd.kind, tuple(cmd.result) if cmd.result else None) for cmd in commands
           if cmd.kind in ("W", "R", "U", "H")]
    xs = [cmd.dut_seq for cmd in commands if cmd.kind == "X"]
    frames = [(f.seq, tuple(f.beats)) for f in prediction.outputs.frames]
    words = [(line.seq, line.inputs, line.outputs) for line in prediction.outputs.neighbours]
    results = [tuple(cmd.result) if cmd.result is not None else None for cmd in commands]
    return (ops, xs, frames, [tuple(e) for e in prediction.outputs.events], dict(prediction.outputs.figures), words,
            results)


def generate(case):
    builder = Builder(case)
    commands = builder.build()
    fast = system.play(commands, slow=False)
    fast_view = snapshot(commands, fast)
    slow = system.play(commands, slow=True)
    return conclude(case, builder, commands, fast, fast_view, slow)


def conclude(case, builder, commands, fast, fast_view, slow):
    """Refuse a case whose outcome depends on the testbench's timing, and fill in the script."""
    slow_view = slow.view if hasattr(slow, "view") else snapshot(commands, slow)
    if fast_view != slow_view:
        names = ("APB results", "crossing numbers", "frames", "events", "figures", "neighbour words")
        for name, a, b in zip(names, fast_view, slow_view):
            if a != b:
                detail = first_difference(a, b)
                raise system.CaseError(f"the outcome depends on testbench timing ({name}: {detail})")
    if case.get("no_drops"):
        dropped = fast.outputs.figures.get("dropped")
        if dropped is None:
            raise system.CaseError("no_drops needs busy_check, which counts the drops")
        if dropped:
            raise system.CaseError(f"the model drops {dropped} accepts, and the case allows none")

    # Both plays saw the same transfers, so the fast one fills in the script
    for cmd, result in zip(commands, fast_view[-1]):
        cmd.result = list(result) if result is not None else None
    fast.notes.extend(builder.notes)
    fast.notes.append(f"derandomizer holds at most {fast.occupancy_max} events with the fastest readout "
                      f"and {slow.occupancy_max} with the slowest")
    check_contrast(case, builder, fast)
    fill(commands, fast)
    fast.outputs.figures["crossings"] = sum(1 for cmd in commands if cmd.kind == "X")
    fast.outputs.figures["accepts"] = sum(1 for cmd in commands if cmd.kind == "L")
    return commands, fast, builder


# Menu fields that decide the frame of a switching crossing
def contrast_frame(em, had, timing, menu, builder, weight_ram=None):
    deta = None
    if menu.olr_enable:
        deta = builder.case.get("deta", {}).get(str(menu.olr_bank)) or default_deta(menu.olr_bank)
    weights = None
    if menu.anomaly_enable:
        ram, written = weight_ram
        if not written[menu.anomaly_bank].all():
            raise system.CaseError(f"the contrast needs weight bank {menu.anomaly_bank}, which is not written")
        weights = ram[menu.anomaly_bank]
    result = fixed.run(em, had, menu, builder.instance, 0, deta, timing=timing, weights=weights)
    return fixed.frame_beats(result, 0, builder.instance, 0, 0, True, False, 0)


def with_field(menu, name, source):
    changed = menu.copy()
    setattr(changed, name, getattr(source, name))
    return changed


def only_rows(towers, first, last):
    kept = np.zeros_like(towers)
    kept[first:last + 1] = towers[first:last + 1]
    return kept


def check_contrast(case, builder, prediction):
    """Refuse the case unless each listed field alone changes the frame on both sides of its switch."""
    crossings = {crossing.index: crossing for crossing in prediction.crossings}
    for entry in case.get("menu_contrast", []):
        index = entry["crossing"]
        old, new = builder.menus[entry["from"]], builder.menus[entry["to"]]
        marked, before = crossings.get(index), crossings.get(index - 1)
        if marked is None or before is None or not marked.menu_switch or marked.menu != new:
            raise system.CaseError(f"crossing {index} is not the switch to menu {entry['to']}")
        if before.menu != old or before.bad_links or marked.bad_links:
            raise system.CaseError(f"crossing {index - 1} is not a whole crossing of menu {entry['from']}")
        groups = [(0, 3, entry["fields"]), (28, 31, entry.get("last_group_fields", []))]
        for first, last, fields in groups:
            for name in fields:
                if not hasattr(old, name):
                    raise system.CaseError(f"{name} is not a menu field")
                if getattr(old, name) == getattr(new, name):
                    raise system.CaseError(f"field {name} is equal in menus {entry['from']} and {entry['to']}")
                for crossing, base, other, fault in ((before, old, new, "the new value early"),
                                                     (marked, new, old, "the old value kept")):
                    for rows in ((0, spec.NUM_ROWS - 1), (first, last)):
                        em, had = only_rows(crossing.em, *rows), only_rows(crossing.had, *rows)
                        timing = only_rows(crossing.timing, *rows)
                        changed = with_field(base, name, other)
                        if contrast_frame(em, had, timing, base, builder, crossing.weight_ram) == \
                                contrast_frame(em, had, timing, changed, builder, crossing.weight_ram):
                            raise system.CaseError(f"crossing {crossing.index} rows {rows[0]} to {rows[1]}: "
                                                   f"{name} with {fault} gives the same frame")
            if fields:
                prediction.notes.append(f"crossing {index}: rows {first} to {last} show {', '.join(fields)} "
                                        "with the old value kept and with the new value early")


def first_difference(a, b):
    if isinstance(a, (list, tuple)) and isinstance(b, (list, tuple)):
        for index, (x, y) in enumerate(zip(a, b)):
            if x != y:
                return f"item {index}: {str(x)[:120]} against {str(y)[:120]}"
        return f"lengths {len(a)} and {len(b)}"
    return f"{str(a)[:200]} against {str(b)[:200]}"


def load(path):
    with open(path) as handle:
        return json.load(handle)

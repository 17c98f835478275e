# Block-level behaviour: crossings, links, menu switch, registers and readout

import math
from dataclasses import dataclass, field

import numpy as np

from . import fixed, spec
from .menu import MENU_RESET, SHADOW_FIRST, SHADOW_LAST, is_menu_register
from .stim import CutLine, FrameLine, NeighbourLine, Outputs

REG_IDENT = 0x0000
REG_VERSION = 0x0004
REG_CTRL = 0x0008
REG_STATUS = 0x000C
REG_INSTANCE = 0x0010
REG_ORBIT_LENGTH = 0x0014
REG_ALIGN_DELAY = 0x0018
REG_LINK_ENABLE = 0x001C
REG_LINK_LOCKED = 0x0020
REG_L1_LATENCY = 0x0024
REG_BUSY_THRESHOLD = 0x0028
REG_SPY_BCID = 0x002C
REG_ACTIVE_MENU_ID = 0x0030
COUNTERS = {0x0040: "L1A_COUNT", 0x0044: "EVENT_COUNT", 0x0048: "BUSY_CYCLES", 0x004C: "L1A_DROPPED",
            0x0050: "STROBE_ERRORS", 0x0054: "BC0_ERRORS", 0x0058: "OOT_REJECTED",
            0x005C: "MERGE_LOW_ABSENT", 0x0060: "MERGE_HIGH_ABSENT", spec.REG_ANOMALY_COUNT: "ANOMALY_COUNT"}
ABSENT_COUNTERS = ("MERGE_LOW_ABSENT", "MERGE_HIGH_ABSENT")
REG_LINK_ERR_BASE = 0x0100
REG_DETA_BASE = 0x1000
REG_SPY_BASE = 0x2000
REG_ANOMALY_W_BASE = spec.ANOMALY_W_BASE
REG_ANOMALY_W_END = spec.ANOMALY_W_END
SPY_TOWER_WORDS = 384
SPY_TIMING_WORDS = spec.NUM_COLS
SPY_WORDS = SPY_TOWER_WORDS + SPY_TIMING_WORDS

CTRL_RESYNC = 1 << 0
CTRL_REALIGN = 1 << 1
CTRL_MENU_ARM = 1 << 2
CTRL_COUNTER_CLEAR = 1 << 3
CTRL_SPY_ARM = 1 << 4

RW_REGISTERS = {
    REG_ORBIT_LENGTH: ("orbit_length", 0xFFF, spec.ORBIT_LENGTH_MIN, spec.ORBIT_LENGTH_MAX),
    REG_ALIGN_DELAY: ("align_delay", 0x3F, spec.ALIGN_DELAY_MIN, spec.ALIGN_DELAY_MAX),
    REG_LINK_ENABLE: ("link_enable", 0xFFFFFF, 0, 0xFFFFFF),
    REG_L1_LATENCY: ("l1_latency", 0x7F, spec.L1_LATENCY_MIN, spec.L1_LATENCY_MAX),
    REG_BUSY_THRESHOLD: ("busy_threshold", 0xF, 0, spec.DERAND_EVENTS),
    REG_SPY_BCID: ("spy_bcid", 0xFFF, 0, 0xFFF),
}
REG_RESET = {"orbit_length": spec.ORBIT_LENGTH_RESET, "align_delay": spec.ALIGN_DELAY_RESET,
             "link_enable": 0xFFFFFF, "l1_latency": spec.L1_LATENCY_RESET,
             "busy_threshold": spec.BUSY_THRESHOLD_RESET, "spy_bcid": 0}


DRAIN_LIMIT = 20000
SETUP_TIME = -1
SPY_ROW_WORDS = spec.NUM_COLS // 2
# Cycles of a capture after the read start of its crossing
SPY_DECIDE = 2
SPY_DONE_DELAY = 10
# Cycles from a LINK_ENABLE clear to the LINK_LOCKED read that shows it
DISABLE_LOCK_VIEW = 3
# Cycles from an error's frame to its count: a missing header, a stray start, a trailer
MISSING_DELAY = 2
STRAY_DELAY = 2
TRAILER_DELAY = 2
# Beat 9 carries the rejected core towers in bits 25:16
MONITOR_BEAT = 9
REJECTED_LSB = 16
REJECTED_MASK = 0x3FF
# Cycles after a switching crossing's read in which its old weight bank may still be read by the
# crossings before it, so that a write to that bank there has no defined outcome
WEIGHT_SWITCH_MARGIN = 2 * spec.XING_CYCLES
WEIGHT_SHAPE = (spec.ANOMALY_BANKS, spec.ANOMALY_HIDDEN, spec.ANOMALY_REGIONS)


class CaseError(Exception):
    """The stimulus leaves an outcome that the specification does not define."""


def pattern_ready(seed, t, pct):
    """Sink ready of the fixed pattern, the same function as the testbench's sink."""
    mask = 0xFFFFFFFF
    x = (t * 0x9E3779B1 + seed * 0x85EBCA77 + 0x165667B1) & mask
    x ^= x >> 15
    x = (x * 0x2C1B3C6D) & mask
    x ^= x >> 12
    x = (x * 0x297A2D39) & mask
    x ^= x >> 15
    return x % 100 < pct


KNOWN_FAULTS = (0, 1, 2, 3, 4, 5, 6, 7, 8, 9)
FAULT_SILENT = 6
CLEAN_FAULTS = (0, 1, 2, 3, 4, 5)
# Crossings for which a link keeps its frames
FRAME_MEMORY = 64
EVENT_COPY_LEAD = 4
EVENT_COPY_CYCLES = 5
NO_TIMING = np.zeros((spec.NUM_ROWS, spec.NUM_LINKS), dtype=np.int64)

# A slow design may leave up to two idle cycles between words while the pattern sink is ready
PATTERN_SLOW_GAP = 3


@dataclass
class Timing:
    """Bounds on what the testbench may choose: APB and readout speed."""
    slow: bool

    def register_cycles(self):
        return 4 if self.slow else 2

    def table_cycles(self):
        return 28 if self.slow else 2

    def spy_cycles(self):
        return 6 if self.slow else 2

    def event_latency(self):
        return 40 if self.slow else 2

    def ready(self, t, pct):
        if pct <= 0:
            return False
        if not self.slow:
            return True
        return t % max(1, math.ceil(300 / pct)) == 0


@dataclass
class LinkFrame:
    header_id: int
    link_id: int
    source_error: bool
    crc_ok: bool
    em: np.ndarray
    had: np.ndarray
    timing: np.ndarray
    x_index: int


@dataclass(slots=True)
class Word:
    valid: bool
    start: bool
    frame: LinkFrame
    index: int


@dataclass
class Crossing:
    index: int
    epoch: int
    seq: int
    start: int
    bcid: int
    bcid_locked: bool
    read_time: int
    frame_time: int
    menu: object = None
    menu_switch: bool = False
    bad_links: int = 0
    em: np.ndarray = None
    had: np.ndarray = None
    timing: np.ndarray = None
    deta: list = None
    weights: np.ndarray = None
    weight_ram: tuple = None
    dont_care: bool = False
    lost: bool = False
    reset_beat: int = None
    short: bool = False
    read_done: bool = False
    beats: list = None
    result: object = None
    words: dict = None
    inputs: tuple = None
    sampled: tuple = None
    absent: tuple = (False, False)


@dataclass
class Event:
    number: int
    target: Crossing
    dropped: bool
    accept_time: int
    sent: int = 0
    done_time: int = None
    zero: bool = False
    slot: int = None
    floor: int = None
    copy_start: int = None


@dataclass
class LinkState:
    mode: str = "unlocked"
    phase: int = 0
    lag: int = 0
    attempt_start: int = 0
    attempt_crossing: object = None
    attempt_lag: int = 0
    attempt_frame: object = None
    frame_start: int = None
    frame_target: int = None
    frame_errors: set = field(default_factory=set)
    frame_data: object = None
    expected: int = None
    stray_counted: int = None
    skip_until: int = None


@dataclass
class Prediction:
    outputs: Outputs
    crossings: list
    commands: list
    link_errors: list
    counters: dict
    notes: list
    occupancy_max: int = 0
    events: list = None


NO_WORDS = ((0, 0), (0, 0))


def no_neighbours(crossing):
    return NO_WORDS


class Player:
    def __init__(self, commands, timing, inputs=no_neighbours):
        """inputs(crossing) gives the jet and piece words sampled on nb_low_in and on nb_high_in for
        a crossing, in cycles F(n) - 10 and F(n) - 4. With inputs None the crossings are finished
        after the run, from the words given to finish()."""
        self.commands = commands
        self.timing = timing
        self.inputs = inputs
        self.params = {"instance": 0, "align_delay": spec.ALIGN_DELAY_RESET, "ready_pct": 100, "seed": 1,
                       "ready_pattern": 0, "busy_check": 0}
        self.dropped_total = 0
        self.occupancy_max = 0
        self.last_word_time = None
        self.params.update({f"skew{i}": 0 for i in range(spec.NUM_LINKS)})
        self.deta = [[[None] * spec.NUM_ROWS for _ in range(spec.NUM_ROWS)] for _ in range(2)]
        # Entries of a delta-eta write cut by a reset, which read as before or as written, by (bank, row, entry)
        self.deta_alt = {}
        # Weight RAM as W[b][j][i], not reset, and which of its bytes were written since the start
        self.weight_ram = np.zeros(WEIGHT_SHAPE, dtype=np.int64)
        self.weight_written = np.zeros(WEIGHT_SHAPE, dtype=bool)
        # Bytes of a weight write cut by a reset: the word reads either weight_ram or these bytes merged in
        self.weight_alt = np.zeros(WEIGHT_SHAPE, dtype=np.int64)
        self.weight_either = np.zeros(WEIGHT_SHAPE, dtype=bool)
        self.notes = []
        self.outputs_by_cycle = {}
        self.reset_state()

    # State
    def reset_state(self):
        self.regs = dict(REG_RESET)
        self.counters = {name: 0 for name in COUNTERS.values()}
        self.link_errors = [[0] * spec.NUM_LINKS for _ in spec.LINK_ERR_KINDS]
        self.shadow = MENU_RESET.copy()
        self.active = MENU_RESET.copy()
        self.builder_menu_id = MENU_RESET.menu_id
        self.builder_bank = MENU_RESET.olr_bank
        self.weight_switch = None
        self.armed = False
        self.arm_time = None
        self.in_flight_until = None
        self.phase_locked = False
        self.resync_time = None
        self.current = None
        self.last_start = None
        self.last_read_start = None
        self.bcid_locked = False
        self.epoch_first = None
        self.links = [LinkState() for _ in range(spec.NUM_LINKS)]
        self.stored = [dict() for _ in range(spec.NUM_LINKS)]
        self.slots = [dict() for _ in range(spec.NUM_LINKS)]
        self.unread = []
        self.derand = []
        self.locks_since_reset = 0
        self.pending_drop = False
        self.taken = set()
        self.spy_armed = False
        self.spy_arm_time = None
        self.spy_candidate = None
        self.spy_view = [(SETUP_TIME, False, False)]
        self.spy_ram = [0] * SPY_WORDS
        self.scheduled = {}
        self.enable_changes = []
        self.discards = set()
        self.link_enabled = self.regs["link_enable"]
        self.locked_view = [[(SETUP_TIME, 0)] for _ in range(spec.NUM_LINKS)]

    def in_flight(self, t):
        return self.in_flight_until is not None and t <= self.in_flight_until

    def switch_busy(self, t):
        return self.armed or self.in_flight(t)

    # Schedule of the script
    def build_schedule(self):
        self.xs = []
        self.apb = {}
        self.l1a = {}
        self.ready_changes = {}
        self.resets = []
        self.strobes = {}
        self.bare = []
        self.probes = []
        self.cut_writes = []
        self.held = []
        self.setup = []
        pending = []
        shift = 0
        last = None
        apb_free = None
        for cmd in self.commands:
            if cmd.kind == "P":
                self.params[cmd.args[0]] = cmd.args[1]
            elif cmd.kind == "X":
                start = 0 if last is None else last + spec.XING_CYCLES + shift
                shift = 0
                index = len(self.xs)
                self.xs.append((start, cmd))
                self.strobes[start] = cmd.bc0
                apb_free = start if apb_free is None else max(apb_free, start)
                pinned = None
                for op in pending:
                    if op.kind == "A":
                        pinned = start + op.args[0]
                        if not 0 <= op.args[0] < spec.XING_CYCLES:
                            raise CaseError(f"A phase {op.args[0]} is outside the crossing")
                        if apb_free > pinned:
                            raise CaseError(f"the transfer pinned to cycle {pinned} meets a transfer still in progress")
                        apb_free = pinned
                    elif op.kind in ("W", "R", "K"):
                        cycles = self.apb_cycles(op)
                        # A register transfer has no wait state, so a pinned one ends at a known cycle
                        if pinned is not None:
                            if op.kind == "K" or op.args[0] < REG_DETA_BASE:
                                cycles = 2
                            pinned = None
                        # A read shows the cycle of its setup phase, a write acts in its last cycle
                        when = apb_free if op.kind == "R" else apb_free + cycles - 1
                        self.apb.setdefault(when, []).append(op)
                        op.x_index = index
                        apb_free += cycles
                    elif op.kind == "Q":
                        at = start + op.args[0]
                        if apb_free > at:
                            raise CaseError(f"the APB probe at cycle {at} meets a transfer still in progress")
                        self.probes.append((at, at + op.args[1]))
                        apb_free = at + op.args[1] + 1
                    elif op.kind == "U":
                        # A table write that a reset cuts, decided in its setup cycle, the last one before the reset
                        at = start + op.args[0]
                        if not 0 <= op.args[0] < spec.XING_CYCLES:
                            raise CaseError(f"U phase {op.args[0]} is outside the crossing")
                        if apb_free > at:
                            raise CaseError(f"the write cut by a reset at cycle {at} meets a transfer still in progress")
                        self.cut_writes.append((at, at + op.args[1]))
                        self.apb.setdefault(at, []).append(op)
                        op.x_index = index
                        apb_free = at + op.args[1] + 1
                    elif op.kind == "H":
                        # A transfer whose access phase is held through a reset, answered after it
                        at = start + op.args[0]
                        if not 0 <= op.args[0] < spec.XING_CYCLES:
                            raise CaseError(f"H phase {op.args[0]} is outside the crossing")
                        if apb_free > at:
                            raise CaseError(f"the transfer held through a reset at cycle {at} meets a transfer "
                                            "still in progress")
                        release = self.held_release(at, op)
                        self.held.append((at, release))
                        self.apb.setdefault(release, []).append(op)
                        op.x_index = index
                        apb_free = release + 2
                    elif op.kind == "L":
                        self.l1a.setdefault(start + op.args[0], []).append(index)
                    elif op.kind == "T":
                        self.ready_changes[start] = op.args[0]
                    elif op.kind == "Z":
                        self.resets.append((start + op.args[1], start + op.args[1] + op.args[0]))
                    elif op.kind == "B":
                        # A strobe without link frames, inside the crossing of its X line
                        at = start + op.args[1]
                        if not 0 < op.args[1] < spec.XING_CYCLES:
                            raise CaseError(f"B phase {op.args[1]} is outside the crossing")
                        if at in self.strobes:
                            raise CaseError(f"two strobes in cycle {at}")
                        if any(other.kind == "Z" for other in pending):
                            raise CaseError(f"the strobe at cycle {at} shares its crossing with a reset")
                        if self.bare and self.bare[-1][0] >= at:
                            raise CaseError(f"the strobes of the crossing at cycle {start} are out of order")
                        self.strobes[at] = op.args[2] if len(op.args) > 2 else 0
                        self.bare.append((at, op))
                if pinned is not None:
                    raise CaseError("an A line with no transfer after it")
                pending = []
                last = start
            elif cmd.kind == "S":
                if last is None:
                    raise CaseError("a strobe step before the first crossing")
                shift += cmd.args[0]
            elif cmd.kind == "D":
                if last is not None:
                    self.tail = getattr(self, "tail", 0) + cmd.args[0]
                elif pending:
                    if any(op.kind not in ("W", "R", "K") for op in pending):
                        raise CaseError("only W, R and K may come before the leading D")
                    self.setup += pending
                    pending = []
            else:
                pending.append(cmd)
        if pending:
            raise CaseError("commands after the last crossing are not played")
        if not self.xs:
            raise CaseError("no crossing in the script")
        self.pct = self.params["ready_pct"]
        self.end = self.xs[-1][0] + spec.XING_CYCLES + getattr(self, "tail", 0)
        for first, last in self.probes:
            if not any(low <= first and last < high for low, high in self.resets):
                raise CaseError(f"the APB probe at cycle {first} is not inside a reset")
        for first, last in self.cut_writes:
            if not any(first < low <= last < high for low, high in self.resets):
                raise CaseError(f"the write at cycle {first} is not cut by a reset that starts while it is held "
                                "and outlasts it")

    def held_release(self, at, op):
        """The first cycle after the reset that cuts a transfer set up in cycle at. A register
        transfer is cut when its setup phase is in the reset. A read of the delta-eta table or the
        weight RAM waits for its row, so it is also cut when set up in the cycle before the reset."""
        addr = op.args[2]
        table = REG_DETA_BASE <= addr < REG_SPY_BASE or REG_ANOMALY_W_BASE <= addr < REG_ANOMALY_W_END
        for low, high in self.resets:
            if low <= at < high or (at == low - 1 and table and not op.args[1]):
                return high
        raise CaseError(f"the transfer held at cycle {at} is not cut by a reset")

    def apb_cycles(self, op):
        if op.kind == "K":
            return self.timing.register_cycles()
        if REG_DETA_BASE <= op.args[0] < REG_SPY_BASE or REG_ANOMALY_W_BASE <= op.args[0] < REG_ANOMALY_W_END:
            return self.timing.table_cycles()
        if op.args[0] >= REG_SPY_BASE:
            return self.timing.spy_cycles()
        return self.timing.register_cycles()

    def build_link_words(self):
        """Index the link frames by cycle; the words themselves are made when a link reads them."""
        self.first_timing_start = None
        self.x_words = {}
        self.frames = {}
        self.skews = [self.params[f"skew{link}"] for link in range(spec.NUM_LINKS)]
        self.x_faults = [cmd.faults for _, cmd in self.xs]
        starts = [start for start, _ in self.xs]
        self.isolated = [(index == 0 or start - starts[index - 1] >= spec.FRAME_WORDS)
                         and (index + 1 == len(starts) or starts[index + 1] - start >= spec.FRAME_WORDS)
                         for index, start in enumerate(starts)]
        previous = None
        for index, (start, cmd) in enumerate(self.xs):
            if self.first_timing_start is None and cmd.timing is not None and cmd.timing.any():
                self.first_timing_start = start
            for link, code in enumerate(cmd.faults):
                if code not in KNOWN_FAULTS:
                    raise CaseError(f"unknown fault code {code}")
            if previous is not None and start - previous[0] < spec.FRAME_WORDS:
                for link in range(spec.NUM_LINKS):
                    if previous[1].faults[link] != FAULT_SILENT and cmd.faults[link] != FAULT_SILENT:
                        raise CaseError(f"link {link} frames overlap at cycle {start + self.skews[link]}")
            for word in range(spec.FRAME_WORDS):
                self.x_words.setdefault(start + word, []).append((index, word))
            previous = (start, cmd)

    def link_frame(self, link, index):
        key = (link, index)
        frame = self.frames.get(key)
        if frame is None:
            # Keep the frames of recent crossings only, because a word refers to its frame by identity
            self.frames.pop((link, index - FRAME_MEMORY), None)
            start, cmd = self.xs[index]
            code = cmd.faults[link]
            timing = cmd.timing if cmd.timing is not None else NO_TIMING
            frame = LinkFrame(header_id=cmd.bcid, link_id=link, source_error=False, crc_ok=True,
                              em=cmd.em[:, link], had=cmd.had[:, link], timing=timing[:, link], x_index=index)
            if code == 1:
                frame.crc_ok = False
            elif code == 2:
                frame.header_id = cmd.bcid ^ 2
                frame.crc_ok = False
            elif code == 3:
                frame.header_id = (cmd.bcid + 2) & 0xFFF
            elif code == 4:
                frame.link_id = link ^ 1
            elif code == 5:
                frame.source_error = True
            self.frames[key] = frame
        return frame

    def link_word(self, link, t):
        """The word of a link in cycle t, or None."""
        entries = self.x_words.get(t - self.skews[link])
        if entries is None:
            return None
        if len(entries) > 1:
            entries = [entry for entry in entries if self.x_faults[entry[0]][link] != FAULT_SILENT] or entries
        index, word = entries[0]
        code = self.x_faults[index][link]
        if code == FAULT_SILENT:
            return None
        valid = not (code == 8 and word == 5) and not (code == 9 and word == 0)
        start_flag = word == 0 or (code == 7 and word == 4) or (code == 9 and word in (3, 6))
        return Word(valid, start_flag, self.link_frame(link, index), word)

    # APB
    def decode(self, addr):
        if addr in (REG_IDENT, REG_VERSION, REG_STATUS, REG_INSTANCE, REG_LINK_LOCKED, REG_ACTIVE_MENU_ID):
            return "ro"
        if addr == REG_CTRL:
            return "ctrl"
        if addr in RW_REGISTERS:
            return "rw"
        if addr in COUNTERS:
            return "counter"
        if REG_LINK_ERR_BASE <= addr < REG_LINK_ERR_BASE + 0x80 * len(spec.LINK_ERR_KINDS):
            if (addr - REG_LINK_ERR_BASE) % 0x80 < 4 * spec.NUM_LINKS:
                return "link_err"
            return None
        if SHADOW_FIRST <= addr <= SHADOW_LAST:
            return "menu" if is_menu_register(addr) else None
        if REG_DETA_BASE <= addr < REG_DETA_BASE + 0x800:
            return "deta"
        if REG_SPY_BASE <= addr < REG_SPY_BASE + 4 * SPY_WORDS:
            return "spy"
        if REG_ANOMALY_W_BASE <= addr < REG_ANOMALY_W_END:
            return "weights"
        return None

    # Busy as held in cycle t, before this cycle's accept, last word or register write
    def busy(self, t):
        if t == self.release_time:
            return True
        return (spec.DERAND_EVENTS - len(self.derand)) < self.regs["busy_threshold"]

    def status(self, t):
        busy = self.busy(t)
        spy_armed, spy_done = self.spy_status(t)
        return (int(self.phase_locked) | (int(self.bcid_locked) << 1) | (int(self.armed) << 2)
                | (int(self.in_flight(t)) << 3) | (int(spy_armed) << 4) | (int(spy_done) << 5)
                | (int(busy) << 6))

    # Latest entry of a view of (first cycle, value...) that a read in cycle t sees
    @staticmethod
    def view_at(view, t):
        return max((entry[0], order, entry) for order, entry in enumerate(view) if entry[0] <= t)[2]

    # Spy
    def spy_status(self, t):
        return self.view_at(self.spy_view, t)[1:]

    def spy_arm(self, t):
        # Reads are refused until the next capture has rewritten every word, and a capture in
        # progress is abandoned with its words partly written
        self.spy_ram = [None] * SPY_WORDS
        self.spy_view = [entry for entry in self.spy_view if entry[0] <= t] + [(t + 1, True, False)]
        self.spy_armed = True
        self.spy_arm_time = t
        self.spy_candidate = None

    def spy_decide(self, t):
        crossing, read_time = self.spy_candidate
        self.spy_candidate = None
        if crossing.bcid != self.regs["spy_bcid"]:
            return
        self.spy_armed = False
        self.spy_view.append((read_time + SPY_DONE_DELAY, False, True))
        if crossing.dont_care:
            self.spy_ram = [None] * SPY_WORDS
            return
        for row in range(spec.NUM_ROWS):
            for word in range(SPY_ROW_WORDS):
                low = (int(crossing.had[row, 2 * word]) << 8) | int(crossing.em[row, 2 * word])
                high = (int(crossing.had[row, 2 * word + 1]) << 8) | int(crossing.em[row, 2 * word + 1])
                self.spy_ram[SPY_ROW_WORDS * row + word] = low | (high << 16)
        for col in range(spec.NUM_COLS):
            self.spy_ram[SPY_TOWER_WORDS + col] = sum(int(bit) << row for row, bit in enumerate(crossing.timing[:, col]))

    def read_spy(self, addr, t):
        if self.spy_status(t)[0]:
            return 0, 1
        value = self.spy_ram[(addr - REG_SPY_BASE) // 4]
        if value is None:
            raise CaseError(f"read of spy word {addr:#06x} at cycle {t}, which holds no defined capture")
        return value, 0

    def read_register(self, addr, t):
        kind = self.decode(addr)
        if kind is None:
            return 0, 1
        if kind == "spy":
            return self.read_spy(addr, t)
        if kind == "deta":
            offset = addr - REG_DETA_BASE
            bank, row, word = offset // 0x400, (offset % 0x400) // 0x20, (offset % 0x20) // 4
            values = self.deta[bank][row][4 * word:4 * word + 4]
            if any(value is None for value in values):
                raise CaseError(f"read of an unwritten delta-eta entry at {addr:#06x}")
            return sum(value << (8 * j) for j, value in enumerate(values)), 0
        if kind == "weights":
            return self.read_weight_word(addr), 0
        value = {
            REG_IDENT: spec.IDENT_VALUE,
            REG_VERSION: spec.VERSION_VALUE,
            REG_CTRL: 0,
            REG_INSTANCE: self.params["instance"],
            REG_ACTIVE_MENU_ID: self.builder_menu_id,
        }.get(addr)
        if addr == REG_STATUS:
            value = self.status(t)
        elif addr == REG_LINK_LOCKED:
            value = self.link_locked(t)
        elif kind == "rw":
            value = self.regs[RW_REGISTERS[addr][0]]
        elif kind == "counter":
            value = self.counters[COUNTERS[addr]]
            if value is None:
                raise CaseError(f"read of {COUNTERS[addr]} at cycle {t}, which counts a frame with undefined content")
        elif kind == "link_err":
            offset = addr - REG_LINK_ERR_BASE
            value = self.link_errors[offset // 0x80][(offset % 0x80) // 4]
        elif kind == "menu":
            value = self.shadow.read(addr)
        return value, 0

    def read_alternative(self, addr):
        """The other value that a table word left undecided by a reset may read, or None."""
        kind = self.decode(addr)
        if kind == "deta":
            offset = addr - REG_DETA_BASE
            bank, row, word = offset // 0x400, (offset % 0x400) // 0x20, (offset % 0x20) // 4
            entries = range(4 * word, 4 * word + 4)
            if not any((bank, row, entry) in self.deta_alt for entry in entries):
                return None
            return sum(self.deta_alt.get((bank, row, entry), self.deta[bank][row][entry]) << (8 * j)
                       for j, entry in enumerate(entries))
        if kind == "weights":
            bank, row, word = self.weight_place(addr)
            places = [spec.anomaly_w_byte(row, word, byte) for byte in range(4)]
            if not any(self.weight_either[bank, unit, region] for unit, region in places):
                return None
            value = 0
            for byte, (unit, region) in enumerate(places):
                source = self.weight_alt if self.weight_either[bank, unit, region] else self.weight_ram
                value |= (int(source[bank, unit, region]) & 0xFF) << (8 * byte)
            return value
        return None

    def write_register(self, addr, data, strb, t, cut=False):
        """Apply one write; return 1 when it is refused. A write cut by a reset leaves each byte it
        would change undecided between its old and its new value."""
        kind = self.decode(addr)
        if cut and kind not in ("deta", "weights"):
            raise CaseError(f"the write at {addr:#06x} cut by a reset is not to the delta-eta table or the weight RAM")
        if kind in (None, "ro", "counter", "link_err", "spy"):
            return 1
        if kind == "deta":
            offset = addr - REG_DETA_BASE
            bank, row, word = offset // 0x400, (offset % 0x400) // 0x20, (offset % 0x20) // 4
            if bank == self.builder_bank or bank == self.pipeline_bank() or \
                    (self.switch_busy(t) and bank == self.shadow.olr_bank):
                return 1
            if cut and any((bank, row, entry) in self.deta_alt for entry in range(4 * word, 4 * word + 4)):
                raise CaseError(f"the delta-eta write {addr:#06x} cut at cycle {t} meets a word that an earlier "
                                "reset left undecided")
            for j in range(4):
                if (strb >> j) & 1:
                    entry = 4 * word + j
                    value = (data >> (8 * j)) & 0xFF
                    if not cut:
                        self.deta[bank][row][entry] = value
                        self.deta_alt.pop((bank, row, entry), None)
                    elif self.deta[bank][row][entry] != value:
                        self.deta_alt[(bank, row, entry)] = value
            return 0
        if kind == "weights":
            return self.write_weight_word(addr, data, strb, t, cut)
        if strb != 0xF:
            return 1
        if kind == "rw":
            name, mask, low, high = RW_REGISTERS[addr]
            value = data & mask
            if not low <= value <= high:
                return 1
            if name == "align_delay":
                for crossing in self.unread:
                    crossing.dont_care = True
            if name == "link_enable":
                self.enable_changes.append(value)
            self.regs[name] = value
            return 0
        if kind == "menu":
            if self.switch_busy(t):
                return 1
            trial = self.shadow.copy()
            if not trial.write(addr, data):
                return 1
            self.shadow = trial
            return 0
        if kind == "ctrl":
            if data & CTRL_MENU_ARM and self.switch_busy(t):
                return 1
            if data & CTRL_SPY_ARM:
                self.spy_arm(t)
            if data & CTRL_RESYNC:
                self.phase_locked = False
                self.bcid_locked = False
                self.resync_time = t
                for link in range(spec.NUM_LINKS):
                    self.unlock(link, t)
            if data & CTRL_REALIGN:
                for link in range(spec.NUM_LINKS):
                    self.unlock(link, t)
            if data & CTRL_MENU_ARM:
                self.armed = True
                self.arm_time = t
            if data & CTRL_COUNTER_CLEAR:
                self.clear_pending = True
            return 0
        raise AssertionError(kind)

    # Weight RAM
    @staticmethod
    def weight_place(addr):
        offset = addr - REG_ANOMALY_W_BASE
        bank = offset // spec.ANOMALY_W_BANK_STRIDE
        row = (offset % spec.ANOMALY_W_BANK_STRIDE) // spec.ANOMALY_W_ROW_STRIDE
        return bank, row, (offset % spec.ANOMALY_W_ROW_STRIDE) // 4

    def read_weight_word(self, addr):
        bank, row, word = self.weight_place(addr)
        value = 0
        for byte in range(4):
            unit, region = spec.anomaly_w_byte(row, word, byte)
            if not self.weight_written[bank, unit, region]:
                raise CaseError(f"read of weight word {addr:#06x}, whose byte {byte} was never written and reads "
                                "unknown bits")
            value |= (int(self.weight_ram[bank, unit, region]) & 0xFF) << (8 * byte)
        return value

    def write_weight_word(self, addr, data, strb, t, cut=False):
        bank, row, word = self.weight_place(addr)
        if bank == self.active.anomaly_bank or (self.switch_busy(t) and bank == self.shadow.anomaly_bank):
            return 1
        if self.weight_switch is not None:
            switch_time, old_bank = self.weight_switch
            if bank == old_bank and switch_time <= t <= switch_time + WEIGHT_SWITCH_MARGIN:
                raise CaseError(f"weight write {addr:#06x} at cycle {t} meets the switch away from bank {bank} "
                                f"at cycle {switch_time}, while earlier crossings may still read it")

        places = [spec.anomaly_w_byte(row, word, byte) for byte in range(4)]
        if cut and any(self.weight_either[bank, unit, region] for unit, region in places):
            raise CaseError(f"the weight write {addr:#06x} cut at cycle {t} meets a word that an earlier reset "
                            "left undecided")

        # Copy on write, so that every crossing keeps the RAM it was read with
        self.weight_ram = self.weight_ram.copy()
        self.weight_written = self.weight_written.copy()
        self.weight_alt = self.weight_alt.copy()
        self.weight_either = self.weight_either.copy()
        for byte, (unit, region) in enumerate(places):
            if not (strb >> byte) & 1:
                continue
            value = spec.signed(data >> (8 * byte), spec.ANOMALY_WEIGHT_BITS)
            if not cut:
                self.weight_ram[bank, unit, region] = value
                self.weight_written[bank, unit, region] = True
                self.weight_either[bank, unit, region] = False
            elif not self.weight_written[bank, unit, region] or self.weight_ram[bank, unit, region] != value:
                self.weight_alt[bank, unit, region] = value
                self.weight_either[bank, unit, region] = True
        return 0

    def pipeline_bank(self):
        return self.active.olr_bank

    def apb_op(self, op, t):
        if op.kind == "K":
            err = self.write_register(REG_CTRL, CTRL_MENU_ARM, 0xF, t)
            if err:
                raise CaseError(f"MENU_ARM at cycle {t} is refused, but K expects no error")
            return
        if op.kind == "U":
            op.result = [self.write_register(op.args[2] & 0xFFFC, op.args[3], op.args[4], t, cut=True)]
            return
        if op.kind == "H":
            op.result = self.held_answer(op, t)
            return
        addr = op.args[0] & 0xFFFC
        if op.kind == "W":
            op.result = [self.write_register(addr, op.args[1], op.args[2], t)]
        else:
            value, err = self.read_register(addr, t)
            op.result = [value, err, None if err else self.read_alternative(addr)]

    def held_answer(self, op, t):
        """Answer an access phase that the port sees in cycle t without its setup phase: refused in
        the next cycle, reading zero and writing nothing. Give the read value, the error and the
        wait states from the access phase after the setup."""
        if t != self.release_time:
            raise CaseError(f"the transfer held through a reset is seen at cycle {t}, not in the first cycle after it")
        return [0, 1, t + 1 - (self.held_setup(op) + 1)]

    def held_setup(self, op):
        start = self.xs[op.x_index][0]
        return start + op.args[0]

    # Links
    def unlock(self, link, t, view_delay=1):
        self.links[link] = LinkState()
        self.locked_view[link].append((t + view_delay, 0))
        self.discards.add(link)

    # Drop what a link stored before its boundary, after the read side has used this cycle
    def discard(self):
        for link in self.discards:
            self.stored[link] = {}
            self.slots[link] = {}
        self.discards = set()

    def apply_enable(self, t):
        for value in self.enable_changes:
            for link in range(spec.NUM_LINKS):
                if not (value >> link) & 1 and (self.link_enabled >> link) & 1:
                    self.unlock(link, t, DISABLE_LOCK_VIEW)
            self.link_enabled = value
        self.enable_changes = []

    def link_locked(self, t):
        return sum(self.view_at(view, t)[1] << link for link, view in enumerate(self.locked_view))

    def count_link(self, kind, link):
        index = spec.LINK_ERR_KINDS.index(kind)
        self.link_errors[index][link] = min(spec.LINK_COUNTER_MAX, self.link_errors[index][link] + 1)

    def count_link_later(self, t, kind, link):
        self.schedule(t, lambda: self.count_link(kind, link))

    def try_attempt(self, link, word, t):
        state = self.links[link]
        crossing = self.current
        if crossing is None or not self.bcid_locked or not (self.link_enabled >> link) & 1:
            return
        frame = word.frame
        lag = (crossing.bcid - frame.header_id) % self.regs["orbit_length"]
        if frame.link_id != link or frame.source_error or lag > spec.LINK_LAG_MAX:
            return
        state.mode = "attempt"
        state.attempt_start = t
        state.attempt_crossing = crossing
        state.attempt_lag = lag
        state.attempt_frame = frame
        self.skip_clean_words(link, state, word, t)

    # The payload words of a frame without a payload fault change nothing until the trailer
    def skip_clean_words(self, link, state, word, t):
        index = word.frame.x_index
        if word.index == 0 and self.isolated[index] and self.x_faults[index][link] in CLEAN_FAULTS:
            state.skip_until = t + spec.FRAME_WORDS - 1

    def store(self, link, target, frame, good, t):
        if target < self.epoch_first:
            raise CaseError(f"link {link} stores a frame for crossing {target}, before the phase locked")
        self.stored[link][target] = (good, t, frame)

    def link_cycle(self, link, t):
        state = self.links[link]
        word = self.link_word(link, t)
        valid = word is not None and word.valid
        start = word is not None and word.start
        enabled = (self.link_enabled >> link) & 1

        if state.mode == "attempt":
            offset = t - state.attempt_start
            ok = valid and not start and word.frame is state.attempt_frame and word.index == offset
            if ok and offset == spec.FRAME_WORDS - 1:
                if word.frame.crc_ok:
                    crossing = state.attempt_crossing
                    state.mode = "locked"
                    state.phase = state.attempt_start - crossing.start
                    state.lag = state.attempt_lag
                    target = crossing.index - state.lag
                    self.occupy(link, target)
                    self.store(link, target, word.frame, True, t)
                    self.locked_view[link].append((state.attempt_start + spec.FRAME_WORDS + 1, 1))
                else:
                    state.mode = "unlocked"
                return
            if ok:
                return
            state.mode = "unlocked"

        if state.mode == "unlocked":
            if valid and start and self.phase_locked:
                self.try_attempt(link, word, t)
            return

        if not enabled:
            return
        crossing = self.current
        at_phase = crossing is not None and t == crossing.start + state.phase
        if state.frame_start is not None:
            offset = t - state.frame_start
            if not valid or start or word.frame is not state.frame_data or word.index != offset:
                state.frame_errors.add("FRAMING")
            if offset == spec.FRAME_WORDS - 1:
                if valid and word.frame is state.frame_data and not word.frame.crc_ok:
                    state.frame_errors.add("CRC")
                for kind in state.frame_errors:
                    self.count_link_later(t + TRAILER_DELAY, kind, link)
                self.store(link, state.frame_target, state.frame_data, not state.frame_errors, t)
                state.frame_start = None
            return
        if at_phase:
            state.expected = t
            target = crossing.index - state.lag
            if valid and start:
                frame = word.frame
                errors = set()
                if frame.header_id != (crossing.bcid - state.lag) % self.regs["orbit_length"]:
                    errors.add("BCID")
                if frame.link_id != link:
                    errors.add("LINK_ID")
                if frame.source_error:
                    errors.add("SOURCE")
                if word.index != 0:
                    errors.add("FRAMING")
                if not self.occupy(link, target):
                    errors.add("OVERFLOW")
                state.frame_start = t
                state.frame_target = target
                state.frame_errors = errors
                state.frame_data = frame
                self.skip_clean_words(link, state, word, t)
            else:
                self.count_link_later(t + MISSING_DELAY, "MISSING", link)
            return

        # Count only the first stray start after a missing header
        if valid and start and (state.expected is None or state.stray_counted != state.expected):
            state.stray_counted = state.expected
            self.count_link_later(t + STRAY_DELAY, "FRAMING", link)

    def occupy(self, link, target):
        slot = target % spec.SLOTS
        holder = self.slots[link].get(slot)
        if holder is not None and holder != target:
            self.notes.append(f"link {link} overflows slot {slot}")
            return False
        self.slots[link][slot] = target
        return True

    # Crossings
    def start_crossing(self, t, bc0):
        previous = self.current
        first = previous is None or previous.epoch != self.epoch
        if first:
            bcid = 0
            seq = 0
            self.epoch_first = self.next_index
        else:
            bcid = (previous.bcid + 1) % self.regs["orbit_length"]
            seq = previous.seq + 1
        if bc0:
            if not self.bcid_locked:
                self.bcid_locked = True
                bcid = 0
            elif bcid != 0:
                self.count_later(t + 1, "BC0_ERRORS")
        crossing = Crossing(index=self.next_index, epoch=self.epoch, seq=seq, start=t, bcid=bcid,
                            bcid_locked=self.bcid_locked, read_time=None, frame_time=None)
        self.next_index += 1
        self.crossings.append(crossing)
        self.by_index[crossing.index] = crossing
        self.unread.append(crossing)
        self.current = crossing
        self.last_start = t
        self.next_start = t + spec.XING_CYCLES

    # Free every link's slot of a crossing lost to a short lock, without reading its towers
    def skip_crossing(self, crossing, t):
        self.unread.remove(crossing)
        crossing.lost = True
        for link in range(spec.NUM_LINKS):
            self.stored[link].pop(crossing.index, None)
            if self.slots[link].get(crossing.index % spec.SLOTS) == crossing.index:
                del self.slots[link][crossing.index % spec.SLOTS]
        if self.armed and crossing.bcid == 0 and crossing.bcid_locked and t > self.arm_time:
            raise CaseError(f"an armed menu switch meets crossing ID 0 lost to a short lock at cycle {t}")
        if self.spy_armed and self.spy_candidate is None and t > self.spy_arm_time:
            raise CaseError(f"an armed spy meets a crossing lost to a short lock at cycle {t}")

    def read_crossing(self, crossing, t):
        self.unread.remove(crossing)
        crossing.read_done = True
        crossing.read_time = t
        crossing.frame_time = t + spec.FRAME_OFFSET
        frames = []
        bad = 0
        for link in range(spec.NUM_LINKS):
            entry = self.stored[link].pop(crossing.index, None)
            if self.slots[link].get(crossing.index % spec.SLOTS) == crossing.index:
                del self.slots[link][crossing.index % spec.SLOTS]
            good = entry is not None and entry[0] and entry[1] <= t - 2 and (self.link_enabled >> link) & 1
            frames.append(entry[2] if good else None)
            if not good:
                bad |= 1 << link

        # Take the script's arrays whole when every link brings the frame of one X line
        sources = {frame.x_index for frame in frames if frame is not None}
        if not bad and len(sources) == 1:
            cmd = self.xs[sources.pop()][1]
            em, had = cmd.em, cmd.had
            timing = cmd.timing if cmd.timing is not None else NO_TIMING
        else:
            em = np.zeros((spec.NUM_ROWS, spec.NUM_COLS), dtype=np.int64)
            had = np.zeros_like(em)
            timing = np.zeros_like(em)
            for link, frame in enumerate(frames):
                if frame is not None:
                    em[:, link] = frame.em
                    had[:, link] = frame.had
                    timing[:, link] = frame.timing
        crossing.em, crossing.had, crossing.timing, crossing.bad_links = em, had, timing, bad
        if self.spy_armed and self.spy_candidate is None and t > self.spy_arm_time:
            self.spy_candidate = (crossing, t)

        # Menu switch
        previous_menu = self.active
        if self.armed and crossing.bcid == 0 and crossing.bcid_locked and t > self.arm_time:
            self.armed = False
            self.active = self.shadow.copy()
            crossing.menu_switch = True
            self.in_flight_until = crossing.frame_time + spec.FRAME_BEATS - 1
            self.switch_crossing = crossing
            if self.active.anomaly_bank != previous_menu.anomaly_bank:
                self.weight_switch = (t, previous_menu.anomaly_bank)
        crossing.menu = self.active
        crossing.weight_ram = (self.weight_ram, self.weight_written)
        if self.active.anomaly_enable:
            bank = self.active.anomaly_bank
            if not self.weight_written[bank].all():
                raise CaseError(f"crossing {crossing.seq} uses weight bank {bank} before every word is written")
            if self.weight_either[bank].any():
                raise CaseError(f"crossing {crossing.seq} uses weight bank {bank} with a word that a reset left "
                                "undecided")
            crossing.weights = self.weight_ram[bank]
        bank = self.active.olr_bank
        if self.active.olr_enable:
            rows = self.deta[bank]
            if any(value is None for row in rows for value in row):
                raise CaseError(f"crossing {crossing.seq} uses delta-eta bank {bank} before it is written")
            if any(key[0] == bank for key in self.deta_alt):
                raise CaseError(f"crossing {crossing.seq} uses delta-eta bank {bank} with a word that a reset left "
                                "undecided")
            crossing.deta = [list(row) for row in rows]

    def compute(self, crossing):
        beat_nine = crossing.frame_time + MONITOR_BEAT
        if crossing.dont_care:
            # A frame of undefined content can reject towers only once some link has sent a timing bit
            if self.first_timing_start is not None and self.first_timing_start <= crossing.read_time:
                self.schedule(beat_nine, lambda: self.counters.update(OOT_REJECTED=None))
            if crossing.menu.lrj_merge:
                self.schedule(beat_nine, lambda: self.counters.update({name: None for name in ABSENT_COUNTERS}))
            if crossing.menu.anomaly_enable:
                self.schedule(beat_nine, lambda: self.counters.update(ANOMALY_COUNT=None))
            for lead in (spec.NB_JET_LEAD, spec.NB_PIECE_LEAD):
                self.send(crossing.frame_time - lead, None)
            return
        instance = self.params["instance"]
        key = (crossing.em.tobytes(), crossing.had.tobytes(), crossing.timing.tobytes(), crossing.bad_links,
               menu_key(crossing.menu), None if crossing.deta is None else str(crossing.deta), instance,
               None if crossing.weights is None else crossing.weights.tobytes())
        result = TRIGGER_CACHE.get(key)
        if result is None:
            result = fixed.run(crossing.em, crossing.had, crossing.menu, instance,
                               crossing.bad_links, crossing.deta, timing=crossing.timing, weights=crossing.weights)
            if len(TRIGGER_CACHE) > 4096:
                TRIGGER_CACHE.clear()
            TRIGGER_CACHE[key] = result
        crossing.result = result
        check = check_word(crossing.menu)
        crossing.words = fixed.neighbour_words(result, crossing.bcid, check)
        for lead, word in ((spec.NB_JET_LEAD, 0), (spec.NB_PIECE_LEAD, 1)):
            self.send(crossing.frame_time - lead, tuple(crossing.words[side][word] for side in SIDES))

        # Sample the neighbours once every instance has passed the cycle of the piece word
        if self.inputs is not None:
            self.schedule(crossing.frame_time - spec.NB_PIECE_LEAD + 1,
                          lambda: self.finish_crossing(crossing, self.inputs(crossing)))

    def send(self, t, words):
        if t in self.outputs_by_cycle:
            # Only frames of undefined content, after an ALIGN_DELAY write under traffic, can meet
            if words is not None and self.outputs_by_cycle[t] is not None:
                raise CaseError(f"two neighbour words fall in cycle {t}")
            words = None
        self.outputs_by_cycle[t] = words

    def finish_crossing(self, crossing, inputs):
        menu = crossing.menu
        instance = self.params["instance"]
        undefined = any(word is None for side in inputs for word in side)
        if undefined and menu.lrj_merge:
            raise CaseError(f"crossing {crossing.seq} samples a neighbour word of undefined content")

        # Inputs are ignored with merging off, so an undefined word is driven as zero
        crossing.sampled = tuple(tuple(side) for side in inputs)
        crossing.inputs = tuple(tuple(word or 0 for word in side) for side in inputs)
        result = crossing.result
        absent = (False, False)
        if menu.lrj_merge:
            check = check_word(menu)
            taken = [fixed.word_taken(jet_word, piece_word, crossing.bcid, check)
                     for jet_word, piece_word in crossing.inputs]
            sent = [fixed.word_pieces(*crossing.inputs[side]) if taken[side] else None for side in SIDES]
            result = fixed.merge(result, menu, instance, sent[spec.SIDE_LOW], sent[spec.SIDE_HIGH])
            absent = (not taken[spec.SIDE_LOW], not taken[spec.SIDE_HIGH])
        crossing.result = result
        crossing.absent = absent
        crossing.beats = fixed.frame_beats(result, crossing.bcid, instance, menu.menu_id,
                                           crossing.bad_links, crossing.bcid_locked, crossing.menu_switch,
                                           crossing.seq, absent)
        rejected = (crossing.beats[MONITOR_BEAT] >> REJECTED_LSB) & REJECTED_MASK
        beat_nine = crossing.frame_time + MONITOR_BEAT
        self.schedule(beat_nine, lambda: self.count("OOT_REJECTED", rejected))
        for side, name in zip(SIDES, ABSENT_COUNTERS):
            if absent[side]:
                self.schedule(beat_nine, lambda name=name: self.count(name))
        if result.anomaly.flag:
            self.schedule(beat_nine, lambda: self.count("ANOMALY_COUNT"))

    def count(self, name, amount=1):
        if self.counters[name] is not None:
            self.counters[name] = min(spec.COUNTER_MAX, self.counters[name] + amount)

    def schedule(self, t, action):
        self.scheduled.setdefault(t, []).append(action)

    def count_later(self, t, name):
        self.schedule(t, lambda: self.count(name))

    # Readout
    def accept(self, t):
        crossing = self.current
        if crossing is None or not self.phase_locked:
            return
        slot = (crossing.seq - self.regs["l1_latency"]) % spec.LATBUF_XINGS
        floor = self.release_time if self.release_time is not None else 0
        event = None
        if len(self.derand) < spec.DERAND_EVENTS and crossing.index not in self.taken:
            self.taken.add(crossing.index)
            event = Event(number=None, target=None, dropped=self.pending_drop, accept_time=t, slot=slot, floor=floor)
            self.pending_drop = False
            self.derand.append(event)
            self.events.append(event)
            self.occupancy_max = max(self.occupancy_max, len(self.derand))
        else:
            self.count_later(t + 1, "L1A_DROPPED")
            self.dropped_total += 1
            self.pending_drop = True

        # Number the event with the count it finds in the cycle in which it is counted
        def counted():
            if event is not None:
                event.number = self.counters["L1A_COUNT"]
            self.count("L1A_COUNT")
        self.schedule(t + 1, counted)

    def readout_cycle(self, t):
        if not self.derand:
            return
        event = self.derand[0]
        if t < event.accept_time + self.timing.event_latency():
            return
        if self.params["ready_pattern"]:
            if not pattern_ready(self.params["seed"], t, self.pct):
                return
            if self.timing.slow and self.last_word_time is not None and t < self.last_word_time + PATTERN_SLOW_GAP:
                return
        elif not self.timing.ready(t, self.pct):
            return
        self.last_word_time = t
        event.sent += 1
        if event.sent == spec.EVENT_WORDS:
            event.done_time = t
            self.derand.pop(0)
            self.count("EVENT_COUNT")

    # Main loop
    def start(self):
        self.build_schedule()
        self.build_link_words()
        self.crossings = []
        self.by_index = {}
        self.events = []
        self.next_index = 0
        self.epoch = 0
        self.next_start = None
        self.clear_pending = False
        self.switch_crossing = None
        self.release_time = None
        self.reset_windows = sorted(self.resets)
        for op in self.setup:
            self.apb_op(op, SETUP_TIME)

    def in_reset(self, t):
        return any(low <= t < high for low, high in self.reset_windows)

    def running(self, t):
        return t < self.end or (self.derand and t < self.end + DRAIN_LIMIT)

    def step(self, t):
        if self.in_reset(t):
            if not self.in_reset(t - 1):
                self.enter_reset(t)
        else:
            if self.in_reset(t - 1):
                self.release_time = t
            self.cycle(t)

    def finish(self, words=None):
        """End the run; words are the sampled inputs of the listed crossings when they are finished
        after the run."""
        for crossing in self.crossings:
            if crossing.frame_time is None or crossing.frame_time >= self.end:
                crossing.lost = True
        listed = self.shown()
        if self.inputs is None:
            if words is None or len(words) != len(listed):
                raise CaseError(f"{len(listed)} crossings with a frame, {0 if words is None else len(words)} "
                                "lines of neighbour words")
            for crossing, inputs in zip(listed, words):
                if crossing.dont_care:
                    crossing.inputs = inputs
                    crossing.sampled = inputs
                else:
                    self.finish_crossing(crossing, inputs)
        else:
            # A frame of undefined content is driven with zero for a neighbour word of undefined content
            for crossing in listed:
                if crossing.dont_care:
                    crossing.sampled = tuple(tuple(side) for side in self.inputs(crossing))
                    crossing.inputs = tuple(tuple(word or 0 for word in side) for side in crossing.sampled)
        if self.regs["align_delay"] != self.params["align_delay"]:
            raise CaseError("P align_delay differs from the programmed ALIGN_DELAY")
        self.assign_sequence()
        return self.prediction()

    def run(self, words=None):
        self.start()
        t = 0
        while self.running(t):
            self.step(t)
            t += 1
        return self.finish(words)

    def listed(self):
        """Crossings that have a frame, in frame order."""
        return sorted((c for c in self.crossings if not c.lost), key=lambda c: c.frame_time)

    def shown(self):
        """Crossings that have a frame, whole or cut by a reset, in frame order."""
        return sorted((c for c in self.crossings if not c.lost or c.reset_beat is not None),
                      key=lambda c: c.frame_time)

    # Words on the neighbour outputs in cycle t, None when their content is not defined
    def outputs(self, t):
        return self.outputs_by_cycle.get(t, (0, 0))

    def assign_sequence(self):
        starts = {crossing.start: crossing for crossing in self.crossings}
        for start, cmd in self.xs + self.bare:
            cmd.dut_seq = 0
            if any(low <= start < high for low, high in self.resets):
                continue

            # Give the sequence number only to a strobe that starts a crossing. The testbench opens
            # a lock at sequence 0, so a stray strobe inside the first crossing of a lock, or one in
            # the access cycle of a resync, must not carry it.
            crossing = starts.get(start)
            cmd.dut_seq = None if crossing is None else crossing.seq

    def enter_reset(self, t):
        # The neighbour outputs are flops, so a word due in the first cycle of the reset is still sent
        for cycle in [cycle for cycle in self.outputs_by_cycle if cycle > t]:
            del self.outputs_by_cycle[cycle]
        for crossing in self.crossings:
            if crossing.frame_time is None or crossing.frame_time > t:
                crossing.lost = True

            # The ports follow the reset from the edge that samples it low, so the beat due in its
            # first cycle is still driven and the frame stops after it
            elif t < crossing.frame_time + spec.FRAME_BEATS:
                crossing.lost = True
                crossing.reset_beat = t - crossing.frame_time
        for event in self.derand:
            raise CaseError(f"event {event.number} is still in the derandomizer at the reset at cycle {t}")
        self.reset_state()
        self.current = None
        self.epoch += 1

    def cycle(self, t):
        if t in self.ready_changes:
            self.pct = self.ready_changes[t]
        busy = self.busy(t)
        if self.in_flight_until is not None and t == self.in_flight_until + 1:
            self.builder_menu_id = self.active.menu_id
            self.builder_bank = self.active.olr_bank
        if self.in_flight_until is not None and t > self.in_flight_until:
            self.in_flight_until = None

        # Compare the capture's crossing ID with SPY_BCID as held in this cycle
        if self.spy_candidate is not None and t == self.spy_candidate[1] + SPY_DECIDE:
            self.spy_decide(t)

        for op in self.apb.get(t, []):
            self.apb_op(op, t)
        for action in self.scheduled.pop(t, []):
            action()

        # Crossing timing
        strobe = t in self.strobes
        bc0 = strobe and self.strobes[t]
        if self.phase_locked:
            if t == self.next_start:
                self.start_crossing(t, bc0)
                self.last_read_start = t
            else:
                if strobe:
                    self.count_later(t + 1, "STROBE_ERRORS")
                if bc0:
                    self.count_later(t + 1, "BC0_ERRORS")
        elif strobe and (self.resync_time is None or t > self.resync_time):
            gap = None if self.last_read_start is None else t - self.last_read_start
            self.phase_locked = True
            self.locks_since_reset += 1
            self.epoch += 1
            self.start_crossing(t, bc0)

            # A lock that starts less than a crossing after the last crossing read loses its first
            # crossing. A lost crossing is never read, so the next lock counts from the one before it.
            if gap is not None and gap < spec.XING_CYCLES:
                self.current.short = True
                self.notes.append(f"a lock {gap} cycles after the last crossing start loses its first crossing")
            else:
                self.last_read_start = t
        if self.current is not None and t >= self.current.start + spec.XING_CYCLES:
            self.current = None if not self.phase_locked else self.current

        links, skews, x_words = self.links, self.skews, self.x_words
        for link in range(spec.NUM_LINKS):
            state = links[link]
            skip = state.skip_until
            if skip is not None and t < skip:
                continue
            if state.mode != "unlocked" or (t - skews[link]) in x_words:
                self.link_cycle(link, t)

        for crossing in list(self.unread):
            due = crossing.start + self.regs["align_delay"]
            if due < t:
                raise CaseError(f"crossing {crossing.seq} is never read after the ALIGN_DELAY change")
            if due == t and crossing.short:
                self.skip_crossing(crossing, t)
            elif due == t:
                self.read_crossing(crossing, t)
                self.compute(crossing)

        for _ in self.l1a.get(t, []):
            self.accept(t)
        self.readout_cycle(t)
        if busy and t != self.release_time:
            self.count("BUSY_CYCLES")
        self.apply_enable(t)
        self.discard()
        if self.clear_pending:
            for name in self.counters:
                self.counters[name] = 0
            self.link_errors = [[0] * spec.NUM_LINKS for _ in spec.LINK_ERR_KINDS]
            self.clear_pending = False

    def lock_numbers(self):
        """Number the locks since the start of the run from 0, in the order they opened."""
        numbers = {}
        for crossing in self.crossings:
            numbers.setdefault(crossing.epoch, len(numbers))
        return numbers

    # The latency buffer is written in the cycles of beats 0, 2, 4, 6 and 8 of every frame and
    # copied in the others, five cycles an event, in accept order from cycle a + 4 on
    def decide_events(self):
        frames = [c for c in self.shown() if c.frame_time is not None]
        written = set()
        for crossing in frames:
            sent = spec.FRAME_BEATS if not crossing.lost else crossing.reset_beat + 1
            written.update(crossing.frame_time + beat for beat in range(0, sent, 2))
        by_slot = {}
        for crossing in frames:
            by_slot.setdefault(crossing.seq % spec.LATBUF_XINGS, []).append(crossing)
        last_copy = None
        for event in self.events:
            start = event.accept_time + EVENT_COPY_LEAD
            if last_copy is not None:
                start = max(start, last_copy + 1)
            while start in written:
                start += 1
            event.copy_start = start
            cycle, copied = start, 1
            while copied < EVENT_COPY_CYCLES:
                cycle += 1
                copied += cycle not in written
            last_copy = cycle

            # Take the slot's last frame that began before the copy, written since the last reset
            held = [c for c in by_slot.get(event.slot, []) if event.floor <= c.frame_time < start]
            if not held:
                event.zero = True
                continue
            event.target = max(held, key=lambda c: c.frame_time)
            if event.target.lost:
                raise CaseError(f"event {event.number} copies slot {event.slot}, whose last frame a reset cut")

    def prediction(self):
        self.decide_events()
        outputs = Outputs()
        locks = self.lock_numbers()
        for crossing in self.shown():
            lock = locks[crossing.epoch]
            if crossing.beats is None and not crossing.dont_care:
                raise CaseError(f"crossing {crossing.seq} has a frame but was never finished")
            if crossing.dont_care or crossing.beats is None:
                beats = [None] * spec.FRAME_BEATS
                words = None
            else:
                beats = list(crossing.beats)
                words = tuple(crossing.words[side][kind] for side in SIDES for kind in (0, 1))

            # A frame that a reset cuts keeps the beats sent up to the one due in its first cycle
            if crossing.lost:
                sent = crossing.reset_beat + 1
                if beats[0] is not None:
                    beats = beats[:sent] + [None] * (spec.FRAME_BEATS - sent)
                outputs.cut.append(CutLine(crossing.seq, sent, beats, lock=lock))
            else:
                outputs.frames.append(FrameLine(crossing.seq, beats, lock=lock))

            # An input word of undefined content is written as unknown
            sampled = crossing.sampled if crossing.sampled is not None else crossing.inputs
            inputs = tuple(word for side in sampled for word in side)
            outputs.neighbours.append(NeighbourLine(crossing.seq, inputs, words))
        for event in self.events:
            if event.done_time is None:
                raise CaseError(f"event {event.number} is not sent before the end")
            if event.zero:
                outputs.events.append(fixed.event_words(event.number, 0, self.params["instance"], event.dropped,
                                                        [0] * spec.FRAME_BEATS))
                continue
            if event.target.dont_care or event.target.beats is None:
                raise CaseError(f"event {event.number} accepts a crossing with undefined content")
            outputs.events.append(fixed.event_words(event.number, event.target.bcid, self.params["instance"],
                                                    event.dropped, event.target.beats))
        outputs.figures["frames"] = len(outputs.frames)
        outputs.figures["events"] = len(outputs.events)
        outputs.figures["locks"] = len(locks)
        outputs.figures["cut"] = len(outputs.cut)
        if self.params["busy_check"]:
            outputs.figures["dropped"] = self.dropped_total
        return Prediction(outputs=outputs, crossings=self.crossings, commands=self.commands,
                          link_errors=self.link_errors, counters=self.counters, notes=self.notes,
                          occupancy_max=self.occupancy_max, events=self.events)


def play(commands, slow=False, inputs=no_neighbours, words=None):
    for cmd in commands:
        cmd.result = None
    return Player(commands, Timing(slow=slow), inputs).run(words)


def replay(commands, neighbours):
    """Play a script with the neighbour inputs of neighbour.txt, line by line."""
    words = [((line.inputs[0], line.inputs[1]), (line.inputs[2], line.inputs[3])) for line in neighbours]
    return play(commands, inputs=None, words=words)


SIDES = (spec.SIDE_LOW, spec.SIDE_HIGH)

# Results of identical crossings, shared by every instance and every replay
TRIGGER_CACHE = {}
_MENU_KEYS = {}


def menu_key(menu):
    """Contents of a menu as a hashable key, remembered for the menu object."""
    entry = _MENU_KEYS.get(id(menu))
    if entry is None or entry[0] is not menu:
        if len(_MENU_KEYS) > 4096:
            _MENU_KEYS.clear()
        entry = (menu, repr(sorted(vars(menu).items())))
        _MENU_KEYS[id(menu)] = entry
    return entry[1]


_CHECK_WORDS = {}


def check_word(menu):
    key = menu_key(menu)
    if key not in _CHECK_WORDS:
        _CHECK_WORDS[key] = menu.check_word()
    return _CHECK_WORDS[key]

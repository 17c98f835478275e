# Vector file reading and writing

from dataclasses import dataclass, field

import numpy as np

from . import spec

# Sequence field of an X line whose strobe lies in no crossing
NO_SEQUENCE = "-"
PARAM_NAMES = ("instance", "align_delay", "ready_pct", "seed", "ready_pattern", "busy_check") + tuple(f"skew{i}" for i in range(spec.NUM_LINKS))


@dataclass
class Command:
    kind: str
    args: list = field(default_factory=list)
    em: np.ndarray = None
    had: np.ndarray = None
    timing: np.ndarray = None
    comment: str = ""

    # Fields of an X line
    @property
    def seq(self):
        return self.args[0]

    @property
    def bcid(self):
        return self.args[1]

    @property
    def bc0(self):
        return self.args[2]

    @property
    def faults(self):
        return self.args[3]


def towers_to_hex(em, had):
    if np.min(em) < 0 or np.min(had) < 0 or np.max(em) > 255 or np.max(had) > 255:
        raise ValueError("raw tower out of range")
    values = (np.asarray(had, dtype=np.int64) << 8) | np.asarray(em, dtype=np.int64)
    return "".join(f"{value:04x}" for value in values.reshape(-1))


def hex_to_towers(text):
    if len(text) != 4 * spec.NUM_ROWS * spec.NUM_COLS:
        raise ValueError(f"tower field has {len(text)} digits")
    data = bytes.fromhex(text)
    values = np.frombuffer(data, dtype=">u2").astype(np.int64).reshape(spec.NUM_ROWS, spec.NUM_COLS)
    return values & 0xFF, values >> 8


# Timing bits: one 32-bit word per link, link 0 first, bit r for eta row r
TIMING_DIGITS = 8


def timing_to_hex(timing):
    if timing is None:
        return "0" * TIMING_DIGITS * spec.NUM_LINKS
    bits = np.asarray(timing, dtype=np.int64)
    if bits.shape != (spec.NUM_ROWS, spec.NUM_LINKS) or np.any((bits != 0) & (bits != 1)):
        raise ValueError("timing bits must be a 32 x 24 array of 0 and 1")
    weights = np.int64(1) << np.arange(spec.NUM_ROWS, dtype=np.int64)
    words = (bits * weights[:, None]).sum(axis=0)
    return "".join(f"{int(word):08x}" for word in words)


def hex_to_timing(text):
    if len(text) != TIMING_DIGITS * spec.NUM_LINKS:
        raise ValueError(f"timing field has {len(text)} digits")
    words = [int(text[TIMING_DIGITS * link:TIMING_DIGITS * (link + 1)], 16) for link in range(spec.NUM_LINKS)]
    timing = np.zeros((spec.NUM_ROWS, spec.NUM_LINKS), dtype=np.int64)
    for link, word in enumerate(words):
        for row in range(spec.NUM_ROWS):
            timing[row, link] = (word >> row) & 1
    return timing


def faults_to_hex(faults):
    return "".join(f"{faults[i]:x}" for i in range(spec.NUM_LINKS - 1, -1, -1))


def hex_to_faults(text):
    if len(text) != spec.NUM_LINKS:
        raise ValueError(f"fault field has {len(text)} digits")
    return [int(text[spec.NUM_LINKS - 1 - i], 16) for i in range(spec.NUM_LINKS)]


def format_command(cmd, memo=None):
    """One script line. memo caches the hex text of tower and timing arrays by identity, so it
    must not outlive the commands."""
    a = cmd.args
    if cmd.kind == "#":
        return "# " + cmd.comment
    if cmd.kind == "P":
        return f"P {a[0]} {a[1]}"
    if cmd.kind == "W":
        return f"W {a[0]:04x} {a[1]:08x} {a[2]:x} {a[3]}"
    if cmd.kind == "R":
        text = f"R {a[0]:04x} {a[1]:08x} {a[2]:08x} {a[3]}"
        if len(a) > 4 and a[4] is not None:
            text += f" {a[4]:08x}"
        return text
    if cmd.kind == "U":
        return f"U {a[0]} {a[1]} {a[2]:04x} {a[3]:08x} {a[4]:x} {a[5]}"
    if cmd.kind == "H":
        return f"H {a[0]} {a[1]} {a[2]:04x} {a[3]:08x} {a[4]:x} {a[5]} {a[6]}"
    if cmd.kind == "X":
        seq = NO_SEQUENCE if a[0] is None else a[0]
        if memo is None:
            memo = {}
        key = (id(cmd.em), id(cmd.had))
        if key not in memo:
            memo[key] = towers_to_hex(cmd.em, cmd.had)
        timing_key = ("timing", id(cmd.timing))
        if timing_key not in memo:
            memo[timing_key] = timing_to_hex(cmd.timing)
        return f"X {seq} {a[1]:03x} {a[2]} {faults_to_hex(a[3])} {memo[key]} {memo[timing_key]}"
    if cmd.kind == "K":
        return "K"
    if cmd.kind in ("L", "T", "S", "D", "A"):
        return f"{cmd.kind} {a[0]}"
    if cmd.kind in ("Z", "Q"):
        return f"{cmd.kind} {a[0]} {a[1]}"
    if cmd.kind == "B":
        bc0 = " 1" if len(a) > 2 and a[2] else ""
        return f"B {NO_SEQUENCE if a[0] is None else a[0]} {a[1]}{bc0}"
    raise ValueError(f"unknown command {cmd.kind}")


def parse_command(line, number=0):
    fields = line.split()
    kind = fields[0]
    try:
        if kind == "P":
            if fields[1] not in PARAM_NAMES:
                raise ValueError(f"unknown parameter {fields[1]}")
            return Command("P", [fields[1], int(fields[2])])
        if kind == "W":
            return Command("W", [int(fields[1], 16), int(fields[2], 16), int(fields[3], 16), int(fields[4])])
        if kind == "R":
            # A fifth field is the other value that a word left undecided by a reset may read
            if len(fields) not in (5, 6):
                raise ValueError(f"R line has {len(fields) - 1} fields, expected 4 or 5")
            alternative = int(fields[5], 16) if len(fields) == 6 else None
            return Command("R", [int(fields[1], 16), int(fields[2], 16), int(fields[3], 16), int(fields[4]),
                                 alternative])
        if kind == "U" and len(fields) == 7:
            return Command("U", [int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4], 16),
                                 int(fields[5], 16), int(fields[6])])
        if kind == "H" and len(fields) == 8:
            return Command("H", [int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4], 16),
                                 int(fields[5], 16), int(fields[6]), int(fields[7])])
        if kind == "X":
            if len(fields) != 7:
                raise ValueError(f"X line has {len(fields) - 1} fields, expected 6")
            em, had = hex_to_towers(fields[5])
            timing = hex_to_timing(fields[6])
            seq = None if fields[1] == NO_SEQUENCE else int(fields[1])
            return Command("X", [seq, int(fields[2], 16), int(fields[3]), hex_to_faults(fields[4])],
                           em=em, had=had, timing=timing)
        if kind == "K" and len(fields) == 1:
            return Command("K")
        if kind in ("L", "T", "S", "D", "A") and len(fields) == 2:
            return Command(kind, [int(fields[1])])
        if kind in ("Z", "Q") and len(fields) == 3:
            return Command(kind, [int(fields[1]), int(fields[2])])
        if kind == "B" and len(fields) in (3, 4):
            bc0 = int(fields[3]) if len(fields) == 4 else 0
            if bc0 not in (0, 1):
                raise ValueError(f"bad B bc0 {fields[3]}")
            return Command("B", [None if fields[1] == NO_SEQUENCE else int(fields[1]), int(fields[2]), bc0])
    except (IndexError, ValueError) as error:
        raise ValueError(f"line {number}: {error}") from error
    raise ValueError(f"line {number}: cannot parse '{line[:60]}'")


def read_stim(path):
    commands = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            commands.append(parse_command(line, number))
    return commands


def write_stim(path, commands):
    memo = {}
    with open(path, "w") as handle:
        for cmd in commands:
            handle.write(format_command(cmd, memo) + "\n")


# Expected and actual outputs
@dataclass
class FrameLine:
    seq: int
    beats: list
    cycle: int = None
    lock: int = None

    @property
    def dont_care(self):
        return self.beats[0] is None


@dataclass
class CutLine:
    seq: int
    sent: int
    beats: list
    cycle: int = None
    lock: int = None

    @property
    def dont_care(self):
        return self.beats[0] is None


@dataclass
class NeighbourLine:
    seq: int
    inputs: tuple
    outputs: tuple = None


@dataclass
class Outputs:
    frames: list = field(default_factory=list)
    events: list = field(default_factory=list)
    figures: dict = field(default_factory=dict)
    neighbours: list = field(default_factory=list)
    cut: list = field(default_factory=list)


def format_frame(frame):
    beats = ["x" * 32 if beat is None else f"{beat:032x}" for beat in frame.beats]
    lock = "" if frame.lock is None else f"{frame.lock} "
    text = f"F {frame.seq} {lock}" + " ".join(beats)
    if frame.cycle is not None:
        text += f" {frame.cycle}"
    return text


def format_cut(frame):
    beats = ["x" * 32 if beat is None else f"{beat:032x}" for beat in frame.beats]
    if frame.cycle is None:
        return f"Z {frame.seq} {frame.lock} {frame.sent} " + " ".join(beats)
    return f"Z {frame.seq} {frame.sent} " + " ".join(beats) + f" {frame.cycle}"


def read_beats(fields):
    beats = []
    for text in fields:
        if len(text) != 32:
            raise ValueError("beat is not 32 digits")
        beats.append(None if set(text.lower()) == {"x"} else int(text, 16))
    return beats


def write_outputs(path, outputs):
    with open(path, "w") as handle:
        for frame in outputs.frames:
            handle.write(format_frame(frame) + "\n")
        for frame in outputs.cut:
            handle.write(format_cut(frame) + "\n")
        for words in outputs.events:
            handle.write("E " + " ".join(f"{word:016x}" for word in words) + "\n")
        for name, value in outputs.figures.items():
            handle.write(f"C {name} {value}\n")


def read_outputs(path, with_cycles=False):
    outputs = Outputs()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            try:
                if fields[0] == "F":
                    # An expected frame names its lock after the sequence number, a recorded one
                    # ends with its cycle
                    if len(fields) != 13:
                        raise ValueError(f"F line has {len(fields)} fields, expected 13")
                    first = 2 if with_cycles else 3
                    beats = []
                    for text in fields[first:first + spec.FRAME_BEATS]:
                        if len(text) != 32:
                            raise ValueError("beat is not 32 digits")
                        beats.append(None if set(text.lower()) == {"x"} else int(text, 16))
                    if any(beat is None for beat in beats) and beats[0] is not None:
                        raise ValueError("only a whole frame can be don't care")
                    cycle = int(fields[12]) if with_cycles else None
                    lock = None if with_cycles else int(fields[2])
                    outputs.frames.append(FrameLine(int(fields[1]), beats if beats[0] is not None else [None] * 10,
                                                    cycle, lock))
                elif fields[0] == "Z":
                    # A frame cut by a reset: its lock and the number of beats sent, or a recorded
                    # one with that number and its cycle
                    if len(fields) != 4 + spec.FRAME_BEATS:
                        raise ValueError(f"Z line has {len(fields)} fields, expected {4 + spec.FRAME_BEATS}")
                    if with_cycles:
                        sent, beats, cycle, lock = int(fields[2]), read_beats(fields[3:13]), int(fields[13]), None
                    else:
                        sent, beats, cycle, lock = int(fields[3]), read_beats(fields[4:14]), None, int(fields[2])
                    if not 1 <= sent <= spec.FRAME_BEATS:
                        raise ValueError(f"Z line sends {sent} beats")
                    if beats[0] is not None and (None in beats[:sent] or any(b is not None for b in beats[sent:])):
                        raise ValueError("a cut frame gives exactly its beats sent")
                    outputs.cut.append(CutLine(int(fields[1]), sent, beats, cycle, lock))
                elif fields[0] == "E":
                    if len(fields) != 1 + spec.EVENT_WORDS:
                        raise ValueError(f"E line has {len(fields) - 1} words")
                    outputs.events.append([int(text, 16) for text in fields[1:]])
                elif fields[0] == "C":
                    if len(fields) != 3:
                        raise ValueError("C line needs a name and a value")
                    outputs.figures[fields[1]] = int(fields[2])
                else:
                    raise ValueError(f"unknown line kind {fields[0]}")
            except ValueError as error:
                raise ValueError(f"{path}:{number}: {error}") from error
    return outputs


# Neighbour words: 104 hex digits each, bit 415 first
WORD_DIGITS = spec.NB_W // 4
NO_WORD = "-"
NEIGHBOUR_WORDS = 4


def word_to_hex(word):
    if word is None:
        return NO_WORD
    if not 0 <= word < (1 << spec.NB_W):
        raise ValueError("neighbour word out of range")
    return f"{word:0{WORD_DIGITS}x}"


def hex_to_word(text):
    if text == NO_WORD:
        return None
    if len(text) != WORD_DIGITS:
        raise ValueError(f"neighbour word has {len(text)} digits")
    return int(text, 16)


def write_neighbours(path, lines):
    with open(path, "w") as handle:
        for line in lines:
            outputs = line.outputs if line.outputs is not None else (None,) * NEIGHBOUR_WORDS
            handle.write(" ".join([str(line.seq)] + [word_to_hex(w) for w in tuple(line.inputs) + tuple(outputs)])
                         + "\n")


def read_neighbours(path, actual=False):
    """Read neighbour.txt, or with actual the recorded outputs (seq, four words and the frame's cycle)."""
    lines = []
    count = NEIGHBOUR_WORDS if actual else 2 * NEIGHBOUR_WORDS
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            try:
                # A recorded line may end with the cycle of its frame
                if actual and len(fields) == 2 + count:
                    fields = fields[:-1]
                if len(fields) != 1 + count:
                    raise ValueError(f"line has {len(fields) - 1} words, expected {count}")
                words = tuple(hex_to_word(field) for field in fields[1:])
                if actual:
                    if None in words:
                        raise ValueError("a recorded word cannot be '-'")
                    lines.append(NeighbourLine(int(fields[0]), None, words))
                else:
                    outputs = words[NEIGHBOUR_WORDS:]
                    if None in outputs and any(word is not None for word in outputs):
                        raise ValueError("only all four outputs can be '-'")
                    lines.append(NeighbourLine(int(fields[0]), words[:NEIGHBOUR_WORDS],
                                               None if None in outputs else outputs))
            except ValueError as error:
                raise ValueError(f"{path}:{number}: {error}") from error
    return lines

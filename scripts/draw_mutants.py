#!/usr/bin/env python3
# Mutant line draw

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status")
DEFAULT_SEED = "erinys-jet-mutants-1"
PER_CLASS = 15

UNIT_FILES = {
    "link_rx": ("ery_link_rx.sv", "ery_link_crc.sv", "ery_link_lane.sv", "ery_link_read.sv",
                "ery_link_timer.sv"),
    "tower_cal": ("ery_tower_cal.sv",),
    "line_buf": ("ery_line_buf.sv",),
    "win_sum": ("ery_win_sum.sv", "ery_wsum_csa.sv"),
    "pileup": ("ery_pileup.sv",),
    "seed": ("ery_seed.sv",),
    "egamma": ("ery_egamma.sv",),
    "tau": ("ery_tau.sv",),
    "lrjet": ("ery_lrjet.sv",),
    "lrmerge": ("ery_lrmerge.sv", "ery_lrmerge_side.sv"),
    "sort": ("ery_sort.sv", "ery_sort_core.sv", "ery_sort_merge.sv", "ery_sort_rank.sv"),
    "olr": ("ery_olr.sv", "ery_olr_compact.sv", "ery_olr_match.sv", "ery_ram_shared.sv",
            "ery_ram_rmw.sv"),
    "sums": ("ery_sums.sv", "ery_sums_ht.sv", "ery_sums_xy.sv", "ery_trig_rom.sv"),
    "anomaly": ("ery_anomaly.sv",),
    "readout": ("ery_readout.sv", "ery_ro_counter.sv", "ery_ro_counters.sv", "ery_ro_derand.sv",
                "ery_ro_frame.sv", "ery_ro_latbuf.sv", "ery_ro_regfile.sv", "ery_ro_spy.sv",
                "ery_ro_hold.sv", "ery_ro_wait.sv", "ery_apb_port.sv"),
}

# Units of the global stage, a block of its own
GLOBAL_UNIT_FILES = {
    "gl_input": ("ery_gl_input.sv",),
    "gl_sort": ("ery_gl_sort.sv", "ery_gl_rank.sv"),
    "gl_sums": ("ery_gl_sums.sv", "ery_gl_cordic.sv"),
    "gl_decide": ("ery_gl_decide.sv", "ery_gl_mass.sv", "ery_gl_cos_rom.sv"),
    "gl_frame": ("ery_gl_frame.sv",),
    "gl_regs": ("ery_gl_regs.sv",),
}

# Units of the tower preprocessor, a block of its own
PRE_UNIT_FILES = {
    "pre_input": ("ery_pre_input.sv",),
    "pre_lane": ("ery_pre_lane.sv", "ery_pre_taps.sv", "ery_pre_peak.sv", "ery_pre_product.sv"),
    "pre_frame": ("ery_pre_frame.sv",),
    "pre_regs": ("ery_pre_regs.sv",),
    "pre_spy": ("ery_pre_spy.sv",),
}

BLOCKS = {"calo": UNIT_FILES, "global": GLOBAL_UNIT_FILES, "pre": PRE_UNIT_FILES}

# The test that should catch a fault in each unit. Units with their own testbench use a unit
# test; the others use a top-level case with the bound checkers where one exists.
UNIT_TEST = {
    "link_rx": "link_rx_random_1",
    "tower_cal": "basic_n3_chk",
    "line_buf": "basic_n3_chk",
    "win_sum": "basic_n3_chk",
    "pileup": "pileup_heavy_on",
    "seed": "basic_n3_chk",
    "egamma": "egamma_cuts",
    "tau": "tau_cones_pu_on",
    "lrjet": "lrjet_seed1",
    "lrmerge": "lrmerge_seed1",
    "sort": "sort_jet_random",
    "olr": "olr_seed1",
    "sums": "basic_n3_chk",
    "anomaly": "anomaly_seed1",
    "readout": "readout_all_1",
    "gl_input": "gl_soak",
    "gl_sort": "gl_sort_random",
    "gl_sums": "gl_sums_random",
    "gl_decide": "gl_soak",
    "gl_frame": "gl_soak",
    "gl_regs": "gl_soak",
    "pre_input": "pre_frame_basic",
    "pre_lane": "pre_lane_random",
    "pre_frame": "pre_frame_basic",
    "pre_regs": "pre_regs_all_1",
    "pre_spy": "pre_regs_spy",
}

CONTROL_WORDS = {
    "valid", "vld", "en", "enable", "ready", "rdy", "state", "cnt", "count", "counter", "ptr",
    "pointer", "addr", "flag", "flags", "sb", "group", "bcid", "seq", "switch", "lock", "locked",
    "busy", "full", "empty", "err", "error", "start", "done", "last", "first", "req", "ack",
    "wr", "rd", "write", "read", "phase", "timer", "orbit", "bc0", "header", "sel", "select",
    "pending", "overflow", "marker", "mask", "slot", "tag", "pos", "level", "occupancy",
    "attempt", "frame", "framing", "stray", "missing", "resync", "realign", "lag", "beat",
    "good", "unread", "hit", "live", "accept", "l1a", "event", "events", "id", "step", "shift",
    "active", "load", "stall", "drop", "keep", "period", "index", "idx", "crossing", "alloc",
    "age", "entry", "go", "word", "xing", "match", "refused", "strobe", "sop", "eop", "last",
}

DATA_WORDS = {
    "data", "et", "em", "had", "sum", "sums", "key", "item", "items", "value", "values",
    "payload", "crc", "product", "hoe", "iso", "tap", "taps", "rows", "row", "tower", "towers",
    "ex", "ey", "ht", "cos", "sin", "jet", "jets", "density", "energy", "total", "rdata",
    "wdata", "span", "feedback", "partial", "carry", "cand", "candidate", "result", "results",
}

NAME_SUFFIXES = {"q", "d", "n", "r", "next", "now", "reg", "in", "out", "s1", "s2", "s3", "s4"}

KEYWORDS_SKIPPED = (
    "logic", "wire", "reg", "bit", "int", "integer", "localparam", "parameter", "typedef",
    "input", "output", "inout", "genvar", "import", "module", "endmodule", "function",
    "endfunction", "task", "endtask", "package", "endpackage", "interface", "modport", "for",
    "generate", "endgenerate", "always_ff", "always_comb", "always", "initial", "default:",
    "unique", "priority", "endcase", "struct", "enum", "automatic", "return", "`",
)

SIZED_ZERO_ONE = re.compile(r"\b1'b([01])\b|(?<![\w'])'([01])\b")
DECIMAL = re.compile(r"(?<![\w'.$])(\d+)'(s?)d(\d+)\b|(?<![\w'.$])(\d+)\b(?!')")


# Line reading
def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def balanced(text):
    return text.count("(") == text.count(")") and text.count("[") == text.count("]")


def unit_lines(unit, name):
    path = ROOT / "rtl" / name
    lines = path.read_text().splitlines()
    in_header = False
    in_reset = False
    reset_depth = 0
    depth = 0
    for number, raw in enumerate(lines, 1):
        code = strip_comment(raw)
        words = code.split()
        first = words[0] if words else ""

        # Skip the port and parameter list
        if first == "module":
            in_header = True
        if in_header:
            if code.strip() == ");":
                in_header = False
            continue

        # Track the reset branch of a clocked block
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        if re.search(r"if\s*\(\s*!\s*rst_n\s*\)", code):
            in_reset = opens > 0
            reset_depth = depth + opens
            depth += opens - closes
            continue
        depth += opens - closes
        if in_reset and (depth < reset_depth or re.search(r"\bend\s+else\b", code)):
            in_reset = False

        if not code.strip() or first.startswith(KEYWORDS_SKIPPED):
            continue
        if "rst_n" in code or "$" in code or not code.rstrip().endswith((";", ")", "begin")):
            continue
        if not balanced(code) or code.count("?") > 1:
            continue
        if code.strip() in ("end", "begin", "else", "end else begin", "else begin"):
            continue
        if re.match(r"\s*[\w']+\s*:\s*begin\s*$", code):
            continue
        if re.match(r"\s*(end\s+)?else\s+if\b|\s*if\b", code) or "=" in code:
            yield {"unit": unit, "file": f"rtl/{name}", "line": number, "text": code.strip(),
                   "raw": raw, "reset": in_reset}


# Lines of a file added or changed since a revision
def changed_lines(name, revision):
    diff = subprocess.run(["git", "diff", "--unified=0", revision, "--", f"rtl/{name}"],
                          cwd=ROOT, text=True, capture_output=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def words_of(name):
    return set(name.lower().split("_"))


def classify(text, reset):
    if reset:
        return "control"
    if re.match(r"\s*(end\s+)?(else\s+)?if\b", text):
        return "control"

    # Name the class by the signal written, its last word first, then by what the line reads
    target = re.match(r"\s*(?:assign\s+)?([A-Za-z_]\w*)", text)
    if target:
        parts = [part for part in target.group(1).lower().split("_") if part not in NAME_SUFFIXES]
        for part in reversed(parts):
            if part in DATA_WORDS:
                return "datapath"
            if part in CONTROL_WORDS:
                return "control"
    names = re.findall(r"[A-Za-z_]\w*", text)
    if any(words_of(name) & CONTROL_WORDS for name in names):
        return "control"
    return "datapath"


# Expression part of a line: the condition of an if, or the right side of an assignment
def expression_span(text):
    match = re.match(r"((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", text)
    if match:
        start = len(match.group(1)) + 1
        return start, start + len(match.group(2))
    match = re.match(r"(assign\s+)?[\w.\[\]:+\-*' ()]+?\s*(<=|\+=|-=|=)\s*", text)
    if match and "==" not in text[:match.end()]:
        return match.end(), len(text)
    return None


def in_index(text, position):
    return text[:position].count("[") > text[:position].count("]")


def in_expression(text, span, pattern, condition=None):
    start, end = span
    for match in re.finditer(pattern, text[start:end]):
        left, right = start + match.start(), start + match.end()
        if in_index(text, left):
            continue
        if condition is None or condition(text, left, right):
            return left, right
    return None


def binary_position(text, left, right):
    before = text[:left].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in ")]_'")


# Operators, tried in this order
def op_reset_value(text, span, reset):
    if not reset:
        return None
    found = in_expression(text, span, SIZED_ZERO_ONE.pattern)
    if not found:
        return None
    old = text[found[0]:found[1]]
    new = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[old]
    return text[:found[0]] + new + text[found[1]:]


def op_invert_condition(text, span, reset):
    match = re.match(r"((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", text)
    if not match:
        return None
    return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"


def swap(pattern, table, condition=None):
    def operator(text, span, reset):
        found = in_expression(text, span, pattern, condition)
        if not found:
            return None
        old = text[found[0]:found[1]]
        return text[:found[0]] + table[old] + text[found[1]:]
    return operator


def op_add_sub(text, span, reset):
    assign = re.search(r"\s(\+=|-=)\s", text)
    if assign:
        new = "-=" if assign.group(1) == "+=" else "+="
        return text[:assign.start(1)] + new + text[assign.end(1):]
    return swap(r"(?<![+\-])[+\-](?![+\-=:])", {"+": "-", "-": "+"}, binary_position)(text, span, reset)


def op_drop_negation(text, span, reset):
    found = in_expression(text, span, r"[!~](?!=)(?=[\w(])")
    if not found:
        return None
    return text[:found[0]] + text[found[1]:]


def op_swap_ternary(text, span, reset):
    start, end = span
    body = text[start:end]
    match = re.fullmatch(r"(.*\?\s*)(.+?)(\s*:\s*)(.+?)(\s*;)", body)
    if not match or ":" in match.group(2) + match.group(4) or not balanced(match.group(2)):
        return None
    if not balanced(match.group(4)):
        return None
    return text[:start] + match.group(1) + match.group(4) + match.group(3) + match.group(2) + \
        match.group(5)


def op_const_01(text, span, reset):
    found = in_expression(text, span, SIZED_ZERO_ONE.pattern)
    if not found:
        return None
    old = text[found[0]:found[1]]
    new = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[old]
    return text[:found[0]] + new + text[found[1]:]


def op_off_by_one(text, span, reset):
    start, end = span
    for match in DECIMAL.finditer(text[start:end]):
        left, right = start + match.start(), start + match.end()
        if in_index(text, left):
            continue
        if match.group(3) is not None:
            new = f"{match.group(1)}'{match.group(2)}d{int(match.group(3)) + 1}"
        else:
            new = str(int(match.group(4)) + 1)
        return text[:left] + new + text[right:]
    return None


OPERATORS = (
    ("reset_value", op_reset_value),
    ("eq_ne", swap(r"==|!=", {"==": "!=", "!=": "=="})),
    ("lt_le", swap(r"<=|<(?![<=])", {"<": "<=", "<=": "<"},
                   lambda text, left, right: text[left - 1:left] != "<")),
    ("gt_ge", swap(r">=|>(?![>=])", {">": ">=", ">=": ">"},
                   lambda text, left, right: text[left - 1:left] != ">")),
    ("add_sub", op_add_sub),
    ("and_or", swap(r"(?<![&|])[&|](?![&|=])", {"&": "|", "|": "&"}, binary_position)),
    ("land_lor", swap(r"&&|\|\|", {"&&": "||", "||": "&&"})),
    ("drop_negation", op_drop_negation),
    ("invert_condition", op_invert_condition),
    ("swap_ternary", op_swap_ternary),
    ("const_01", op_const_01),
    ("off_by_one", op_off_by_one),
)


def mutate(candidate):
    text = candidate["text"]
    span = expression_span(text)
    if span is None:
        return None
    for name, operator in OPERATORS:
        new = operator(text, span, candidate["reset"])
        if new is not None and new != text:
            return name, new
    return None


# Reproducible shuffle
def random_source(seed, path):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuffled(candidates, seed):
    source = random_source(seed, ROOT / "build/mutants/random_source.bin")
    keys = "\n".join(f"{c['file']}:{c['line']}" for c in candidates) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=keys, text=True,
                            capture_output=True, check=True)
    order = {key: index for index, key in enumerate(result.stdout.split())}
    return sorted(candidates, key=lambda c: order[f"{c['file']}:{c['line']}"])


def draw(candidates, taken, per_class, first_id, units):
    rows = []
    counts = {}
    for cap in range(1, per_class + 1):
        for candidate in candidates:
            key = (candidate["file"], candidate["line"])
            if key in taken:
                continue
            kind = classify(candidate["text"], candidate["reset"])
            filled = sum(1 for row in rows if row["class"] == kind)
            if filled >= per_class or counts.get((candidate["unit"], kind), 0) >= cap:
                continue
            fault = mutate(candidate)
            if fault is None:
                continue
            taken.add(key)
            counts[(candidate["unit"], kind)] = counts.get((candidate["unit"], kind), 0) + 1
            rows.append({
                "id": "", "unit": candidate["unit"], "file": candidate["file"],
                "line": str(candidate["line"]), "class": kind, "operator": fault[0],
                "old": candidate["text"], "new": fault[1], "test": UNIT_TEST[candidate["unit"]],
                "status": "drawn",
            })
        if len(rows) >= 2 * per_class:
            break
    if len(rows) < 2 * per_class:
        raise SystemExit(f"only {len(rows)} lines could carry a fault, {2 * per_class} wanted")
    rows.sort(key=lambda row: (list(units).index(row["unit"]), row["file"], int(row["line"])))
    for number, row in enumerate(rows, first_id):
        row["id"] = f"M{number:02d}"
    return rows


# Table
HEADER = """\
# Mutants: deliberate test bugs. Each row is one planted fault, applied by
# scripts/run_mutants.py to a copy of the RTL under build/mutants/<id>/ and never to the product.
# Drawn by scripts/draw_mutants.py; later draws only add rows. A row is removed only when its
# mutant does not build. A row whose line is gone moves to the line that now does its job.
"""


def read_table(path):
    rows = []
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows, seeds):
    path.parent.mkdir(parents=True, exist_ok=True)
    lines = [HEADER.rstrip("\n")]
    lines += [f"# draw: seed {seed}" for seed in seeds]
    lines.append("\t".join(COLUMNS))
    for row in rows:
        lines.append("\t".join(row[column] for column in COLUMNS))
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--per-class", type=int, default=PER_CLASS)
    parser.add_argument("--add", action="store_true", help="add a new draw to an existing table")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--since", help="draw only from lines added or changed since this revision")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="calo",
                        help="block whose units are drawn from")
    args = parser.parse_args()
    table = Path(args.table)

    # Collect the lines that can carry a fault
    units = BLOCKS[args.block]
    candidates = []
    for unit, names in units.items():
        for name in names:
            lines = list(unit_lines(unit, name))
            if args.since:
                changed = changed_lines(name, args.since)
                lines = [line for line in lines if line["line"] in changed]
            candidates += lines
    since = f" changed since {args.since}" if args.since else ""
    print(f"draw: {len(candidates)} candidate lines{since} in {len(units)} units of the {args.block} block",
          flush=True)
    if args.list:
        for candidate in candidates:
            kind = classify(candidate["text"], candidate["reset"])
            fault = mutate(candidate)
            print(f"{candidate['file']}:{candidate['line']}\t{kind}\t"
                  f"{fault[0] if fault else '-'}\t{candidate['text']}\t{fault[1] if fault else ''}")
        return 0

    # Keep earlier draws
    rows, seeds = [], []
    if table.exists():
        if not args.add:
            raise SystemExit(f"{table} exists: a new draw may only add rows (--add --seed NEW)")
        rows = read_table(table)
        seeds = [line.split("seed ", 1)[1] for line in table.read_text().splitlines()
                 if line.startswith("# draw: seed ")]
        if args.seed in seeds:
            raise SystemExit(f"seed {args.seed} was drawn already")
    taken = {(row["file"], int(row["line"])) for row in rows}

    # Draw and write
    order = shuffled(candidates, args.seed)
    # Number new rows after the highest id, as rows whose line is gone leave gaps
    first_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    new_rows = draw(order, taken, args.per_class, first_id, units)
    write_table(table, rows + new_rows, seeds + [args.seed])
    for row in new_rows:
        print(f"draw: {row['id']} {row['unit']:9s} {row['class']:8s} {row['operator']:16s} "
              f"{row['file']}:{row['line']}", flush=True)
    print(f"draw: {len(new_rows)} rows added to {table.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

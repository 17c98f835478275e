#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL"""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNIT_LISTS = sorted(str(path.relative_to(ROOT)) for path in ROOT.glob("dv/unit/*/tests.txt"))
EXCLUSIONS = "dv/coverage/exclusions.txt"
LEFT_OFF = "dv/coverage/left_off.txt"
KNOWN = "dv/known_failures.txt"
TARGET = 90.0
MEASURED = re.compile(r"^rtl/(?!chk/)[^/]+\.sv$")
GLOBAL_FILE = re.compile(r"^rtl/(ery_gl_[^/]+|ery_l1global)\.sv$")
PRE_FILE = re.compile(r"^rtl/(ery_pre_[^/]+|ery_l1pre)\.sv$")

# Each part is measured on its own runs only, so that neither pads the other's files. The shared
# modules that the global stage reuses (ery_link_timer, ery_ro_counter, ery_trig_rom,
# ery_apb_port) stay in the instance's part.
PARTS = {
    "instance": {
        "title": "ery_l1calo",
        "lists": ["dv/tb/tests.txt",
                  *(name for name in UNIT_LISTS if not name.startswith(("dv/unit/gl_", "dv/unit/pre_")))],
        "cover": "dv/coverage/cover.f",
        "checkers": None,
        "files": lambda name: MEASURED.match(name) and not GLOBAL_FILE.match(name)
                              and not PRE_FILE.match(name),
        "indexed": [],
        "left_out": {},
    },
    "global": {
        "title": "ery_l1global",
        # The chip testbench is left out: its six instances take longer to build than every
        # other model together, and it reaches no line of the global stage that the global
        # testbench does not
        "lists": ["dv/tb/tests_global.txt",
                  *(name for name in UNIT_LISTS if name.startswith("dv/unit/gl_"))],
        "cover": "dv/coverage/cover_gl.f",
        # The cover properties of the bound checkers are judged too. They are read from the
        # checkers' own list, so a checker or a cover property added there is judged at once.
        "checkers": "rtl/chk/gl_checkers.f",
        "files": lambda name: GLOBAL_FILE.match(name),
        # Verilator merges the points of a generate loop into one count, so the count of each
        # index is read from the hits that the cover module prints at the end of a run
        "indexed": [
            (re.compile(r"^cover: type (\d+) passes (\d+), fails (\d+)$", re.MULTILINE), "g_type",
             ("type_passes", "type_fails")),
            (re.compile(r"^cover: input (\d+) absent (\d+), cut (\d+)$", re.MULTILINE), "g_input",
             ("input_absent", "input_cut")),
        ],
        "left_out": {},
    },
    "preprocessor": {
        "title": "ery_l1pre",
        "lists": ["dv/tb/tests_pre.txt",
                  *(name for name in UNIT_LISTS if name.startswith("dv/unit/pre_"))],
        "cover": "dv/coverage/cover_pre.f",
        "checkers": "rtl/chk/pre_checkers.f",
        "files": lambda name: PRE_FILE.match(name),
        "indexed": [
            (re.compile(r"^cover: channel (\d+) isolated pulses (\d+)$", re.MULTILINE), "g_channel",
             ("pre_isolated_pulse",)),
            (re.compile(r"^cover: cut at beat (\d+) frames (\d+)$", re.MULTILINE), "g_cut",
             ("pre_frame_cut",)),
        ],
        # The chain testbench is left out: its 24 preprocessors and one instance take far longer
        # to build than every other preprocessor model together, and tb_l1pre runs the same RTL
        "left_out": {"tb_chain": "24 preprocessors and one instance in one model"},
    },
}
DEFAULT_LISTS = [name for part in PARTS.values() for name in part["lists"]]
# Plusargs that name a folder of vectors
CASE_ARGUMENTS = ("+case=", "+glcase=", "+ring=", "+precase=")
RING_INSTANCES = 6
# Ternary arms share a line with their statement, so they count as branches only
LINE_KINDS = {"line"}
BRANCH_ARMS_WITH_LINES = {"if", "else"}
# Compile without optimization, because a run takes about a second and the C++ compile dominates
COMPILE_FLAGS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
# Counterparts of the simulator options a test line can ask for with @name. Random reset here
# also reaches the testbench's own variables, not only the design.
RUN_OPTIONS = {"random-init": ["+verilator+rand+reset+2"], "gl-random-init": ["+verilator+rand+reset+2"],
               "pre-random-init": ["+verilator+rand+reset+2"]}


def log(text):
    print(f"coverage: {text}", flush=True)


class Failure(Exception):
    pass


# Test lists

def part_of(path):
    name = str(Path(path))
    if name in PARTS["global"]["lists"] or name.startswith("dv/unit/gl_") \
            or re.match(r"dv/tb/tests_(global|chip)", name):
        return "global"
    if name in PARTS["preprocessor"]["lists"] or name.startswith("dv/unit/pre_") \
            or re.match(r"dv/tb/tests_pre", name):
        return "preprocessor"
    return "instance"


def read_tests(paths):
    tests = []
    for path in paths:
        full = ROOT / path
        if not full.exists():
            raise Failure(f"test list {path} is missing")
        for number, raw in enumerate(full.read_text().splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if words[0] == "@pytest":
                log(f"{path}:{number}: model test {words[1]} runs no RTL and is left to make test")
                continue
            if len(words) < 4:
                raise Failure(f"{path}:{number}: expected '<name> <filelist> <top> <seed> [+args]'")
            options = [word[1:] for word in words[4:] if word.startswith("@")]
            for option in options:
                if option not in RUN_OPTIONS:
                    raise Failure(f"{path}:{number}: option @{option} has no coverage-build counterpart")
            part = part_of(path)
            if words[2] in PARTS[part]["left_out"]:
                log(f"{path}:{number}: {words[0]} runs {words[2]}, which the {part} part leaves out "
                    f"({PARTS[part]['left_out'][words[2]]})")
                continue
            tests.append({
                "name": words[0],
                "list": words[1],
                "top": words[2],
                "seed": words[3],
                "options": options,
                "plusargs": [word for word in words[4:] if not word.startswith("@")],
                "part": part,
            })
    names = [test["name"] for test in tests]
    twice = sorted({name for name in names if names.count(name) > 1})
    if twice:
        raise Failure(f"test names listed twice: {', '.join(twice)}")
    return tests


def read_known():
    known = {}
    path = ROOT / KNOWN
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


# Builds

def global_config(test, folder):
    """Write the build options of a global testbench as a configuration file of its own."""
    lines = ["`verilator_config",
             # Keep the master out of line, because the chip testbench holds two of them, and
             # inlined they declare the same transfer_t struct twice in the generated C++
             'no_inline -module "tb_apb_master"']
    # Count lines only in the global stage's RTL, so that the six instances of the chip
    # testbench do not inflate its model. The cover lists and checkers keep their cover points.
    for name in sorted(set(list_files(test["list"]))):
        if name.startswith(("rtl/chk/", "dv/coverage/")) or GLOBAL_FILE.match(name):
            continue
        lines.append(f'coverage_off -file "*{name}"')
    path = folder / "global.vlt"
    path.write_text("\n".join(lines) + "\n")
    return path


def build_name(test):
    return f"{test['top']}__{Path(test['list']).parent.name}_{Path(test['list']).stem}"


def list_files(filelist, seen=None):
    """Expand a file list and the lists it includes into the sources it names."""
    seen = set() if seen is None else seen
    path = ROOT / filelist
    if not path.exists():
        raise Failure(f"file list {filelist} is missing")
    files = []
    words = " ".join(line.split("//", 1)[0] for line in path.read_text().splitlines()).split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            index += 1
            if index == len(words):
                raise Failure(f"{filelist}: {word} names no file")
            if words[index] not in seen:
                seen.add(words[index])
                files += list_files(words[index], seen)
        elif not word.startswith(("-", "+")):
            files.append(word)
        index += 1
    return files


def cover_arguments(test):
    """Add the part's cover list to a build that holds a module it binds into and lacks it."""
    cover = PARTS[test["part"]]["cover"]
    sources = list_files(test["list"])
    cover_sources = list_files(cover)
    if set(cover_sources) <= set(sources):
        return []
    if set(cover_sources) & set(sources):
        raise Failure(f"{test['list']} holds only part of {cover}")
    targets = set()
    for name in cover_sources:
        targets.update(re.findall(r"^\s*bind\s+(\w+)", (ROOT / name).read_text(), re.MULTILINE))
    modules = set()
    for name in sources:
        if name.endswith(".sv") and (ROOT / name).exists():
            modules.update(re.findall(r"^\s*module\s+(\w+)", (ROOT / name).read_text(), re.MULTILINE))
    if test["part"] == "instance" or targets & modules:
        return ["-f", cover]
    return []


def verilate(name, test, out, jobs):
    folder = out / "obj" / name
    folder.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert",
               "--coverage-line", "--coverage-user", "--x-initial", "unique",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--output-groups", "-1", "--output-split", "20000",
               "--top-module", test["top"], "-Mdir", str(folder), "-j", str(jobs),
               "-f", test["list"], *cover_arguments(test)]
    if test["part"] == "global":
        command.append(str(global_config(test, folder)))
    start = time.time()
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    (out / "logs").mkdir(parents=True, exist_ok=True)
    (out / "logs" / f"verilate_{name}.log").write_text(
        f"$ {shlex.join(command)}\n{result.stdout}{result.stderr}")
    if result.returncode != 0:
        tail = "\n".join((result.stdout + result.stderr).splitlines()[-15:])
        raise Failure(f"verilation of {name} failed (exit {result.returncode}):\n{tail}")
    log(f"verilated {name} in {time.time() - start:.0f} s")
    return folder


def build_all(tests, out, jobs):
    wanted = {}
    for test in tests:
        wanted.setdefault(build_name(test), test)
    log(f"verilating {len(wanted)} testbenches: {', '.join(sorted(wanted))}")
    folders = {}
    errors = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=min(len(wanted), jobs)) as pool:
        # Start the largest testbenches first, because the chip testbench alone takes minutes
        order = sorted(wanted.items(), key=lambda item: -len(list_files(item[1]["list"])))
        futures = {pool.submit(verilate, name, test, out, jobs): name for name, test in order}
        for future in concurrent.futures.as_completed(futures):
            try:
                folders[futures[future]] = future.result()
            except Failure as failure:
                errors.append(str(failure))
    if errors:
        raise Failure("\n".join(errors))

    # Compile every model under one make, so that the builds share the job slots
    makefile = out / "obj" / "Makefile"
    rules = [f"all: {' '.join(sorted(folders))}", ""]
    for name, folder in sorted(folders.items()):
        top = wanted[name]["top"]
        rules += [f".PHONY: {name}", f"{name}:",
                  f"\t+$(MAKE) -C {folder} -f V{top}.mk {' '.join(COMPILE_FLAGS)}", ""]
    makefile.write_text("\n".join(rules))
    log(f"compiling {len(folders)} models on {jobs} jobs")
    start = time.time()
    with (out / "logs" / "compile.log").open("w") as handle:
        process = subprocess.Popen(["make", "-j", str(jobs), "-f", str(makefile), "all"], cwd=ROOT,
                                   stdout=handle, stderr=subprocess.STDOUT)
        while True:
            try:
                code = process.wait(timeout=30)
                break
            except subprocess.TimeoutExpired:
                objects = sum(len(list(folder.glob("*.o"))) for folder in folders.values())
                log(f"compiling, {objects} objects after {time.time() - start:.0f} s")
    if code != 0:
        tail = "\n".join((out / "logs" / "compile.log").read_text().splitlines()[-15:])
        raise Failure(f"compilation failed (exit {code}), log "
                      f"{(out / 'logs' / 'compile.log').relative_to(ROOT)}:\n{tail}")
    log(f"compiled in {time.time() - start:.0f} s")
    binaries = {}
    instrumented = {}
    for name, folder in folders.items():
        binary = folder / f"V{wanted[name]['top']}"
        if not binary.exists():
            raise Failure(f"model {binary} was not built")
        binaries[name] = binary
        instrumented[name] = instrumented_files(folder)
    return binaries, instrumented


def instrumented_files(folder):
    """Name the RTL files that hold coverage points in one model."""
    files = set()
    for source in folder.glob("*.cpp"):
        files.update(re.findall(r'"(rtl/[^"/]+\.sv)"', source.read_text(errors="replace")))
    return {name for name in files if MEASURED.match(name)}


# Vectors

def case_argument(test):
    for arg in test["plusargs"]:
        if arg.startswith(CASE_ARGUMENTS):
            return arg.split("=", 1)[1]
    return None


def make_vectors(tests, out, jobs):
    cases = {}
    for test in tests:
        folder = case_argument(test)
        if folder:
            cases[Path(folder).name] = folder
    if not cases:
        return {}
    log(f"writing vectors of {len(cases)} cases")
    start = time.time()
    sources = {}

    def generate(case):
        description = ROOT / "dv/tests/cases" / f"{case}.json"
        target = out / "vectors" / case
        if description.exists():
            result = subprocess.run([sys.executable, "dv/model/gen_vectors.py", "--case",
                                     str(description.relative_to(ROOT)), "--out", str(target)],
                                    cwd=ROOT, capture_output=True, text=True)
            if result.returncode != 0:
                raise Failure(f"vectors of {case} failed:\n{result.stdout}{result.stderr}")
            return target
        given = ROOT / cases[case]
        if (given / "stim.txt").exists() and (given / "expect.txt").exists():
            log(f"case {case} has no description, using the vectors in {cases[case]}")
            return given
        raise Failure(f"case {case} has neither a description nor vectors")

    errors = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(generate, case): case for case in cases}
        for future in concurrent.futures.as_completed(futures):
            try:
                sources[futures[future]] = future.result()
            except Failure as failure:
                errors.append(str(failure))
    if errors:
        raise Failure("\n".join(errors))
    log(f"vectors written in {time.time() - start:.0f} s")
    return sources


# Runs

def run_test(test, binary, vectors, out, timeout):
    folder = out / "runs" / test["name"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    data = folder / "coverage.dat"
    plusargs = []
    compared = []
    for arg in test["plusargs"]:
        if arg.startswith(CASE_ARGUMENTS):
            # Give each run its own copy, because the testbench writes its frames beside the vectors
            key, _, given = arg.partition("=")
            case_folder = folder / "case"
            shutil.copytree(vectors[Path(given).name], case_folder)
            arg = f"{key}={case_folder.relative_to(ROOT)}"
            if key == "+case":
                compared.append(case_folder)
            elif key == "+ring":
                compared += [case_folder / f"inst{instance}" for instance in range(RING_INSTANCES)]
        plusargs.append(arg)
    for option in test["options"]:
        plusargs += RUN_OPTIONS[option]
    command = [str(binary), *plusargs, f"+verilator+seed+{test['seed']}",
               f"+verilator+coverage+file+{data}"]
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode(errors="replace") if isinstance(expired.stdout, bytes) \
            else (expired.stdout or "")
        output += f"\ncoverage: wall-clock time-out after {timeout} s\n"
        code = -1
    reasons = []
    if code != 0:
        reasons.append(f"exit {code}")
    if "TEST PASSED" not in output:
        reasons.append("no TEST PASSED")
    if "TEST FAILED" in output:
        reasons.append("TEST FAILED")
    for case_folder in compared if not reasons else []:
        if not case_folder.is_dir():
            reasons.append(f"no vectors in {case_folder.relative_to(ROOT)}")
            continue
        compare = subprocess.run([sys.executable, "dv/model/compare.py", str(case_folder.relative_to(ROOT))],
                                 cwd=ROOT, capture_output=True, text=True)
        output += compare.stdout + compare.stderr
        if compare.returncode != 0:
            reasons.append(f"model comparison failed on {case_folder.name}")
    if not reasons and not data.exists():
        reasons.append("no coverage data written")
    (folder / "run.log").write_text(f"$ {shlex.join(command)}\n{output}")
    return reasons, time.time() - start, data


def run_all(tests, binaries, vectors, out, jobs, timeout, known):
    log(f"running {len(tests)} tests on {jobs} jobs")
    data_files = defaultdict(list)
    failed = []
    known_failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_test, test, binaries[build_name(test)], vectors, out, timeout): test
                   for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            reasons, seconds, data = future.result()
            name = test["name"]
            if not reasons:
                data_files[test["part"]].append(data)
                print(f"PASS   {name:40s} {seconds:7.1f} s", flush=True)
            elif name in known:
                known_failed.append(name)
                print(f"KNOWN  {name:40s} {seconds:7.1f} s  {', '.join(reasons)} ({known[name]}); "
                      f"its coverage is not counted", flush=True)
            else:
                failed.append(name)
                print(f"FAIL   {name:40s} {seconds:7.1f} s  {', '.join(reasons)}  log: "
                      f"{(out / 'runs' / name / 'run.log').relative_to(ROOT)}", flush=True)
    return {part: sorted(files) for part, files in data_files.items()}, sorted(failed), sorted(known_failed)


# Coverage data

def merge(data_files, out):
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged), *map(str, data_files)]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        raise Failure(f"merge failed (exit {result.returncode}):\n{result.stdout}{result.stderr}")
    annotated = out / "annotated"
    if annotated.exists():
        shutil.rmtree(annotated)
    result = subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                             str(merged)], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise Failure(f"annotation failed (exit {result.returncode}):\n{result.stdout}{result.stderr}")
    (out / "counted.txt").write_text("".join(f"{path}\n" for path in data_files))
    log(f"merged {len(data_files)} runs into {merged.relative_to(ROOT)}, annotated sources in "
        f"{annotated.relative_to(ROOT)}")
    return merged


def read_points(path):
    """Sum the counts of each point over instances, keyed by file, line, column, type and arm."""
    points = defaultdict(int)
    spans = {}
    labels = defaultdict(int)
    placed = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = pattern.match(raw)
        if not match:
            raise Failure(f"{path}:{number}: line not understood")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        count = int(match.group(2))
        if any(key not in fields for key in ("f", "l", "t")):
            raise Failure(f"{path}:{number}: point without file, line or type")
        if fields["t"] == "user":
            labels[fields.get("o", "")] += count
            placed[(fields["f"], fields.get("o", ""))] += count
            continue
        key = (fields["f"], int(fields["l"]), int(fields.get("n", "0")), fields["t"], fields.get("o", ""))
        points[key] += count
        spans[key] = parse_span(fields.get("S", ""))
    return points, spans, labels, placed


def parse_span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# Exclusions

def read_exclusions():
    path = ROOT / EXCLUSIONS
    if not path.exists():
        raise Failure(f"{EXCLUSIONS} is missing")
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        try:
            words = shlex.split(line)
        except ValueError as error:
            raise Failure(f"{EXCLUSIONS}:{number}: {error}")
        if len(words) < 3:
            raise Failure(f"{EXCLUSIONS}:{number}: expected '<file> <lines or \"pattern\"> <reason>'")
        selector = words[1]
        rule = {"where": f"{EXCLUSIONS}:{number}", "file": words[0], "selector": selector,
                "reason": " ".join(words[2:]), "whole": selector == "*", "lines": None, "pattern": None,
                "used": 0}
        range_match = re.fullmatch(r"(\d+)(?:-(\d+))?", selector)
        if rule["whole"]:
            pass
        elif range_match:
            rule["lines"] = set(range(int(range_match.group(1)),
                                      int(range_match.group(2) or range_match.group(1)) + 1))
        else:
            try:
                rule["pattern"] = re.compile(selector)
            except re.error as error:
                raise Failure(f"{EXCLUSIONS}:{number}: bad pattern: {error}")
        rules.append(rule)
    return rules


def selected_lines(rules, name, source):
    selected = {}
    for rule in rules:
        if not fnmatch.fnmatch(name, rule["file"]):
            continue
        for number, text in enumerate(source, 1):
            if rule["whole"] or (rule["lines"] and number in rule["lines"]) \
                    or (rule["pattern"] and rule["pattern"].search(text)):
                selected[number] = rule
    return selected


def is_line_point(key):
    _, _, _, kind, arm = key
    return kind in LINE_KINDS or (kind == "branch" and arm in BRANCH_ARMS_WITH_LINES)


# Figures

def measure(points, spans, rules, measured):
    by_file = defaultdict(list)
    for key in points:
        if measured(key[0]):
            by_file[key[0]].append(key)
    files = {}
    for name, keys in sorted(by_file.items()):
        source_path = ROOT / name
        if not source_path.exists():
            raise Failure(f"coverage names {name}, which is not in the tree")
        source = source_path.read_text().splitlines()
        selected = selected_lines(rules, name, source)

        # Drop the points on or spanning a selected line, then everything inside a dropped block
        excluded = set()
        lines = set(selected)
        growing = True
        while growing:
            growing = False
            for key in keys:
                if key in excluded or not (key[1] in lines or spans[key] & lines):
                    continue
                excluded.add(key)
                rule = selected.get(key[1]) or next((selected[number] for number in sorted(spans[key])
                                                     if number in selected), None)
                if rule:
                    rule["used"] += 1
                if is_line_point(key) and not spans[key] <= lines:
                    lines |= spans[key]
                    growing = True

        record = {"lines": {}, "branches": {}, "source": source,
                  "excluded_branches": sum(1 for key in excluded if key[3] == "branch")}
        line_points = defaultdict(list)
        spanned = set()
        for key in keys:
            if is_line_point(key):
                spanned |= spans[key]
            if key in excluded:
                continue
            if key[3] == "branch":
                record["branches"][key] = points[key]
            if is_line_point(key):
                for number in spans[key]:
                    line_points[number].append(points[key])
        for number, counts in line_points.items():
            if number not in lines:
                record["lines"][number] = min(counts)
        record["excluded_lines"] = len(lines & spanned)
        files[name] = record
    return files


def check_exclusions(rules, expected, files):
    """Account for whole-file exclusions of files without data, then refuse stale rules."""
    for rule in rules:
        if rule["whole"]:
            for name in expected | set(files):
                if fnmatch.fnmatch(name, rule["file"]):
                    rule["used"] += 1
    # A rule for a file that this selection of tests did not build is left alone
    present = expected | set(files)
    tree = [str(path.relative_to(ROOT)) for path in ROOT.glob("rtl/*.sv")]
    stale = [rule for rule in rules if not rule["used"]
             and (fnmatch.filter(present, rule["file"]) or not fnmatch.filter(tree, rule["file"]))]
    if stale:
        raise Failure("exclusions that match no coverage point:\n" + "\n".join(
            f"  {rule['where']}: {rule['file']} {rule['selector']}" for rule in stale))
    whole = {name for name in expected for rule in rules
             if rule["whole"] and fnmatch.fnmatch(name, rule["file"])}
    return whole


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, out, title):
    rows = []
    totals = [0, 0, 0, 0, 0, 0]
    for name, record in sorted(files.items()):
        line_hit = sum(1 for count in record["lines"].values() if count)
        branch_hit = sum(1 for count in record["branches"].values() if count)
        values = [line_hit, len(record["lines"]), branch_hit, len(record["branches"]),
                  record["excluded_lines"], record["excluded_branches"]]
        totals = [a + b for a, b in zip(totals, values)]
        rows.append((name, *values))
    print()
    print(f"{title}")
    print(f"{'file':32s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s} {'excluded':>9s}")
    for name, line_hit, lines, branch_hit, branches, ex_lines, ex_branches in rows:
        print(f"{name:32s} {line_hit:6d}/{lines:<6d} {percent(line_hit, lines):6.1f} "
              f"{branch_hit:6d}/{branches:<6d} {percent(branch_hit, branches):6.1f} "
              f"{ex_lines:4d}/{ex_branches:<4d}")
    line_hit, lines, branch_hit, branches, ex_lines, ex_branches = totals
    print(f"{'total':32s} {line_hit:6d}/{lines:<6d} {percent(line_hit, lines):6.1f} "
          f"{branch_hit:6d}/{branches:<6d} {percent(branch_hit, branches):6.1f} "
          f"{ex_lines:4d}/{ex_branches:<4d}")

    # List what was missed, with the source text
    listing = []
    for name, record in sorted(files.items()):
        source = record["source"]
        missed_lines = sorted(number for number, count in record["lines"].items() if not count)
        missed_branches = sorted((key[1], key[4]) for key, count in record["branches"].items() if not count)
        if not missed_lines and not missed_branches:
            continue
        listing.append(f"{name}")
        for number in missed_lines:
            listing.append(f"  line   {number:5d}  {source[number - 1].strip()}")
        for number, arm in missed_branches:
            listing.append(f"  branch {number:5d}  {arm:9s} {source[number - 1].strip()}")
    (out / "uncovered.txt").write_text("\n".join(listing) + "\n")
    log(f"uncovered lines and branches listed in {(out / 'uncovered.txt').relative_to(ROOT)}")
    return percent(line_hit, lines), percent(branch_hit, branches), lines, branches


def cover_labels(cover_list):
    labels = []
    for name in list_files(cover_list):
        source = (ROOT / name).read_text()
        found = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", source, re.MULTILINE)
        if not found:
            raise Failure(f"{name} holds no cover property")
        labels += found
    twice = sorted({label for label in labels if labels.count(label) > 1})
    if twice:
        raise Failure(f"cover labels used twice: {', '.join(twice)}")
    return labels


def indexed_counts(part, out):
    """Add up, per generate index, the cover hits printed in the logs of the counted runs."""
    counts = defaultdict(lambda: defaultdict(int))
    patterns = PARTS[part]["indexed"]
    if not patterns:
        return counts
    listing = out / part / "counted.txt"
    if not listing.exists():
        raise Failure(f"{listing.relative_to(ROOT)} is missing, so the indexed cover points cannot be read")
    for data in listing.read_text().split():
        text = (Path(data).parent / "run.log").read_text(errors="replace")
        for pattern, block, labels in patterns:
            for match in pattern.finditer(text):
                for label, value in zip(labels, match.groups()[1:]):
                    counts[label][f"{block}[{match.group(1)}].{label}"] += int(value)
    return counts


def report_cover(labels, counts, indexed):
    print()
    print(f"{'cover point':36s} {'count':>10s}")
    missed = []
    for label in labels:
        if label in indexed:
            # Refuse printed hits that disagree with the merged data, which would hide a lost line
            if sum(indexed[label].values()) != counts.get(label, 0):
                raise Failure(f"the runs print {sum(indexed[label].values())} hits of {label}, but the "
                              f"merged data holds {counts.get(label, 0)}")
            numbers = sorted(int(re.search(r"\[(\d+)\]", name).group(1)) for name in indexed[label])
            if numbers != list(range(len(numbers))):
                raise Failure(f"the runs print the indices {numbers} of {label}, not 0 to {len(numbers) - 1}")
            for name in sorted(indexed[label], key=lambda name: int(re.search(r"\[(\d+)\]", name).group(1))):
                print(f"{name:36s} {indexed[label][name]:10d}")
                if indexed[label][name] == 0:
                    missed.append(name)
            continue
        if any(label in pattern_labels for _, _, pattern_labels in
               (item for part in PARTS.values() for item in part["indexed"])):
            raise Failure(f"no counted run printed the hits of {label} per index")
        if label not in counts:
            print(f"{label:36s} {'absent':>10s}")
            missed.append(label)
        else:
            print(f"{label:36s} {counts[label]:10d}")
            if counts[label] == 0:
                missed.append(label)
    return missed


def checker_labels(checker_list):
    """Name the cover properties of the checkers of a list by file and label."""
    labels = []
    for name in list_files(checker_list):
        source = (ROOT / name).read_text()
        labels += [(name, label) for label in
                   re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", source, re.MULTILINE)]
    twice = sorted({item for item in labels if labels.count(item) > 1})
    if twice:
        raise Failure("cover labels used twice in one checker: "
                      + ", ".join(f"{name} {label}" for name, label in twice))
    return labels


def read_left_off():
    """Cover properties of the checkers that are not judged, each with its reason."""
    path = ROOT / LEFT_OFF
    if not path.exists():
        raise Failure(f"{LEFT_OFF} is missing")
    left_off = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3:
            raise Failure(f"{LEFT_OFF}:{number}: expected '<file> <label> <reason>'")
        left_off[(words[0], words[1])] = f"{LEFT_OFF}:{number}"
    return left_off


def report_checker_cover(labels, placed, left_off):
    """Print the hits of the checkers' cover properties and return those not hit."""
    print()
    print(f"{'checker cover point':60s} {'count':>10s}")
    missed = []
    for name, label in labels:
        point = f"{Path(name).stem}.{label}"
        count = placed.get((name, label))
        text = "absent" if count is None else str(count)
        if (name, label) in left_off:
            print(f"{point:60s} {text:>10s}  left off ({left_off[(name, label)]})")
            continue
        print(f"{point:60s} {text:>10s}")
        if not count:
            missed.append(point)
    return missed


def measure_part(part, tests, instrumented, merged, rules, out):
    """Report one part from its own merged data and return its figures and cover misses."""
    spec = PARTS[part]
    builds = {build_name(test) for test in tests if test["part"] == part}
    expected = {name for build in builds for name in instrumented[build] if spec["files"](name)}
    labels = cover_labels(spec["cover"])
    points, spans, counts, placed = read_points(merged)
    files = measure(points, spans, rules, spec["files"])
    whole = check_exclusions(rules, expected, files)
    files = {name: record for name, record in files.items() if name not in whole}
    if not files:
        raise Failure(f"the coverage data of the {part} part holds no point of its RTL")
    line_percent, branch_percent, lines, branches = report(files, out / part,
                                                           f"{part} part ({spec['title']})")
    missed = report_cover(labels, counts, indexed_counts(part, out))
    if spec["checkers"]:
        checker_points = checker_labels(spec["checkers"])
        left_off = read_left_off()
        every_point = {item for other in PARTS.values() if other["checkers"]
                       for item in checker_labels(other["checkers"])}
        stale = sorted(where for item, where in left_off.items() if item not in every_point)
        if stale:
            raise Failure(f"entries of {LEFT_OFF} name no cover property of any checker list: "
                          + ", ".join(stale))
        missed += report_checker_cover(checker_points, placed, left_off)
    return {
        "lines": line_percent, "branches": branch_percent, "line_count": lines,
        "branch_count": branches, "missed": missed,
        "unreached": sorted(expected - set(files) - whole),
    }


def main():
    parser = argparse.ArgumentParser(description="Measure line, branch and cover-point coverage")
    parser.add_argument("lists", nargs="*", default=DEFAULT_LISTS,
                        help="test lists to run; a list of the global stage counts in its part")
    parser.add_argument("--part", choices=["all", *PARTS], default="all",
                        help="run and report one part only: the instance, the global stage or the preprocessor")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per test run")
    parser.add_argument("--filter", default="", help="run only tests whose name holds this text")
    parser.add_argument("--report-only", action="store_true",
                        help="measure the merged data of the last run again, for example after editing "
                             "the exclusions")
    args = parser.parse_args()

    start = time.time()
    out = (ROOT / args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    results = {}
    try:
        for tool in ("verilator", "verilator_coverage", "make"):
            if not shutil.which(tool):
                raise Failure(f"{tool} is not on PATH")
        tests = [test for test in read_tests(args.lists)
                 if args.filter in test["name"] and args.part in ("all", test["part"])]
        if not tests:
            raise Failure("no test selected")
        parts = [part for part in PARTS if any(test["part"] == part for test in tests)]
        log(f"measuring {' and '.join(parts)}: "
            + ", ".join(f"{sum(test['part'] == part for test in tests)} {part} tests" for part in parts))
        rules = read_exclusions()
        known = read_known()

        if args.report_only:
            instrumented = {}
            for name in {build_name(test) for test in tests}:
                folder = out / "obj" / name
                if not folder.is_dir():
                    raise Failure(f"model {folder.relative_to(ROOT)} is missing")
                instrumented[name] = instrumented_files(folder)
            data_files, failed, known_failed = {}, [], []
            log("reporting the merged data of the last run again; no test was run")
        else:
            binaries, instrumented = build_all(tests, out, args.jobs)
            vectors = make_vectors(tests, out, args.jobs)
            data_files, failed, known_failed = run_all(tests, binaries, vectors, out, args.jobs,
                                                       args.timeout, known)
        for part in parts:
            merged = out / part / "merged.dat"
            if not args.report_only:
                if not data_files.get(part):
                    raise Failure(f"no {part} test passed, so there is no coverage of it to measure")
                merged = merge(data_files[part], out / part)
            elif not merged.exists():
                raise Failure(f"{merged.relative_to(ROOT)} is missing, so there is nothing to report")
            results[part] = measure_part(part, tests, instrumented, merged, rules, out)
    except Failure as failure:
        log(f"FAILED: {failure}")
        return 1

    print()
    if not args.report_only:
        counted = sum(len(files) for files in data_files.values())
        log(f"{counted} of {len(tests)} runs counted in {time.time() - start:.0f} s")
    problems = []
    if failed:
        problems.append(f"{len(failed)} tests failed: {', '.join(failed)}")
    if known_failed:
        log(f"{len(known_failed)} known failures not counted: {', '.join(known_failed)}")
    for part, result in results.items():
        log(f"{part} part ({PARTS[part]['title']}): lines {result['lines']:.1f}% of "
            f"{result['line_count']}, branches {result['branches']:.1f}% of {result['branch_count']}, "
            f"target {TARGET:.0f}% each")
        if result["unreached"]:
            problems.append(f"no counted run holds data of {', '.join(result['unreached'])}, so the "
                            f"{part} figures leave them out")
        if result["lines"] < TARGET:
            problems.append(f"{part} line coverage {result['lines']:.1f}% is below {TARGET:.0f}%")
        if result["branches"] < TARGET:
            problems.append(f"{part} branch coverage {result['branches']:.1f}% is below {TARGET:.0f}%")
        if result["missed"]:
            problems.append(f"{part} cover points not hit: {', '.join(result['missed'])}")
    for problem in problems:
        log(f"FAILED: {problem}")
    if not problems:
        log("PASSED")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

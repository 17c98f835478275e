#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.txt"
KNOWN = "dv/known_failures.txt"
PROOFS = "dv/mutants/proofs"
PROOF_KINDS = (".eqy", ".cut")
WORK = "build/mutants"
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status")
DEFAULT_LISTS = ("dv/tests.txt", "dv/unit/*/tests.txt", "dv/tb/tests.txt",
                 "dv/tb/tests_global.txt", "dv/tb/tests_pre.txt", "dv/tests/extra_mutant_tests.txt")
MAX_WAIVERS = 2
COPIED = ("rtl", "dv")

RUNTIME_ERROR = re.compile(r"^(ERROR|FATAL): (.*)\n\s+Time:", re.MULTILINE)
BUILD_ERROR = re.compile(r"^\S+:\d+: error: .*$", re.MULTILINE)


# Inputs
def read_table(path):
    rows = []
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}: row '{fields[0]}' has {len(fields)} fields, "
                             f"{len(COLUMNS)} expected")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_known(path):
    known = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if line.startswith("mutant:"):
                name, _, reason = line.partition(" ")
                known[name.split(":", 1)[1]] = reason.strip()
    return known


def read_waivers(path):
    waivers = {}
    if not path.exists():
        return waivers
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit(f"{path}:{number}: waiver of {name} has no reason")
        waivers[name] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        raise SystemExit(f"{path}: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
    return waivers


def read_proofs(rows, folder):
    proved = {}
    for row in rows:
        if row["status"] != "equivalent":
            continue
        proof = next((folder / f"{row['id']}{kind}" for kind in PROOF_KINDS
                      if (folder / f"{row['id']}{kind}").exists()), None)
        if proof is None:
            raise SystemExit(f"{row['id']} is recorded equivalent but "
                             f"{(folder / row['id']).relative_to(ROOT)}.eqy or .cut is missing")
        proved[row["id"]] = proof.relative_to(ROOT)
    return proved


# Rows whose proof gave no answer: they are run, but a survivor is neither killed nor equivalent
def read_unproved(rows):
    return {row["id"] for row in rows if row["status"] == "unproved"}


def read_tests(path, tests, seen):
    if path in seen:
        return
    seen.add(path)
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] == "@pytest":
            continue
        if len(words) == 1 and words[0].endswith(".txt"):
            read_tests(ROOT / words[0], tests, seen)
            continue
        if len(words) < 4:
            raise SystemExit(f"{path}:{number}: expected '<name> <filelist> <top> <seed> [+args]'")
        tests[words[0]] = {"name": words[0], "filelist": words[1], "top": words[2],
                           "seed": words[3], "args": words[4:]}


# Vector folder of a case: +case for the instance, +glcase for the global stage, +precase for the
# preprocessor
def case_of(test):
    return next((arg.split("=", 1)[1] for arg in test["args"]
                 if arg.startswith(("+case=", "+glcase=", "+precase="))), None)


# Global testbenches compare with the expected frames themselves, so only instance cases go to
# the model's comparison
def compared(test):
    return any(arg.startswith("+case=") for arg in test["args"])


def option_text(option, seed):
    variable = f"ERY_SIM_OPT_{option.upper().replace('-', '_')}"
    if variable not in os.environ:
        raise SystemExit(f"simulator option @{option} needs {variable} in the environment")
    return os.environ[variable].format(seed=seed)


def sim_command(template, test):
    plusargs = [arg for arg in test["args"] if not arg.startswith("@")]
    options = [arg[1:] for arg in test["args"] if arg.startswith("@")]
    return template.format(
        filelist=test["filelist"],
        top=test["top"],
        seed=test["seed"],
        plusargs=" ".join(shlex.quote(arg) for arg in plusargs),
        options=" ".join(option_text(option, test["seed"]) for option in options),
    )


# Copy of the design with one line changed
def line_check(row):
    path = ROOT / row["file"]
    if not path.exists():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number > len(lines):
        return f"{row['file']} has no line {number}"
    if lines[number - 1].split("//", 1)[0].strip() != row["old"]:
        return f"{row['file']}:{number} no longer reads '{row['old']}'"
    return None


def make_copy(folder, row, test, vectors):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(ROOT / name, folder / name, ignore=shutil.ignore_patterns("__pycache__"))

    # Plant the fault by exact text on its line
    if row is not None:
        path = folder / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        index = int(row["line"]) - 1
        code = lines[index].split("//", 1)[0].strip()
        if code != row["old"]:
            raise RuntimeError(f"copy of {row['file']}:{row['line']} does not match the table")
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
        path.write_text("".join(lines))

    case = case_of(test)
    if case:
        target = folder / case
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copytree(vectors / Path(case).name, target)


def judge(output, code, timed_out):
    if timed_out:
        return "not run", "wall-clock time-out"
    failure = RUNTIME_ERROR.search(output)
    if failure:
        return "killed", failure.group(2).strip()
    if "TEST FAILED" in output:
        return "killed", "TEST FAILED"
    if code != 0:
        built = BUILD_ERROR.search(output)
        detail = built.group(0) if built else f"simulator exit {code} without a check failure"
        return "not run", f"build error: {detail}" if built else detail
    if "TEST PASSED" not in output:
        return "not run", "ended without TEST PASSED"
    return "survived", "TEST PASSED"


def run_one(folder, test, template, timeout):
    command = sim_command(template, test)
    start = time.time()
    try:
        result = subprocess.run(command, shell=True, cwd=folder, capture_output=True, text=True,
                                timeout=timeout)
        output, code, timed_out = result.stdout + result.stderr, result.returncode, False
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout.decode(errors="replace") if isinstance(expired.stdout, bytes) \
            else (expired.stdout or "")
        code, timed_out = -1, True
    verdict, detail = judge(output, code, timed_out)

    # Compare a case run with the model
    case = case_of(test)
    compare_text = ""
    if case and compared(test) and verdict == "survived":
        compare = subprocess.run([sys.executable, "dv/model/compare.py", case], cwd=folder,
                                 capture_output=True, text=True, timeout=timeout)
        compare_text = compare.stdout + compare.stderr
        if compare.returncode != 0:
            lines = [line for line in compare_text.splitlines() if "compare:" in line]
            verdict, detail = "killed", f"model comparison: {lines[-1] if lines else 'failed'}"
    (folder / "run.log").write_text(f"$ {command}\n{output}{compare_text}")
    return verdict, detail, time.time() - start


# Vectors of the top-level cases
def make_vectors(case, vectors):
    name = Path(case).name
    description = ROOT / "dv/tests/cases" / f"{name}.json"
    if not description.exists():
        return name, f"no case description {description.relative_to(ROOT)}"
    result = subprocess.run([sys.executable, "dv/model/gen_vectors.py", "--case", str(description),
                             "--out", str(vectors / name)], cwd=ROOT, capture_output=True,
                            text=True)
    if result.returncode != 0:
        return name, f"vector generation failed: {(result.stdout + result.stderr).strip()[-200:]}"
    return name, None


def write_status(path, results):
    lines = []
    for raw in path.read_text().splitlines():
        fields = raw.split("\t")
        if not raw.startswith("#") and fields[0] in results and len(fields) == len(COLUMNS):
            fields[-1] = results[fields[0]]
            raw = "\t".join(fields)
        lines.append(raw)
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default=os.environ.get("ERY_SIM_CMD"),
                        help="simulator command template, as the regression runner takes it")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one run")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--waivers", default=WAIVERS)
    parser.add_argument("--known", default=KNOWN, help="known-issues list of surviving mutants")
    parser.add_argument("--proofs", default=PROOFS)
    parser.add_argument("--lists", nargs="+", default=list(DEFAULT_LISTS))
    parser.add_argument("--only", nargs="+", default=[], help="mutant ids to run")
    parser.add_argument("--work", default=WORK)
    parser.add_argument("--record", action="store_true", help="write each result into the table")
    parser.add_argument("--copy-only", action="store_true",
                        help="prepare the mutated copies without running them")
    args = parser.parse_args()
    if not args.sim and not args.copy_only:
        raise SystemExit("no simulator command: pass --sim or set ERY_SIM_CMD")
    start = time.time()

    table = ROOT / args.table
    rows = read_table(table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        raise SystemExit("no mutant selected")
    waivers = read_waivers(ROOT / args.waivers)
    known = read_known(ROOT / args.known)
    proved = read_proofs(rows, ROOT / args.proofs)
    unproved = read_unproved(rows)
    overlap = sorted(set(waivers) & set(proved))
    if overlap:
        raise SystemExit(f"{', '.join(overlap)} both waived and proved equivalent")
    tests = {}
    seen = set()
    for pattern in args.lists:
        paths = sorted(glob.glob(str(ROOT / pattern)))
        if not paths and "*" not in pattern and pattern != DEFAULT_LISTS[-1]:
            raise SystemExit(f"test list {pattern} is missing")
        for path in paths:
            read_tests(Path(path), tests, seen)
    work = ROOT / args.work
    vectors = work / "vectors"
    work.mkdir(parents=True, exist_ok=True)
    print(f"mutants: {len(rows)} rows, {len(waivers)} waivers, {len(proved)} proved equivalent, "
          f"{len(unproved)} unproved, {len(tests)} tests listed, "
          f"{args.jobs} jobs", flush=True)

    # Sort out rows that cannot run
    results = {}
    runnable = []
    for row in rows:
        missing = line_check(row)
        if missing:
            results[row["id"]] = ("dropped", missing, 0.0)
        elif row["test"] not in tests:
            results[row["id"]] = ("not run", f"test {row['test']} is in no test list", 0.0)
        else:
            runnable.append(row)
    names = sorted({row["test"] for row in runnable})

    # Prepare the copies alone, for the equivalence proofs
    if args.copy_only:
        for row in runnable:
            if case_of(tests[row["test"]]):
                make_vectors(case_of(tests[row["test"]]), vectors)
            make_copy(work / row["id"], row, tests[row["test"]], vectors)
            print(f"copy: {row['id']} in {(work / row['id']).relative_to(ROOT)}", flush=True)
        for key, (verdict, detail, _) in results.items():
            print(f"copy: {key} {verdict}: {detail}")
        return 1 if results else 0

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Generate the vectors once per case
        cases = sorted({case_of(tests[name]) for name in names if case_of(tests[name])})
        broken_cases = {}
        for name, problem in pool.map(lambda case: make_vectors(case, vectors), cases):
            print(f"vectors: {name} {problem or 'ready'}", flush=True)
            if problem:
                broken_cases[name] = problem

        # Run every catching test without a fault first
        def baseline(name):
            test = tests[name]
            case = case_of(test)
            if case and Path(case).name in broken_cases:
                return name, ("not run", broken_cases[Path(case).name], 0.0)
            folder = work / "baseline" / name
            make_copy(folder, None, test, vectors)
            return name, run_one(folder, test, args.sim, args.timeout)

        healthy = set()
        for name, (verdict, detail, seconds) in pool.map(baseline, names):
            state = "PASS" if verdict == "survived" else "FAIL"
            print(f"baseline: {state} {name} {seconds:.1f} s  {detail}", flush=True)
            if verdict == "survived":
                healthy.add(name)

        # Run the mutants
        def mutant(row):
            if row["test"] not in healthy:
                return row, ("not run", f"test {row['test']} fails without the fault", 0.0)
            folder = work / row["id"]
            make_copy(folder, row, tests[row["test"]], vectors)
            return row, run_one(folder, tests[row["test"]], args.sim, args.timeout)

        futures = [pool.submit(mutant, row) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, outcome = future.result()
            results[row["id"]] = outcome

    # Report in table order
    passed = failed = waived = equivalent = known_survivors = open_proofs = 0
    labels = {"killed": "KILLED", "survived": "SURVIVED", "not run": "NOT RUN", "dropped": "DROPPED"}
    for row in rows:
        verdict, detail, seconds = results[row["id"]]
        label = labels[verdict]
        if verdict == "killed":
            passed += 1
        elif row["id"] in proved:
            equivalent += 1
            label = f"EQUIVALENT ({verdict})"
            detail = f"{detail}; proof: {proved[row['id']]}"
        elif verdict == "survived" and row["id"] in unproved:
            open_proofs += 1
            label = "UNPROVED (survived)"
            detail = f"{detail}; no proof decided it, see doc/known_issues.rst"
        elif row["id"] in waivers:
            waived += 1
            label = f"WAIVED ({verdict})"
            detail = f"{detail}; waiver: {waivers[row['id']]}"
        elif verdict == "survived" and row["id"] in known:
            known_survivors += 1
            label = "KNOWN (survived)"
            detail = f"{detail}; known issue: {known[row['id']]}"
        else:
            failed += 1
        print(f"{label:18s} {row['id']} {row['unit']:9s} {row['class']:8s} {row['operator']:16s} "
              f"{row['test']:24s} {seconds:6.1f} s  {detail}", flush=True)

    if args.record:
        status = {}
        for key, value in results.items():
            status[key] = value[0]
            if value[0] != "killed" and key in proved:
                status[key] = "equivalent"
            elif value[0] != "killed" and key in waivers:
                status[key] = "waived"
            elif value[0] == "survived" and key in unproved:
                status[key] = "unproved"
        write_status(table, status)
        print(f"mutants: results written into {args.table}")
    print(f"mutants: {equivalent} proved equivalent, {open_proofs} unproved, {waived} waived, "
          f"{known_survivors} known survivors in {args.known}, run time {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed, {open_proofs} unproved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

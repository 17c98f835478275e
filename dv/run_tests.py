#!/usr/bin/env python3
"""Regression runner

Runs every line of the given test lists, in parallel, and prints one result line per test,
the reasons of every failure and a closing 'N passed, N failed' line. A simulation passes only
when the simulator exits 0 and its log holds 'TEST PASSED' and no 'TEST FAILED'. A case
simulation (+case=DIR) must also pass the model's comparison, and a ring simulation
(+ring=DIR) must pass it on each of the six instance folders DIR/inst0 to DIR/inst5. A
simulation that asks for a simulator option (@name) whose variable ERY_SIM_OPT_NAME is not set
is not run and fails on its own. A pytest line that names a folder runs each test_*.py file of
it as a test of its own. Tests named in the known-failures file are reported but do not fail
the run. A known pytest failure is named by its node id (pytest:FILE::TEST): that test runs as
an item of its own and its file runs without it, so any other failure of the file still fails.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RING_INSTANCES = 6


def pytest_targets(path, number, target):
    # Split a folder by file, so that its files share out the jobs
    folder = ROOT / target
    if not folder.is_dir():
        return [target]
    files = sorted(str(file.relative_to(ROOT)) for file in folder.glob("test_*.py"))
    if not files:
        raise SystemExit(f"{path}:{number}: {target} holds no test_*.py file")
    return files


def read_list(path):
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] == "@pytest":
            for target in pytest_targets(path, number, words[1]):
                tests.append({"name": f"pytest:{target}", "kind": "pytest",
                              "args": [target, *words[2:]]})
            continue
        if len(words) < 4:
            raise SystemExit(f"{path}:{number}: expected '<name> <filelist> <top> <seed> [+args]'")
        tests.append({
            "name": words[0],
            "kind": "sim",
            "filelist": words[1],
            "top": words[2],
            "seed": words[3],
            "args": words[4:],
        })
    return tests


def read_known(path):
    known = {}
    if path and Path(path).exists():
        for raw in Path(path).read_text().splitlines():
            line = raw.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def split_known_pytest(tests, known):
    # Run each known pytest failure as an item of its own, and its file without it
    items = {test["name"]: test for test in tests if test["kind"] == "pytest"}
    for name in known:
        if not name.startswith("pytest:"):
            continue
        node = name[len("pytest:"):]
        if "::" not in node:
            raise SystemExit(f"known failure {name} names a whole file, list its test as "
                             f"pytest:FILE::TEST")
        parent = items.get(f"pytest:{node.split('::', 1)[0]}")
        if parent is None:
            continue
        parent["args"] += ["--deselect", node]
        tests.append({"name": name, "kind": "pytest", "args": [node]})
    return tests


def option_variable(option):
    return f"ERY_SIM_OPT_{option.upper().replace('-', '_')}"


def run_sim(test, sim_template, log_dir, timeout):
    plusargs = [arg for arg in test["args"] if not arg.startswith("@")]
    options = [arg[1:] for arg in test["args"] if arg.startswith("@")]
    log = log_dir / f"{test['name']}.log"
    start = time.time()

    # Fail this test alone when an option it asks for is not defined
    missing = [f"simulator option @{option} needs {option_variable(option)} in the environment"
               for option in options if option_variable(option) not in os.environ]
    if missing:
        log.write_text("".join(f"RUNNER: {reason}, so the test was not run\n" for reason in missing))
        return missing, time.time() - start, log

    command = sim_template.format(
        filelist=test["filelist"],
        top=test["top"],
        seed=test["seed"],
        plusargs=" ".join(shlex.quote(arg) for arg in plusargs),
        options=" ".join(os.environ[option_variable(option)].format(seed=test["seed"])
                         for option in options),
    )
    try:
        result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True,
                                timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) \
            else (expired.stdout or "")
        output += f"\nRUNNER: wall-clock time-out after {timeout} s\n"
        code = -1
    log.write_text(f"$ {command}\n{output}")
    reasons = []
    if code != 0:
        reasons.append(f"exit {code}")
    if "TEST PASSED" not in output:
        reasons.append("no TEST PASSED")
    if "TEST FAILED" in output:
        reasons.append("TEST FAILED")

    # Compare a case run with the model, and a ring run instance by instance
    case = next((arg.split("=", 1)[1] for arg in plusargs if arg.startswith("+case=")), None)
    ring = next((arg.split("=", 1)[1] for arg in plusargs if arg.startswith("+ring=")), None)
    folders = [case] if case else []
    if ring:
        folders += [f"{ring}/inst{instance}" for instance in range(RING_INSTANCES)]
    if not reasons:
        for folder in folders:
            if not (ROOT / folder).is_dir():
                reasons.append(f"no vectors in {folder}")
                continue
            compare = subprocess.run([sys.executable, "dv/model/compare.py", folder], cwd=ROOT,
                                     capture_output=True, text=True)
            with log.open("a") as handle:
                handle.write(compare.stdout + compare.stderr)
            if compare.returncode != 0:
                reasons.append(f"model comparison failed on {folder}")
    return reasons, time.time() - start, log


def run_pytest(test, log_dir, timeout):
    log = log_dir / f"{test['name'].replace('/', '_').replace(':', '_')}.log"
    start = time.time()
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", *test["args"]]
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        output, code = f"RUNNER: wall-clock time-out after {timeout} s\n", -1
    log.write_text(output)
    reasons = [] if code == 0 else [f"pytest exit {code}"]
    passed = failed = 0
    for match in re.finditer(r"(\d+) (passed|failed|error)", output):
        if match.group(2) == "passed":
            passed = int(match.group(1))
        else:
            failed += int(match.group(1))
    if code == 0 and passed == 0:
        reasons.append("pytest ran no test")
    return reasons, time.time() - start, log, passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--sim", required=True, help="simulator command template")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--filter", default="")
    parser.add_argument("--logs", default="build/test")
    args = parser.parse_args()

    tests = []
    for path in args.lists:
        if not Path(ROOT / path).exists():
            raise SystemExit(f"test list {path} is missing")
        tests += read_list(ROOT / path)
    known = read_known(ROOT / args.known)
    tests = split_known_pytest(tests, known)
    tests = [test for test in tests if args.filter in test["name"]]
    if not tests:
        raise SystemExit("no test selected")
    log_dir = ROOT / args.logs
    log_dir.mkdir(parents=True, exist_ok=True)

    passed = failed = known_failed = 0
    failures = []
    print(f"Running {len(tests)} test items on {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test in tests:
            if test["kind"] == "pytest":
                futures[pool.submit(run_pytest, test, log_dir, args.timeout)] = test
            else:
                futures[pool.submit(run_sim, test, args.sim, log_dir, args.timeout)] = test
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            try:
                result = future.result()
            except Exception as error:
                # Fail the test whose runner broke, and go on with the others
                result = ([f"runner error: {error!r}"], 0.0,
                          log_dir / f"{test['name'].replace('/', '_').replace(':', '_')}.log", 0, 1)
                result[2].write_text(f"RUNNER: {error!r}\n")
            reasons, seconds, log = result[:3]
            name = test["name"]
            if test["kind"] == "pytest":
                count_pass, count_fail = result[3], result[4]
            else:
                count_pass, count_fail = (0, 1) if reasons else (1, 0)
            if reasons and name in known:
                known_failed += max(count_fail, 1)
                passed += count_pass
                print(f"KNOWN  {name:50s} {seconds:7.1f} s  {', '.join(reasons)} ({known[name]})",
                      flush=True)
            elif reasons:
                failed += max(count_fail, 1)
                passed += count_pass
                failures.append(f"{name}: {', '.join(reasons)}")
                print(f"FAIL   {name:50s} {seconds:7.1f} s  {', '.join(reasons)}  log: "
                      f"{log.relative_to(ROOT)}", flush=True)
            else:
                passed += count_pass
                note = "  (listed as known failure, now passes)" if name in known else ""
                print(f"PASS   {name:50s} {seconds:7.1f} s{note}", flush=True)

    if known_failed:
        print(f"{known_failed} known failures, listed in {args.known}")
    if failures:
        print("Failed:")
        for line in sorted(failures):
            print(f"  {line}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

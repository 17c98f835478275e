#!/usr/bin/env python3
"""Summary table of make pnr, one row per layout top."""

import argparse
import os
import re
import sys

from pnr_check import CORNERS, problems_of, read_signoff

SYNTH_FIGURE = re.compile(r"^\s+(cells|registers|area)\s+(\S+)$")
SYNTH_VERDICT = re.compile(r"^synth summary: (pass|FAIL)$")
FLOW_TIME = re.compile(r"^pnr: \S+ flow exit 0 after (\d+) s$")
COLUMNS = ("Top", "Cells", "Area um2", "Registers", "Cells routed",
           "WC setup WNS/TNS", "WC hold WNS/TNS", "BC setup WNS/TNS", "BC hold WNS/TNS",
           "Unrouted", "DRC", "Flow s", "Check", "Equivalence")


def read_lines(path):
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return handle.read().splitlines()


def synth_row(folder):
    figures = {}
    verdict = "missing"
    for line in read_lines(f"{folder}/synth/summary.txt") or []:
        match = SYNTH_FIGURE.match(line)
        if match:
            figures[match.group(1)] = match.group(2)
        match = SYNTH_VERDICT.match(line)
        if match:
            verdict = match.group(1)
    area = figures.get("area", "missing")
    if area != "missing":
        area = f"{float(area):.0f}"
    return figures.get("cells", "missing"), area, figures.get("registers", "missing"), verdict


def top_row(impl, top):
    folder = f"{impl}/{top}"
    problems = []

    # Synthesis
    cells, area, registers, synth_verdict = synth_row(folder)
    if synth_verdict != "pass":
        problems.append(f"synthesis {synth_verdict}")

    # Layout time
    flow_time = "missing"
    for line in read_lines(f"{folder}/pnr.log") or []:
        match = FLOW_TIME.match(line)
        if match:
            flow_time = match.group(1)
    if flow_time == "missing":
        problems.append("layout did not finish")

    # Sign-off
    signoff = f"{folder}/flow/signoff.out"
    if os.path.exists(signoff):
        corners, figures = read_signoff(signoff)
        signoff_problems = problems_of(corners, figures)
    else:
        corners, figures = {}, {}
        signoff_problems = ["no sign-off"]
    problems += signoff_problems
    slacks = []
    for corner in CORNERS:
        if corner in corners:
            setup_ws, setup_tns, hold_ws, hold_tns = corners[corner]
            slacks += [f"{setup_ws:.1f} / {setup_tns:.1f}", f"{hold_ws:.1f} / {hold_tns:.1f}"]
        else:
            slacks += ["missing", "missing"]

    # Equivalence
    verdict = read_lines(f"{folder}/eq/verdict")
    equivalence = "equivalent" if verdict == ["equivalent"] else "not proved"
    if equivalence != "equivalent":
        problems.append("equivalence not proved")

    row = [top, cells, area, registers, figures.get("cells", "missing"), *slacks,
           figures.get("unrouted_nets", "missing"), figures.get("drc_violations", "missing"),
           flow_time, "pass" if not signoff_problems else "FAIL", equivalence]
    return row, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--impl", required=True, help="the folder that holds one folder per top")
    parser.add_argument("--out", help="also write the table here")
    parser.add_argument("tops", nargs="+")
    args = parser.parse_args()

    rows = [list(COLUMNS)]
    failures = []
    passed = 0
    for top in args.tops:
        row, problems = top_row(args.impl, top)
        rows.append(row)
        failures += [f"{top}: {problem}" for problem in problems]
        passed += not problems

    # Netlist tests of the three tops
    gate_results = []
    for folder, name in (("gate_sim", "block"), ("gate_sim_global", "global"),
                         ("gate_sim_pre", "preprocessor")):
        verdict = read_lines(f"{args.impl}/{folder}/verdict")
        result = "passed" if verdict == ["passed"] else "failed or not run"
        gate_results.append(f"{name} {result}")
        if result != "passed":
            failures.append(f"{name} netlist tests {result}")
    gate_result = ", ".join(gate_results)

    widths = [max(len(row[column]) for row in rows) for column in range(len(COLUMNS))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in rows]
    lines.insert(1, "  ".join("-" * width for width in widths))
    lines.append(f"netlist tests: {gate_result}")
    lines += [f"FAIL {failure}" for failure in failures]
    lines.append(f"pnr summary: {passed} of {len(args.tops)} tops pass, netlist tests {gate_result}, "
                 + ("FAIL" if failures else "pass"))

    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

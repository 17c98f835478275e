#!/usr/bin/env python3
"""Judge one routed unit by its sign-off figures: every net routed, no violation, no negative slack."""

import argparse
import re
import sys

CORNER = re.compile(
    r"^signoff: corner (\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")
FIGURE = re.compile(r"^signoff: (unrouted_nets|drc_violations|cells|core_area_um2) (\S+)$")
CORNERS = ("WC", "BC")
FIGURES = ("unrouted_nets", "drc_violations", "cells", "core_area_um2")


def read_signoff(path):
    """Slack per corner and the counted figures of one sign-off log."""
    corners = {}
    figures = {}
    with open(path) as log:
        for line in log:
            line = line.strip()
            match = CORNER.match(line)
            if match:
                corners[match.group(1)] = [float(value) for value in match.groups()[1:]]
                continue
            match = FIGURE.match(line)
            if match:
                figures[match.group(1)] = match.group(2)
    return corners, figures


def problems_of(corners, figures):
    problems = []
    for corner in CORNERS:
        if corner not in corners:
            problems.append(f"no figures for corner {corner}")
            continue
        setup_ws, _, hold_ws, _ = corners[corner]
        if setup_ws < 0:
            problems.append(f"negative setup slack at {corner}")
        if hold_ws < 0:
            problems.append(f"negative hold slack at {corner}")
    for name in FIGURES:
        value = figures.get(name, "missing")
        if not value.isdigit():
            problems.append(f"{name} missing")
        elif name in ("unrouted_nets", "drc_violations") and int(value) != 0:
            problems.append(f"{name} {value}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--flow", required=True, help="the unit's flow folder")
    args = parser.parse_args()

    corners, figures = read_signoff(f"{args.flow}/signoff.out")
    for corner in CORNERS:
        if corner in corners:
            setup_ws, setup_tns, hold_ws, hold_tns = corners[corner]
            print(f"pnr check: {args.top} {corner} setup WNS {setup_ws:.1f} TNS {setup_tns:.1f} "
                  f"hold WNS {hold_ws:.1f} TNS {hold_tns:.1f} ps")
    for name in FIGURES:
        print(f"pnr check: {args.top} {name} {figures.get(name, 'missing')}")

    problems = problems_of(corners, figures)
    for problem in problems:
        print(f"pnr check: {args.top} FAIL: {problem}")
    if not problems:
        print(f"pnr check: {args.top} pass")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Layout database cleanup"""

import argparse
import os
import shutil
import sys

# Final results of the flow that stay beside the reports and logs
KEEP = ("6_final.v", "6_final.sdc", "6_final.spef", "6_final.gds")


def disk_use(path):
    """Bytes on disk under path, counted as du counts them."""
    if not os.path.lexists(path):
        return 0
    if not os.path.isdir(path) or os.path.islink(path):
        return os.lstat(path).st_blocks * 512
    total = os.lstat(path).st_blocks * 512
    for folder, subfolders, files in os.walk(path):
        for name in subfolders + files:
            total += os.lstat(os.path.join(folder, name)).st_blocks * 512
    return total


def megabytes(size):
    return f"{size / 2**20:,.0f} MB"


def passed(folder):
    """Problems that make the top a failed run, whose files must stay."""
    problems = []
    verdict = os.path.join(folder, "eq", "verdict")
    if not os.path.exists(verdict) or open(verdict).read().split() != ["equivalent"]:
        problems.append("no equivalence verdict")
    if not os.path.exists(os.path.join(folder, "flow", "signoff.out")):
        problems.append("no sign-off")
    return problems


def doomed(folder, top, platform):
    """Paths to remove: the stage results, the flow's objects and the prover's input copies."""
    flow = os.path.join(folder, "flow")
    results = os.path.join(flow, "results", platform, top, "base")
    paths = []
    if os.path.isdir(results):
        paths += [os.path.join(results, name) for name in sorted(os.listdir(results))
                  if name not in KEEP]
    paths.append(os.path.join(flow, "objects"))
    paths.append(os.path.join(folder, "eq", "in"))
    return [path for path in paths if os.path.lexists(path)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--folder", required=True, help="the top's folder under the impl folder")
    parser.add_argument("--platform", default="asap7")
    args = parser.parse_args()

    # Refuse a top that has not passed
    problems = passed(args.folder)
    for problem in problems:
        print(f"pnr clean: {args.top} FAIL: {problem}, files kept")
    if problems:
        return 1

    results = os.path.join(args.folder, "flow", "results", args.platform, args.top, "base")
    missing = [name for name in KEEP[:2] if not os.path.exists(os.path.join(results, name))]
    if missing:
        print(f"pnr clean: {args.top} FAIL: {', '.join(missing)} missing, files kept")
        return 1

    # Remove the databases and list them
    before = disk_use(args.folder)
    lines = []
    removed = 0
    for path in doomed(args.folder, args.top, args.platform):
        size = disk_use(path)
        removed += size
        lines.append(f"{size:>14,}  {os.path.relpath(path, args.folder)}")
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path)
        else:
            os.remove(path)
    lines.append(f"{removed:>14,}  total")
    with open(os.path.join(args.folder, "removed.txt"), "w") as listing:
        listing.write("\n".join(lines) + "\n")

    after = disk_use(args.folder)
    print(f"pnr clean: {args.top} held {megabytes(before)}, removed {megabytes(removed)} "
          f"in {len(lines) - 1} paths, {megabytes(after)} left")
    return 0


if __name__ == "__main__":
    sys.exit(main())

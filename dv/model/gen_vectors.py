#!/usr/bin/env python3
# Vector generator for top-level cases

import argparse
import os
import shutil
import sys
import time

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from model import cases, gen_global, ring, spec, stim, system  # noqa: E402

SET_FILES = ("stim.txt", "expect.txt", "neighbour.txt")


def write_set(folder, commands, prediction):
    os.makedirs(folder, exist_ok=True)
    stim.write_stim(os.path.join(folder, "stim.txt"), commands)
    stim.write_outputs(os.path.join(folder, "expect.txt"), prediction.outputs)
    stim.write_neighbours(os.path.join(folder, "neighbour.txt"), prediction.outputs.neighbours)


def summary(name, commands, prediction, builder, began):
    outputs = prediction.outputs
    dont_care = sum(1 for frame in outputs.frames if frame.dont_care)
    crossings = outputs.figures["crossings"]
    writes = sum(1 for cmd in commands if cmd.kind == "W")
    refused = sum(1 for cmd in commands if cmd.kind == "W" and cmd.args[3])
    reads = sum(1 for cmd in commands if cmd.kind == "R")
    cut = sum(1 for cmd in commands if cmd.kind == "U")
    held = sum(1 for cmd in commands if cmd.kind == "H")
    either = sum(1 for cmd in commands if cmd.kind == "R" and len(cmd.args) > 4 and cmd.args[4] is not None)
    absent = [sum(1 for frame in outputs.frames if not frame.dont_care and (frame.beats[9] >> bit) & 1)
              for bit in (96, 97)]
    flagged = sum(1 for frame in outputs.frames
                  if not frame.dont_care and (frame.beats[9] >> spec.BEAT_ANOMALY_FLAG_BIT) & 1)
    print(f"gen_vectors: {name}: {crossings} crossings, {len(outputs.frames)} frames ({dont_care} without content), "
          f"{len(outputs.cut)} frames cut by a reset, "
          f"{len(outputs.events)} events, {writes} writes ({refused} refused), {reads} reads, "
          f"{cut} writes cut by a reset, {held} transfers held through a reset, {either} reads of either of two values, "
          f"ALIGN_DELAY {builder.align_delay}, low side absent in {absent[0]} frames, high side in {absent[1]}, "
          f"anomaly flag in {flagged}, "
          f"{time.time() - began:.1f} s")
    for note in sorted(set(prediction.notes)):
        print(f"gen_vectors: {name}: note: {note}")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write stim.txt, expect.txt and neighbour.txt for one case")
    parser.add_argument("--case", required=True, help="case description (JSON)")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args(argv)

    name = os.path.splitext(os.path.basename(args.case))[0]
    began = time.time()
    print(f"gen_vectors: {name}: building the script")

    # Cases of the global stage have their own generator
    raw = cases.load(args.case)
    if raw.get("kind") == "global":
        try:
            gen_global.generate(raw, args.out, name)
        except (gen_global.GlobalCaseError, ValueError, KeyError) as error:
            print(f"gen_vectors: {name}: {error}", file=sys.stderr)
            return 1
        print(f"gen_vectors: {name}: {time.time() - began:.1f} s")
        return 0

    # Cases of the tower preprocessor too
    if raw.get("kind") == "pre":
        from model import gen_pre, pre_cycle
        try:
            gen_pre.generate(raw, args.out, name)
        except (pre_cycle.PreCaseError, ValueError, KeyError) as error:
            print(f"gen_vectors: {name}: {error}", file=sys.stderr)
            return 1
        print(f"gen_vectors: {name}: {time.time() - began:.1f} s")
        return 0

    # Chains of preprocessors into one instance
    if raw.get("kind") == "pre_chain":
        from model import gen_pre_chain, pre_cycle
        try:
            gen_pre_chain.generate(raw, args.out, name)
        except (pre_cycle.PreCaseError, system.CaseError, ValueError, KeyError) as error:
            print(f"gen_vectors: {name}: {error}", file=sys.stderr)
            return 1
        print(f"gen_vectors: {name}: {time.time() - began:.1f} s")
        return 0

    try:
        description = cases.load(args.case)
        if "ring" in description:
            print(f"gen_vectors: {name}: playing the ring of six instances")
            sets = ring.generate({key: value for key, value in description.items() if key != "global"})
        else:
            sets = None
            commands, prediction, builder = cases.generate(description)
    except (system.CaseError, ValueError, KeyError) as error:
        print(f"gen_vectors: {name}: {error}", file=sys.stderr)
        return 1

    if sets is None:
        if "accuracy" in description:
            from model import accuracy
            if not accuracy.case_accuracy(f"gen_vectors: {name}", description["accuracy"], prediction):
                return 1
        write_set(args.out, commands, prediction)
        summary(name, commands, prediction, builder, began)
        return 0

    # Each instance gets its own set, and the top folder a copy of the case's instance
    for instance, (commands, prediction, builder) in enumerate(sets):
        write_set(os.path.join(args.out, f"inst{instance}"), commands, prediction)
        summary(f"{name}/inst{instance}", commands, prediction, builder, began)

    # A chip case adds the global stage's script and frames, before the top folder's expect.txt marks the set done
    if "global" in description:
        try:
            from model import gen_chip
            gen_chip.write(description, sets, args.out, name)
        except (system.CaseError, ValueError, KeyError, ImportError) as error:
            print(f"gen_vectors: {name}: {error}", file=sys.stderr)
            return 1
    chosen = description.get("instance", 0)
    for file_name in SET_FILES:
        shutil.copyfile(os.path.join(args.out, f"inst{chosen}", file_name), os.path.join(args.out, file_name))
    print(f"gen_vectors: {name}: top folder holds instance {chosen}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# Compare a top-level run with the model

import argparse
import os
import sys
from collections import Counter

import numpy as np

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..")))

from model import fixed, spec, stim, system  # noqa: E402

BEAT0_FIELDS = (("crossing ID", 0, 12), ("instance", 12, 3), ("menu ID", 16, 16), ("bad links", 32, 24),
                ("ID locked", 56, 1), ("new menu", 57, 1), ("anomaly flag copy", spec.BEAT_ANOMALY_FLAG_COPY_BIT, 1),
                ("no anomaly score", spec.BEAT_ANOMALY_MISSING_BIT, 1), ("jets sent", 64, 4), ("e/gamma sent", 68, 4),
                ("sequence", 72, 8), ("taus sent", 80, 4))
MONITOR_FIELDS = (("out-of-time flagged", spec.BEAT_FLAGGED_LSB, spec.OOT_COUNT_BITS),
                  ("out-of-time rejected", spec.BEAT_REJECTED_LSB, spec.OOT_COUNT_BITS),
                  ("rejected ET", spec.BEAT_REJECTED_ET_LSB, spec.OOT_ET_BITS),
                  ("low side absent", spec.BEAT_LOW_ABSENT_BIT, 1),
                  ("high side absent", spec.BEAT_HIGH_ABSENT_BIT, 1),
                  ("anomaly score", spec.BEAT_ANOMALY_SCORE_LSB, spec.ANOMALY_SCORE_BITS),
                  ("anomaly flag", spec.BEAT_ANOMALY_FLAG_BIT, 1),
                  ("anomaly saturated region", spec.BEAT_ANOMALY_SAT_BIT, 1))
ANOMALY_BEATS = (0, spec.BEAT_MONITOR)
WORD_NAMES = (("low", "jet"), ("low", "piece"), ("high", "jet"), ("high", "piece"))
WORD_HEADER = (("valid", spec.NB_VALID_BIT, 1), ("kind", spec.NB_KIND_BIT, 1),
               ("crossing ID", spec.NB_BCID_LSB, spec.NB_BCID_BITS), ("check word", spec.NB_CHECK_LSB, spec.NB_CHECK_BITS),
               ("reserved", spec.NB_CHECK_LSB + spec.NB_CHECK_BITS, spec.NB_SLOT_LSB - spec.NB_CHECK_LSB - spec.NB_CHECK_BITS))
PIECE_KINDS = ("none", "local seed", "unassigned subjet", "kind 3")
REPORT_LIMIT = 40


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def describe_beat(beat, expected, actual):
    """Name the fields of one beat that differ."""
    names = []
    if beat == 0:
        for name, lsb, width in BEAT0_FIELDS:
            if field(expected, lsb, width) != field(actual, lsb, width):
                names.append(f"{name} {field(expected, lsb, width):#x} != {field(actual, lsb, width):#x}")
    elif beat in (1, 2, 3, 4, 5):
        kind = "jet" if beat <= 3 else "e/gamma"
        first = 4 * (beat - 1) if beat <= 3 else 4 * (beat - 4)
        for lane in range(4):
            e, a = field(expected, 32 * lane, 32), field(actual, 32 * lane, 32)
            if e != a:
                names.append(f"{kind} {first + lane} {decode_slot(kind, e)} != {decode_slot(kind, a)}")
    elif beat == 6:
        for lane, name in enumerate(("ET", "HT", "Ex", "Ey")):
            e, a = field(expected, 32 * lane, 32), field(actual, 32 * lane, 32)
            if e != a:
                names.append(f"{name} {e:#010x} != {a:#010x}")
    elif beat == 7:
        for lane in range(spec.OUT_TAUS):
            e, a = field(expected, 32 * lane, 32), field(actual, 32 * lane, 32)
            if e != a:
                names.append(f"tau {lane} {decode_slot('tau', e)} != {decode_slot('tau', a)}")
    elif beat == 8:
        for lane in range(spec.OUT_LRJETS):
            e, a = field(expected, 32 * lane, 32), field(actual, 32 * lane, 32)
            if e != a:
                names.append(f"large-radius jet {lane} {decode_slot('lrjet', e)} != {decode_slot('lrjet', a)}")
    elif beat == spec.BEAT_MONITOR:
        used = 0
        for name, lsb, width in MONITOR_FIELDS:
            used |= ((1 << width) - 1) << lsb
            if field(expected, lsb, width) != field(actual, lsb, width):
                names.append(f"{name} {field(expected, lsb, width)} != {field(actual, lsb, width)}")
        if (expected ^ actual) & ~used:
            names.append(f"reserved bits {expected & ~used:#x} != {actual & ~used:#x}")
    else:
        names.append("reserved beat not zero")
    return "; ".join(names)


def describe_menu(crossing, beat=None):
    """The menu of a crossing, with its anomaly fields for a mismatch in beat 0 or 9."""
    if crossing is None or not crossing.menu:
        return "menu ?"
    menu = crossing.menu
    text = f"menu {menu.menu_id:#06x}"
    if beat in ANOMALY_BEATS:
        if menu.anomaly_enable:
            text += (f", anomaly bank {menu.anomaly_bank} s1 {menu.anomaly_shift1} s2 {menu.anomaly_shift2} "
                     f"threshold {menu.anomaly_thr} offset {menu.anomaly_offset}")
        else:
            text += ", anomaly off"
    return text


def decode_slot(kind, value):
    if not value & 1:
        return "(empty)" if value == 0 else f"(invalid {value:#x})"
    if kind == "jet":
        return f"(et {field(value, 1, 21)} eta {field(value, 26, 5)} phi {field(value, 22, 4)} sat {value >> 31})"
    if kind == "lrjet":
        return (f"(et {field(value, 1, 17)} eta {field(value, 22, 5)} phi {field(value, 18, 4)} "
                f"subjets {field(value, 27, 4)} sat {value >> 31})")
    if kind == "tau":
        return (f"(et {field(value, 1, 18)} eta {field(value, 23, 5)} phi {field(value, 19, 4)} "
                f"iso {field(value, 28, 1)} sat {field(value, 29, 1)})")
    return (f"(et {field(value, 1, 14)} eta {field(value, 19, 5)} phi {field(value, 15, 4)} "
            f"iso {field(value, 24, 1)} hoe {field(value, 25, 1)} sat {field(value, 26, 1)})")


def decode_piece(value):
    kind = value & 3
    return (f"({PIECE_KINDS[kind]} sum {field(value, spec.PIECE_SUM_LSB, spec.LRJ_SUM_BITS)} "
            f"subjets {field(value, spec.PIECE_SUBJETS_LSB, spec.LRJ_SUBJETS_BITS)} sat {value >> 31})")


def describe_word(kind, expected, actual):
    """Name the header fields and slots of a neighbour word that differ."""
    names = []
    for name, lsb, width in WORD_HEADER:
        if field(expected, lsb, width) != field(actual, lsb, width):
            names.append(f"{name} {field(expected, lsb, width):#x} != {field(actual, lsb, width):#x}")
    for slot in range(spec.NB_SLOTS):
        lsb = spec.NB_SLOT_LSB + spec.NB_SLOT_BITS * slot
        e, a = field(expected, lsb, spec.NB_SLOT_BITS), field(actual, lsb, spec.NB_SLOT_BITS)
        if e != a:
            if kind == "jet":
                names.append(f"slot {slot} {decode_slot('jet', e)} != {decode_slot('jet', a)}")
            else:
                names.append(f"slot {slot} {decode_piece(e)} != {decode_piece(a)}")
    return "; ".join(names)


def compare_neighbours(report, expected, actual, crossings):
    """Judge the words recorded on the neighbour outputs against neighbour.txt."""
    listed = sorted((c for c in crossings if not c.lost or c.reset_beat is not None), key=lambda c: c.frame_time)
    for index, want in enumerate(expected):
        crossing = listed[index] if index < len(listed) else None
        menu = f"menu {crossing.menu.menu_id:#06x}" if crossing is not None and crossing.menu else "menu ?"
        if index >= len(actual):
            report.add(f"neighbour words of crossing {want.seq}", f"not recorded ({menu})")
            continue
        got = actual[index]
        if got.seq != want.seq:
            report.add(f"neighbour words {index}", f"recorded for crossing {got.seq}, expected crossing {want.seq}")
            continue
        if want.outputs is None:
            continue
        for (side, kind), e, a in zip(WORD_NAMES, want.outputs, got.outputs):
            if e != a:
                report.add(f"crossing {want.seq} {side} side {kind} word",
                           f"expected {e:0{spec.NB_W // 4}x} actual {a:0{spec.NB_W // 4}x} ({menu}): "
                           + describe_word(kind, e, a))
    if len(actual) > len(expected):
        report.add(f"neighbour words {len(expected)}", f"{len(actual)} crossings recorded, {len(expected)} expected")


def decode_jets(beats):
    jets = []
    for index in range(spec.OUT_JETS):
        slot = field(beats[1 + index // 4], 32 * (index % 4), 32)
        if slot & 1:
            jets.append(fixed.Jet(et=field(slot, 1, 21), eta=field(slot, 26, 5), phi=field(slot, 22, 4),
                                  sat=bool(slot >> 31)))
    return jets


def decode_taus(beats):
    taus = []
    for index in range(spec.OUT_TAUS):
        slot = field(beats[7], 32 * index, 32)
        if slot & 1:
            taus.append(fixed.Tau(et=field(slot, 1, 18), eta=field(slot, 23, 5), phi=field(slot, 19, 4),
                                  iso=bool(field(slot, 28, 1)), sat=bool(field(slot, 29, 1))))
    return taus


def decode_lrjets(beats):
    """Return the valid large-radius slots of beat 8 with their lanes."""
    lrjets = []
    for lane in range(spec.OUT_LRJETS):
        slot = field(beats[8], 32 * lane, 32)
        if slot & 1:
            lrjets.append((lane, fixed.LargeJet(et=field(slot, 1, 17), eta=field(slot, 22, 5), phi=field(slot, 18, 4),
                                                subjets=field(slot, 27, 4), sat=bool(slot >> 31))))
    return lrjets


def lrjet_problems(jets, lrjets, menu, merged=False):
    """Check the large-radius slots of one frame against the jets of the same frame. With merged,
    a side was taken, so pieces of a neighbour may add to the sums and counts."""
    problems = []
    positions = {(jet.eta, jet.phi): rank for rank, jet in enumerate(jets)}
    lanes = [lane for lane, _ in lrjets]
    if lanes != list(range(len(lrjets))) or len(lrjets) > menu.lrj_count:
        problems.append(f"large-radius jets in lanes {lanes} with OBJ_COUNTS.lrjets {menu.lrj_count}")
    previous = None
    for lane, lrjet in lrjets:
        if previous is not None and lrjet.et > previous.et:
            problems.append(f"large-radius jet {lane} has ET {lrjet.et} above the {previous.et} of the one before")
        previous = lrjet
    if not jets:
        if lrjets:
            problems.append("large-radius jets sent in a frame without jets")
        return problems
    seed, members = fixed.lrjet_members(jets, menu)
    near = fixed.lrjet_near(jets, menu)
    ranks = []
    for lane, lrjet in lrjets:
        where = f"large-radius jet {lane} at eta {lrjet.eta} phi {lrjet.phi}"
        rank = positions.get((lrjet.eta, lrjet.phi))
        if rank is None:
            problems.append(f"{where} has no sent jet at its seed")
            continue
        ranks.append(rank)
        earlier = [other for other in range(rank) if seed[other] and near[other, rank]]
        if earlier:
            problems.append(f"{where} lies within R of the seed of higher rank {earlier[0]}")
        if jets[rank].et < max(menu.lrj_subjet_thr, menu.lrj_seed_thr):
            problems.append(f"{where} is on jet {rank}, whose ET {jets[rank].et} is below a seed threshold")
        if lrjet.et < min(spec.LRJ_ET_MAX, fixed.round_shift(jets[rank].et, spec.LRJ_ET_SHIFT)):
            problems.append(f"{where} has ET {lrjet.et} below its seed jet's {jets[rank].et} at 1/32 GeV")
        if not merged and lrjet.subjets != int(members[rank].sum()):
            problems.append(f"{where} counts {lrjet.subjets} subjets, {int(members[rank].sum())} jets are its members")
    if len(set(ranks)) != len(ranks):
        problems.append(f"large-radius jets share a seed jet (ranks {ranks})")
    counted = sum(lrjet.subjets for _, lrjet in lrjets)
    subjets = sum(1 for jet in jets if jet.et >= menu.lrj_subjet_thr)
    if not merged and counted > subjets:
        problems.append(f"large-radius jets count {counted} subjets among {subjets} sent subjets")
    return problems


class Report:
    def __init__(self):
        self.problems = []
        self.first = None

    def add(self, where, text):
        if self.first is None:
            self.first = where
        self.problems.append(f"{where}: {text}")


def compare_frames(report, expected, actual, crossings):
    listed = [c for c in sorted((c for c in crossings if not c.lost), key=lambda c: c.frame_time)]
    if len(listed) != len(expected.frames):
        report.add("frames", f"the replayed model lists {len(listed)} frames, expect.txt {len(expected.frames)}")
    for index, (want, got) in enumerate(zip(expected.frames, actual.frames)):
        crossing = listed[index] if index < len(listed) else None
        menu = describe_menu(crossing)
        if want.seq != got.seq:
            report.add(f"frame {index}", f"crossing {got.seq}, expected crossing {want.seq} ({menu})")
        if not want.dont_care and got.dont_care:
            report.add(f"frame {index} crossing {want.seq}", f"actual frame carries unknown bits ({menu})")
        elif not want.dont_care:
            for beat in range(spec.FRAME_BEATS):
                if want.beats[beat] != got.beats[beat]:
                    report.add(f"frame {index} crossing {want.seq} beat {beat}",
                               f"expected {want.beats[beat]:032x} actual {got.beats[beat]:032x} "
                               f"({describe_menu(crossing, beat)}): "
                               + describe_beat(beat, want.beats[beat], got.beats[beat]))
        if crossing is not None and index > 0 and listed[index - 1] is not None:
            spacing = crossing.frame_time - listed[index - 1].frame_time
            actual_spacing = got.cycle - actual.frames[index - 1].cycle
            if spacing != actual_spacing:
                report.add(f"frame {index} crossing {want.seq}",
                           f"arrives {actual_spacing} cycles after the previous frame, expected {spacing}")
    if len(actual.frames) != len(expected.frames):
        report.add(f"frame {min(len(actual.frames), len(expected.frames))}",
                   f"{len(actual.frames)} frames received, {len(expected.frames)} expected")


def compare_cut(report, expected, actual):
    """Judge the frames that a reset cut: the same crossings, the same number of beats and the beats sent."""
    for index, (want, got) in enumerate(zip(expected.cut, actual.cut)):
        where = f"cut frame {index} crossing {want.seq}"
        if want.seq != got.seq:
            report.add(f"cut frame {index}", f"crossing {got.seq}, expected crossing {want.seq}")
            continue
        if want.sent != got.sent:
            report.add(where, f"{got.sent} beats sent before the reset, expected {want.sent}")
        if want.dont_care:
            continue
        for beat in range(min(want.sent, got.sent)):
            if got.beats[beat] is None or want.beats[beat] != got.beats[beat]:
                actual_text = "unknown" if got.beats[beat] is None else f"{got.beats[beat]:032x}"
                report.add(f"{where} beat {beat}", f"expected {want.beats[beat]:032x} actual {actual_text}"
                           + ("" if got.beats[beat] is None else
                              ": " + describe_beat(beat, want.beats[beat], got.beats[beat])))
    if len(actual.cut) != len(expected.cut):
        report.add(f"cut frame {min(len(actual.cut), len(expected.cut))}",
                   f"{len(actual.cut)} frames cut by a reset received, {len(expected.cut)} expected")


def event_beat(words, beat):
    return words[1 + 2 * beat] | (words[2 + 2 * beat] << 64)


def compare_events(report, expected, actual):
    for index, (want, got) in enumerate(zip(expected.events, actual.events)):
        for word in range(spec.EVENT_WORDS):
            if want[word] != got[word]:
                text = f"expected {want[word]:016x} actual {got[word]:016x}"
                if word:
                    beat = (word - 1) // 2
                    text += f" (beat {beat}: {describe_beat(beat, event_beat(want, beat), event_beat(got, beat))})"
                report.add(f"event {index} word {word}", text)
    if len(actual.events) != len(expected.events):
        report.add(f"event {min(len(actual.events), len(expected.events))}",
                   f"{len(actual.events)} events received, {len(expected.events)} expected")


def frame_offset(actual, listed):
    """Cycle of the testbench at the model's cycle 0, as most frames place it."""
    offsets = Counter(frame.cycle - crossing.frame_time for frame, crossing in zip(actual.frames, listed))
    return offsets.most_common(1)[0][0] if offsets else None


def check_order(report, actual, crossings):
    """Follow the model's locks: each opens at its first sequence, and no crossing of a lock is lost,
    repeated or reordered."""
    listed = sorted((c for c in crossings if not c.lost), key=lambda c: c.frame_time)
    offset = frame_offset(actual, listed)
    if offset is None:
        return
    due = {crossing.frame_time + offset: crossing for crossing in listed}
    locks = {}
    for crossing in listed:
        locks.setdefault(crossing.epoch, []).append(crossing)
    rank = {crossing.index: number for lock in locks.values() for number, crossing in enumerate(lock)}
    last_cycle = actual.frames[-1].cycle if actual.frames else None
    previous = {}
    seen = set()
    for index, frame in enumerate(actual.frames):
        crossing = due.get(frame.cycle)
        if crossing is None:
            seq = None if frame.dont_care else field(frame.beats[0], 72, 8)
            report.add(f"frame {index}", f"sequence {seq} at cycle {frame.cycle} belongs to no lock of the model")
            continue
        seen.add(crossing.index)
        epoch = crossing.epoch
        if frame.dont_care or crossing.dont_care:
            previous.pop(epoch, None)
            continue
        seq = field(frame.beats[0], 72, 8)
        before = previous.get(epoch)
        previous[epoch] = (seq, crossing)
        if before is None:
            if seq != crossing.seq % 256:
                report.add(f"frame {index}", f"sequence {seq} at cycle {frame.cycle}, where the model's lock sends "
                                             f"{crossing.seq % 256}")
            continue
        step = (seq - before[0]) % 256
        wanted = (crossing.seq - before[1].seq) % 256
        if step != wanted:
            report.add(f"frame {index}", f"sequence {seq} follows {before[0]} within a lock, expected "
                                         f"{(before[0] + wanted) % 256}: crossing lost, repeated or reordered")

    # Crossings of a lock sent before the last frame and never seen are lost
    for crossing in listed:
        if crossing.index not in seen and crossing.frame_time + offset < last_cycle:
            report.add(f"crossing {crossing.seq}", f"frame {rank[crossing.index]} of its lock is not sent at cycle "
                                                   f"{crossing.frame_time + offset}: crossing lost")


def check_invariants(report, actual, crossings, instance):
    listed = [c for c in sorted((c for c in crossings if not c.lost), key=lambda c: c.frame_time)]
    checked = 0
    for index, (frame, crossing) in enumerate(zip(actual.frames, listed)):
        if crossing.dont_care or crossing.result is None or frame.dont_care:
            continue
        result = crossing.result
        menu = crossing.menu
        jets = decode_jets(frame.beats)
        seeds = fixed.jet_seeds(result.et, menu, instance)
        for jet in jets:
            if not (0 <= jet.phi < 16 and jet.eta < 32 and seeds[jet.eta, jet.phi]):
                report.add(f"frame {index} crossing {crossing.seq}",
                           f"jet at eta {jet.eta} phi {jet.phi} is not a local maximum under the tie rule")
        tau_seeds = fixed.tau_seeds(result.et, menu, instance)
        for tau in decode_taus(frame.beats):
            if not (0 <= tau.phi < 16 and tau.eta < 32 and tau_seeds[tau.eta, tau.phi]):
                report.add(f"frame {index} crossing {crossing.seq}",
                           f"tau at eta {tau.eta} phi {tau.phi} is not a 3 x 3 local maximum under the tie rule")
        merged = bool(menu.lrj_merge) and not all(crossing.absent)
        for problem in lrjet_problems(jets, decode_lrjets(frame.beats), menu, merged):
            report.add(f"frame {index} crossing {crossing.seq}", problem)
        if menu.olr_enable and not menu.olr_jet_priority:
            deta = crossing.deta
            qualifying = [eg for eg in result.egs_sorted if fixed.qualifies(eg, menu)]
            survivors = [jet for jet in result.jets_sorted
                         if not any(fixed.delta_r2(eg, jet, menu, deta) <= menu.olr_cut for eg in qualifying)]
            wanted = {(j.eta, j.phi) for j in survivors[:min(spec.OUT_JETS, menu.jet_count)]}
            for jet in jets:
                if any(fixed.delta_r2(eg, jet, menu, deta) <= menu.olr_cut for eg in qualifying):
                    report.add(f"frame {index} crossing {crossing.seq}",
                               f"jet at eta {jet.eta} phi {jet.phi} lies within the cut of a qualifying e/gamma")
            missing = wanted - {(j.eta, j.phi) for j in jets}
            if missing:
                report.add(f"frame {index} crossing {crossing.seq}",
                           f"jets {sorted(missing)} are outside every cut but were not sent")
        checked += 1
    return checked


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare actual.txt and neighbour_actual.txt with the model")
    parser.add_argument("case", help="vector folder holding stim.txt, expect.txt, neighbour.txt and the actual files")
    parser.add_argument("--limit", type=int, default=REPORT_LIMIT, help="mismatches to print")
    args = parser.parse_args(argv)
    names = ("stim", "expect", "actual", "neighbour", "neighbour_actual")
    paths = {name: os.path.join(args.case, f"{name}.txt") for name in names}
    try:
        commands = stim.read_stim(paths["stim"])
        expected = stim.read_outputs(paths["expect"])
        actual = stim.read_outputs(paths["actual"], with_cycles=True)
        neighbours = stim.read_neighbours(paths["neighbour"])
        recorded = stim.read_neighbours(paths["neighbour_actual"], actual=True)
    except (OSError, ValueError) as error:
        print(f"compare: {error}")
        print("compare: FAILED")
        return 2

    print(f"compare: {args.case}: {len(expected.frames)} frames, {len(expected.cut)} frames cut by a reset and "
          f"{len(expected.events)} events expected, {len(actual.cut)} cut frames received, "
          f"{len(actual.frames)} frames and {len(actual.events)} events received, neighbour words of "
          f"{len(neighbours)} crossings expected and {len(recorded)} recorded")
    try:
        prediction = system.replay(commands, neighbours)
    except system.CaseError as error:
        print(f"compare: the model cannot replay stim.txt: {error}")
        print("compare: FAILED")
        return 2
    instance = next((cmd.args[1] for cmd in commands if cmd.kind == "P" and cmd.args[0] == "instance"), 0)

    report = Report()
    compare_frames(report, expected, actual, prediction.crossings)
    compare_cut(report, expected, actual)
    compare_events(report, expected, actual)
    compare_neighbours(report, neighbours, recorded, prediction.crossings)
    check_order(report, actual, prediction.crossings)
    checked = check_invariants(report, actual, prediction.crossings, instance)
    print(f"compare: invariants checked on {checked} frames")

    if report.problems:
        for line in report.problems[:args.limit]:
            print(f"compare: mismatch: {line}")
        if len(report.problems) > args.limit:
            print(f"compare: {len(report.problems) - args.limit} further mismatches not shown")
        print(f"compare: first failing position: {report.first}")
        print(f"compare: FAILED ({len(report.problems)} mismatches)")
        return 1
    print("compare: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())

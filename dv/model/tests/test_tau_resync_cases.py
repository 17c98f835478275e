# Intent of the tau resync cases

import argparse
import functools
import json
import sys
from pathlib import Path

import pytest

if __name__ == "__main__":
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import cases, spec, system  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"

# One orbit per block, the first block after two orbits
ORBIT = 16
FIRST_BLOCK = 2 * ORBIT
CTRL_RESYNC = ["0x0008", "0x1"]

# Tau list of a crossing read in cycle R waits in the hold from R + 36 to R + 58
OBJECTS_AFTER_READ = spec.FRAME_OFFSET - 2
TAU_LIST_WAIT = 22
LIST_LEAVES = OBJECTS_AFTER_READ - TAU_LIST_WAIT


def sweep_plan():
    """Resyncs 20 to 89 cycles after the lock, too late for a new list to meet an old one."""
    return [(20 + block % 70, (block + block // 10) % 10, False) for block in range(100)]


def meet_plan():
    """Resyncs 10 to 19 cycles after the lock, so the new lock's first lists meet the old ones."""
    return [(10 + block % 10, block // 10, False) for block in range(100)]


def strobe_plan():
    """Resyncs in the cycle of a strobe, which must not lock, and a new lock 10 to 19 cycles later."""
    return [(10 * (1 + block % 8), block % 10, True) for block in range(10)]


PLANS = {
    "tau_resync_sweep": (sweep_plan, "CTRL.RESYNC at 70 consecutive cycle offsets, 20 to 89 cycles after the "
                                     "first crossing of a lock, each new lock after a strobe step of 0 to 9 cycles"),
    "tau_resync_meet": (meet_plan, "CTRL.RESYNC 10 to 19 cycles after the first crossing of a lock and a new lock "
                                   "0 to 9 cycles later, so that the new lock's lists of sequence 0 and 1 wait "
                                   "together with the old lock's"),
    "tau_resync_strobe": (strobe_plan, "CTRL.RESYNC in the cycle of a strobe, which starts no crossing, and a new "
                                       "lock 10 to 19 cycles later"),
}


SHORT = "tau_resync_short"
SHORT_SUMMARY = ("CTRL.RESYNC between the start of a crossing and a strobe stepped 2 to 9 cycles late, so that "
                 "the new lock starts its first crossing 2 to 9 cycles after the last one and loses it, straight "
                 "after a long lock or after a lock of three crossings that shifts the waiting tau lists")


def short_plan():
    """Strobe step s, resync r cycles into the last crossing, and the phase shift d of a lock between."""
    direct = [(step, offset, None) for step in range(2, 10) for offset in range(1, step)]
    shifted = [(step, step - 1, shift - step + 1) for step in range(2, 10) for shift in (9, 10)]
    return direct + shifted


def build_short_case():
    actions = []
    for block, (step, offset, shift) in enumerate(short_plan()):
        first = FIRST_BLOCK + ORBIT * block

        # A lock of three crossings, 10 + shift cycles after the last crossing start
        if shift is not None:
            actions.append({"at": first - 3, "write": CTRL_RESYNC, "phase": 6})
            if shift:
                actions.append({"at": first - 2, "step": shift})

        # Strobe late by step, resync at offset into the next crossing, new lock on bc0 at the strobe
        actions.append({"at": first - 1, "step": step})
        actions.append({"at": first - 1, "write": CTRL_RESYNC, "phase": 9 + offset - step})

    # Take the menu and traffic of the other resync cases
    case = build_case("tau_resync_sweep")
    case.update({
        "description": f"{SHORT_SUMMARY}, with several taus in every crossing whose links are good. Written by "
                       "dv/model/tests/test_tau_resync_cases.py --write",
        "seed": 4170 + len(SHORT),
        "crossings": FIRST_BLOCK + ORBIT * len(short_plan()),
        "actions": actions,
    })
    return case


def build_case(name):
    plan, summary = PLANS[name]
    blocks = plan()
    actions = []
    for block, (offset, step, keep_strobe) in enumerate(blocks):
        first = FIRST_BLOCK + ORBIT * block

        # Relock on the orbit's first crossing, which carries bc0, so the links relock at once
        actions.append({"at": first - 1, "write": CTRL_RESYNC, "phase": (3 * block) % 9})

        # Resync acting at S(first) + offset, then step the strobe that starts the next lock
        actions.append({"at": first, "write": CTRL_RESYNC, "phase": offset - 1})
        stepped = first + offset // spec.XING_CYCLES + 1
        if offset % spec.XING_CYCLES == 0 and not keep_strobe:
            # Move the strobe off the resync's cycle, which tau_resync_strobe covers
            stepped -= 1
            step = step or 5
        if step:
            actions.append({"at": stepped, "step": step})
    return {
        "description": f"{summary}, with several taus in every crossing whose links are good. Written by "
                       "dv/model/tests/test_tau_resync_cases.py --write",
        "seed": 4170 + len(name),
        "instance": 2,
        "orbit_length": ORBIT,
        "crossings": FIRST_BLOCK + ORBIT * len(blocks),
        "skew": {"min": 0, "max": 3},
        "menus": {
            "taus": {
                "menu_id": 29185,
                "jet_size": 1,
                "jet_seed_thr": 32,
                "jet_thr": 160,
                "eg_seed_thr": 48,
                "eg_thr": 96,
                "eg_hoe_cut": 24,
                "eg_iso_cut": 48,
                "tau_seed_thr": 16,
                "tau_thr": 64,
                "tau_iso_cut": 96,
                "tau_iso_shift": 7,
                "tau_cone": 1,
            }
        },
        "menu": "taus",
        "actions": actions,
        "traffic": [{"kind": "random", "mix": {"pileup_em": 0.6, "pileup_had": 0.6, "jets": 40, "egs": 3,
                                               "jet_gev": [10, 40], "jet_sigma": [0.3, 0.5]}}],
    }


@functools.lru_cache(maxsize=None)
def generate(name):
    case = cases.load(CASES / f"{name}.json")
    commands, prediction, builder = cases.generate(case)
    player = system.Player(commands, system.Timing(slow=False))
    player.run()
    resyncs = sorted(t for t, ops in player.apb.items()
                     for op in ops if op.kind == "W" and op.args[0] == system.REG_CTRL and op.args[1] & 1)
    print(f"{name}: {len(prediction.crossings)} crossings played, {len(resyncs)} resyncs")
    return case, prediction, resyncs, player


def locks(prediction):
    """Crossings grouped by phase lock, in start order."""
    groups = {}
    for crossing in sorted(prediction.crossings, key=lambda c: c.start):
        groups.setdefault(crossing.epoch, []).append(crossing)
    return list(groups.values())


def has_taus(crossing):
    return crossing.result is not None and bool(crossing.result.taus_sent)


def relocks(name):
    """For each resync that ends a lock begun on bc0: the lock, the resync cycle and the next lock."""
    _, prediction, resyncs, _ = generate(name)
    groups = locks(prediction)
    found = []
    for group, following in zip(groups[1:], groups[2:]):
        if group[0].seq != 0 or not group[0].bcid_locked:
            continue
        resync = max(t for t in resyncs if t < following[0].start)
        found.append((group, resync, following))
    return found


def meetings(name):
    """New lists that reach the hold while the old lock's list of the same sequence still waits."""
    _, prediction, _, _ = generate(name)
    met = []
    groups = locks(prediction)
    for group, following in zip(groups, groups[1:]):
        old = {c.seq: c for c in group if c.read_time is not None}
        for crossing in following:
            waiting = old.get(crossing.seq)
            if crossing.read_time is None or waiting is None:
                continue
            early = waiting.read_time + OBJECTS_AFTER_READ - (crossing.read_time + LIST_LEAVES)
            if early >= 0:
                met.append((waiting, crossing, early))
    return met


@pytest.mark.parametrize("name", sorted(PLANS))
def test_case_file_matches_its_generator_and_is_listed(name):
    written = json.loads((CASES / f"{name}.json").read_text())
    print(f"{name}: {len(written['actions'])} actions")
    assert written == build_case(name), "rewrite the case with --write"
    listed = {line.split()[0] for line in (ROOT / "dv" / "tb" / "tests.txt").read_text().splitlines()
              if line.strip() and not line.startswith("#")}
    assert name in listed


@pytest.mark.parametrize("name", sorted(PLANS))
def test_taus_in_every_good_crossing(name):
    case, prediction, _, _ = generate(name)
    good = [c for c in prediction.crossings
            if c.result is not None and c.bad_links == 0 and c.index < case["crossings"]]
    counts = [len(c.result.taus_sent) for c in good]
    print(f"{name}: {len(good)} crossings with every link good, taus sent: "
          f"{ {n: counts.count(n) for n in sorted(set(counts))} }")
    assert len(good) >= 30
    assert all(counts), "a crossing with every link good sends no tau"
    for group, resync, _ in relocks(name):
        assert all(has_taus(c) for c in group if c.read_time <= resync)
    assert sum(n >= 2 for n in counts) >= 0.9 * len(counts)


@pytest.mark.parametrize("name", sorted(PLANS))
def test_locks_restart_the_sequence_and_cut_crossings(name):
    _, prediction, resyncs, _ = generate(name)
    blocks = len(PLANS[name][0]())
    assert len(resyncs) == 2 * blocks
    found = relocks(name)
    cut = 0
    full = (1 << spec.NUM_LINKS) - 1
    for group, resync, following in found:
        assert following[0].seq == 0 and following[0].start - group[-1].start >= spec.XING_CYCLES

        # Started before the resync and read after it, so the links' frames are cut at the boundary
        cut += sum(1 for c in group if c.start < resync < c.read_time and c.bad_links == full)
    frames = prediction.outputs.frames
    restarts = sum(1 for frame in frames if frame.seq == 0)
    blank = sum(1 for frame in frames if frame.dont_care)
    print(f"{name}: {len(found)} locks ended by the swept resync, {cut} crossings cut at it, "
          f"{len(frames)} frames, {restarts} of sequence 0, {blank} without content")
    assert len(found) == blocks
    assert cut >= blocks
    assert restarts >= 2 * blocks and blank <= 1


def test_sweep_offsets_and_new_lock_phases():
    name = "tau_resync_sweep"
    offsets, pairs = set(), set()
    for group, resync, following in relocks(name):
        offset = resync - group[0].start
        offsets.add(offset)
        pairs.add((offset % spec.XING_CYCLES, (following[0].start - group[0].start) % spec.XING_CYCLES))
    span = sorted(offsets)
    missing = sorted({(r, g) for r in range(10) for g in range(10)} - pairs)
    print(f"{name}: resync offsets {span[0]} to {span[-1]} ({max_run(span)} consecutive), "
          f"pairs of resync phase and new lock phase missing: {missing}")
    assert max_run(span) >= 30

    # The resync in the cycle of a strobe followed by the next regular strobe is in tau_resync_strobe
    assert missing == [(0, 0)]


def test_sweep_lands_at_every_position_of_a_waiting_list():
    name = "tau_resync_sweep"
    _, prediction, resyncs, _ = generate(name)
    reads = [c.read_time for c in prediction.crossings if c.read_time is not None and has_taus(c)]
    positions = set()
    for t in resyncs:
        positions |= {t - read for read in reads if LIST_LEAVES <= t - read <= OBJECTS_AFTER_READ}
    missing = sorted(set(range(LIST_LEAVES, OBJECTS_AFTER_READ + 1)) - positions)
    print(f"{name}: resyncs at {len(positions)} positions of a waiting tau list with taus, missing {missing}")
    assert not missing
    assert not meetings(name)


def test_meet_new_lists_wait_with_old_ones_of_the_same_sequence():
    name = "tau_resync_meet"
    met = meetings(name)
    shown = [(old.index, new.index, early) for old, new, early in met if has_taus(old) != has_taus(new)]
    print(f"{name}: {len(met)} new lists wait with an old list of the same sequence, {len(shown)} of them "
          f"with a different tau list (old crossing, new crossing, cycles before the old list is taken): "
          f"{shown[:12]}")
    assert {early for _, _, early in shown} >= {0, 1, 2}
    assert len(shown) >= 12
    pairs = {(resync - group[0].start, following[0].start - group[-1].start)
             for group, resync, following in relocks(name)}
    assert {offset for offset, _ in pairs} == set(range(10, 20))
    assert len(pairs) >= 99


def test_strobe_in_the_resync_cycle_starts_nothing():
    name = "tau_resync_strobe"
    _, prediction, resyncs, player = generate(name)
    strobes = {start: cmd for start, cmd in player.xs}
    starts = {c.start for c in prediction.crossings}
    phases = set()
    for group, resync, following in relocks(name):
        assert resync in strobes and resync not in starts

        # The X line of that strobe carries no sequence, so the testbench opens no lock for it
        assert strobes[resync].dut_seq is None
        phases.add((following[0].start - resync) % spec.XING_CYCLES)
    print(f"{name}: new lock phases after a resync in a strobe cycle: {sorted(phases)}")
    assert phases == set(range(spec.XING_CYCLES))


def short_locks():
    """For each lock that loses its first crossing: the lock before it, the resync cycle and the lock."""
    _, prediction, resyncs, _ = generate(SHORT)
    groups = locks(prediction)
    found = []
    for group, following in zip(groups, groups[1:]):
        if following[0].short:
            resync = max(t for t in resyncs if t < following[0].start)
            found.append((group, resync, following))
    return found


def test_short_case_file_matches_its_generator_and_is_listed():
    written = json.loads((CASES / f"{SHORT}.json").read_text())
    print(f"{SHORT}: {len(written['actions'])} actions, {len(short_plan())} short locks planned")
    assert written == build_short_case(), "rewrite the case with --write"
    listed = {line.split()[0] for line in (ROOT / "dv" / "tb" / "tests.txt").read_text().splitlines()
              if line.strip() and not line.startswith("#")}
    assert SHORT in listed


def test_short_locks_at_every_offset():
    found = short_locks()
    offsets = sorted(following[0].start - group[-1].start for group, _, following in found)
    counts = {offset: offsets.count(offset) for offset in sorted(set(offsets))}
    print(f"{SHORT}: {len(found)} short locks, by cycles after the last crossing start: {counts}")
    assert len(found) == len(short_plan())

    # A crossing cannot start in a resync's access cycle, so the resync acts at least one cycle
    # after the last start and the new strobe at least one cycle later
    assert set(offsets) == set(range(2, spec.XING_CYCLES))
    for group, resync, following in found:
        assert group[-1].start < resync < following[0].start


def test_short_locks_lose_their_first_crossing_only():
    _, prediction, _, player = generate(SHORT)
    strobes = {start: cmd for start, cmd in player.xs}
    frames = prediction.outputs.frames
    opened = 0
    for group, _, following in short_locks():
        lost = following[0]
        assert lost.lost and lost.seq == 0 and lost.read_time is None and lost.beats is None
        assert strobes[lost.start].dut_seq == 0 and lost.bcid_locked

        # The old lock's last crossing is sent, and the new lock from sequence number 1 on
        assert not group[-1].lost and group[-1].frame_time is not None
        sent = [c for c in following if not c.lost]
        assert [c.seq for c in sent] == list(range(1, len(sent) + 1))
        assert sent[0].frame_time == lost.start + spec.XING_CYCLES + sent[0].read_time - sent[0].start \
            + spec.FRAME_OFFSET
        opened += 1
    lost_total = sum(1 for c in prediction.crossings if c.short)
    seqs = [frame.seq for frame in frames]
    openings = sum(1 for before, after in zip(seqs, seqs[1:]) if after == 1 and before > 1)
    print(f"{SHORT}: {lost_total} crossings lost to short locks, {openings} locks opening at frame 1, "
          f"{len(frames)} frames")
    assert lost_total == opened and openings == opened
    assert len(frames) == sum(1 for c in prediction.crossings if not c.lost)


def test_short_case_has_taus_in_every_good_crossing():
    case, prediction, _, _ = generate(SHORT)
    good = [c for c in prediction.crossings
            if c.result is not None and c.bad_links == 0 and c.index < case["crossings"]]
    counts = [len(c.result.taus_sent) for c in good]
    print(f"{SHORT}: {len(good)} crossings with every link good, taus sent: "
          f"{ {n: counts.count(n) for n in sorted(set(counts))} }")
    assert len(good) >= 10 * len(short_plan())
    assert all(counts), "a crossing with every link good sends no tau"
    assert sum(n >= 2 for n in counts) >= 0.9 * len(counts)

    # The links relock on the lost crossing's bc0, so the new lock carries taus from its first frame
    for _, _, following in short_locks():
        assert all(has_taus(c) for c in following[1:spec.SLOTS + 2])


def test_short_lock_resyncs_land_at_every_position_of_a_waiting_list():
    _, prediction, _, _ = generate(SHORT)
    reads = [c.read_time for c in prediction.crossings if c.read_time is not None and has_taus(c)]
    positions = {}
    for group, resync, following in short_locks():
        offset = following[0].start - group[-1].start
        for read in reads:
            if LIST_LEAVES <= resync - read <= OBJECTS_AFTER_READ:
                positions.setdefault(resync - read, set()).add(offset)
    missing = sorted(set(range(LIST_LEAVES, OBJECTS_AFTER_READ + 1)) - set(positions))
    print(f"{SHORT}: resyncs before a short lock at {len(positions)} positions of a waiting tau list with "
          f"taus, missing {missing}, offsets at each: { {p: sorted(o) for p, o in sorted(positions.items())} }")
    assert not missing


def max_run(values):
    best = run = 1
    for a, b in zip(values, values[1:]):
        run = run + 1 if b == a + 1 else 1
        best = max(best, run)
    return best


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description="Write the tau resync cases")
    parser.add_argument("--write", action="store_true")
    if parser.parse_args().write:
        for name in sorted(PLANS) + [SHORT]:
            path = CASES / f"{name}.json"
            case = build_short_case() if name == SHORT else build_case(name)
            path.write_text(json.dumps(case, indent=2) + "\n")
            print(f"wrote {path.relative_to(ROOT)}")

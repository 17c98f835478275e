# Resync bursts against the crossing timing rules

import functools
import json
from pathlib import Path

import pytest

from model import cases, spec, system

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
ALL_BAD = (1 << spec.NUM_LINKS) - 1


@functools.cache
def generated(name):
    """The case, its script, the model's prediction and the builder, made once per case."""
    case = json.loads((CASES / f"{name}.json").read_text())
    return (case, *cases.generate(case))


def script_times(commands):
    """Resync access cycles and strobe cycles of a script, counted as the testbench plays it."""
    resyncs, strobes = [], []
    last, shift, pending = None, 0, []
    for cmd in commands:
        if cmd.kind == "S":
            shift += cmd.args[0]
        elif cmd.kind == "X":
            start = 0 if last is None else last + spec.XING_CYCLES + shift
            shift = 0
            strobes.append(start)
            pinned = None
            for op in pending:
                if op.kind == "A":
                    pinned = start + op.args[0]
                elif op.kind == "W" and op.args[0] == system.REG_CTRL and op.args[1] == 1:
                    assert pinned is not None, "a resync of a burst is not pinned"
                    resyncs.append(pinned + 1)
                    pinned = None
                elif op.kind == "B":
                    strobes.append(start + op.args[1])
            pending = []
            last = start
        elif cmd.kind not in ("P", "D"):
            pending.append(cmd)
    return resyncs, sorted(strobes)


def expected_crossings(resyncs, strobes, end):
    """Crossings by the rules of the specification: start, sequence number, lost, old lock."""
    resync_cycles, strobe_cycles = set(resyncs), set(strobes)
    crossings = []
    locked, next_start, last_kept, seq = False, None, None, 0
    for t in range(end):
        strobe = t in strobe_cycles
        if t in resync_cycles:
            locked = False
            continue
        if locked and t == next_start:
            seq += 1
            crossings.append({"start": t, "seq": seq, "lost": False})
            last_kept, next_start = t, t + spec.XING_CYCLES
        elif not locked and strobe:
            lost = last_kept is not None and t - last_kept < spec.XING_CYCLES
            locked, seq, next_start = True, 0, t + spec.XING_CYCLES
            crossings.append({"start": t, "seq": 0, "lost": lost})
            if not lost:
                last_kept = t
    return crossings


def old_lock(crossing, resyncs, align_delay):
    read = crossing["start"] + align_delay
    return any(crossing["start"] < r < read for r in resyncs)


@pytest.mark.parametrize("name", ["resync_burst", "resync_burst_random"])
def test_burst_case_follows_the_resync_rules(name):
    _, commands, prediction, builder = generated(name)
    resyncs, strobes = script_times(commands)
    # Take the crossings from 10 before the first resync to 20 after the last
    low, high = min(resyncs) - 100, max(resyncs) + 200
    model = [c for c in prediction.crossings if low <= c.start <= high]
    expected = [c for c in expected_crossings(resyncs, strobes, high + 1) if low <= c["start"]]
    print(f"{name}: {len(resyncs)} resyncs, {len(expected)} crossings checked, "
          f"{sum(c['lost'] for c in expected)} lost")
    assert [(c.start, c.seq, c.lost) for c in model] == [(c["start"], c["seq"], c["lost"]) for c in expected]

    # A crossing read after a resync that followed its start is sent with every link bad
    old = 0
    for crossing, rule in zip(model, expected):
        if not rule["lost"] and old_lock(rule, resyncs, builder.align_delay):
            assert crossing.bad_links == ALL_BAD, f"crossing at cycle {crossing.start}"
            assert crossing.beats is not None and crossing.words is not None
            old += 1
    assert old >= 7

    # Every crossing that is not lost has a frame at its usual cycle
    sent = [c for c in model if not c.lost]
    assert all(c.frame_time == c.start + builder.align_delay + spec.FRAME_OFFSET for c in sent)


def test_burst_case_cycles():
    # Resyncs act in S0 + 2, 4 and 6 and each next strobe locks, so the seven crossings of S0 - 60
    # to S0 are read after the first resync and the three short locks lose their crossings
    _, commands, prediction, _ = generated("resync_burst")
    resyncs, strobes = script_times(commands)
    s0 = resyncs[0] - 2
    assert resyncs == [s0 + 2, s0 + 4, s0 + 6]
    starts = {c.start: c for c in prediction.crossings}
    assert all(starts[s0 + offset].lost and starts[s0 + offset].seq == 0 for offset in (3, 5, 7))
    assert [starts[s0 + 10 * k].bad_links for k in range(-7, 1)] == [0] + [ALL_BAD] * 7
    assert starts[s0 + 17].seq == 1 and not starts[s0 + 17].lost


def test_burst_draws_each_strobe_before_the_next_resync():
    case, commands, _, _ = generated("resync_burst_random")
    rule = case["resync_bursts"]
    resyncs, strobes = script_times(commands)
    bursts, current = [], [resyncs[0]]
    for previous, at in zip(resyncs, resyncs[1:]):
        if at - previous > spec.XING_CYCLES * 4:
            bursts.append(current)
            current = []
        current.append(at)
    bursts.append(current)
    assert len(bursts) == len(rule["at"])
    for burst in bursts:
        assert rule["count"][0] <= len(burst) <= rule["count"][1]
        assert all(rule["spacing"][0] <= b - a <= rule["spacing"][1] for a, b in zip(burst, burst[1:]))
        for a, b in zip(burst, burst[1:]):
            assert any(a < s < b for s in strobes), f"no strobe between the resyncs of cycles {a} and {b}"
    phases = {burst[0] % spec.XING_CYCLES for burst in bursts}
    assert len(phases) >= 4

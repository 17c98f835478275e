# Intent of the out-of-time rejection cases

import functools
from pathlib import Path

import numpy as np
import pytest

from model import cases, events, fixed, spec

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
KNOWN = {"oot_modes", "oot_threshold_edge", "oot_saturated", "oot_halo", "oot_hot_masked", "oot_pileup_zero",
         "oot_bad_links", "oot_skew_max", "oot_switch", "oot_counter_clear", "oot_spy", "oot_random_off",
         "oot_random_below", "oot_random_all"}
MIN_CROSSINGS = 8
CORE = slice(spec.CORE_FIRST, spec.CORE_FIRST + spec.CORE_COLS)
HALO = [col for col in range(spec.NUM_COLS) if not spec.CORE_FIRST <= col < spec.CORE_FIRST + spec.CORE_COLS]
REG_CTRL, COUNTER_CLEAR, REG_OOT_REJECTED = 0x0008, 0x8, 0x0058
REG_SPY_BASE, SPY_TOWER_WORDS = 0x2000, 384
MONITOR_BEAT = 9


@functools.lru_cache(maxsize=None)
def generate(name):
    case = cases.load(CASES / f"{name}.json")
    commands, prediction, builder = cases.generate(case)
    print(f"{name}: {len(prediction.crossings)} crossings played")
    return case, commands, prediction, builder


def under(name, menu_name=None):
    case, _, prediction, builder = generate(name)
    menu = builder.menus[menu_name or case["menu"]]
    chosen = [c for c in prediction.crossings
              if c.beats is not None and c.menu == menu and c.index < case["crossings"]]
    print(f"{name}: menu {menu_name or case['menu']} decides {len(chosen)} crossings")
    assert len(chosen) >= MIN_CROSSINGS
    return chosen


def sent(name, crossing):
    """Timing bits of the crossing's link headers, bad links included."""
    _, commands, _, _ = generate(name)
    xs = [cmd for cmd in commands if cmd.kind == "X"]
    stimulus = xs[crossing.index]
    good = [col for col in range(spec.NUM_COLS) if not (crossing.bad_links >> col) & 1]
    assert (stimulus.em[:, good] == crossing.em[:, good]).all(), "crossing and stimulus are not aligned"
    return np.asarray(stimulus.timing)


def counts(beat):
    return beat & 0x3FF, (beat >> 16) & 0x3FF, (beat >> 32) & ((1 << 23) - 1)


def rerun(crossing, instance, em=None, had=None, timing=None, bad_links=None, **fields):
    menu = crossing.menu.copy()
    for field, value in fields.items():
        setattr(menu, field, value)
    bad = crossing.bad_links if bad_links is None else bad_links
    result = fixed.run(crossing.em if em is None else em, crossing.had if had is None else had, menu, instance,
                       bad, crossing.deta, timing=crossing.timing if timing is None else timing)
    beats = fixed.frame_beats(result, crossing.bcid, instance, menu.menu_id, bad, crossing.bcid_locked,
                              crossing.menu_switch, crossing.seq)
    return result, beats


# Calibration from the rule text, for the towers a case places
def exact_part(raw, gain, offset):
    if raw == spec.RAW_SATURATED:
        return spec.CAL_FULL_SCALE * 32
    return min(max(raw * gain + offset, 0), spec.CAL_FULL_SCALE * 32)


def exact(menu, crossing, row, col):
    return (exact_part(int(crossing.em[row, col]), menu.em_gain[row], menu.em_offset[row])
            + exact_part(int(crossing.had[row, col]), menu.had_gain[row], menu.had_offset[row]))


def saturated(crossing, row, col):
    return spec.RAW_SATURATED in (crossing.em[row, col], crossing.had[row, col])


def hot(menu):
    return np.array([[(menu.hot_mask[col] >> row) & 1 for col in range(spec.NUM_COLS)]
                     for row in range(spec.NUM_ROWS)], dtype=bool)


def flagged_towers(crossing):
    return [(int(row), int(col)) for row, col in zip(*np.nonzero(crossing.timing.astype(bool) & ~hot(crossing.menu)))]


def core(towers):
    return [(row, col) for row, col in towers if spec.CORE_FIRST <= col < spec.CORE_FIRST + spec.CORE_COLS]


def expected_counts(crossing):
    """Flagged, rejected and rejected ET over the core, from the rule text."""
    menu = crossing.menu
    flagged = core(flagged_towers(crossing))
    rejected = []
    for row, col in flagged:
        if saturated(crossing, row, col) or menu.oot_mode == 0:
            continue
        if menu.oot_mode == 2 or exact(menu, crossing, row, col) < 32 * menu.oot_thr:
            rejected.append((row, col))
    kept = fixed.run(crossing.em, crossing.had, menu, 0, crossing.bad_links, crossing.deta)
    return len(flagged), len(rejected), sum(int(kept.et[row, col]) for row, col in rejected)


def test_every_oot_case_is_checked_and_listed():
    files = {path.stem for path in CASES.glob("oot_*.json")}
    listed = {line.split()[0] for line in (ROOT / "dv" / "tb" / "tests.txt").read_text().splitlines()
              if line.strip() and not line.startswith("#")}
    print(f"out-of-time cases: {sorted(files)}")
    assert files == KNOWN
    assert KNOWN <= listed


@pytest.mark.parametrize("menu_name", ["below", "all", "off"])
def test_each_mode_with_flagged_towers(menu_name):
    name = "oot_modes"
    case, _, _, builder = generate(name)
    menu = builder.menus[menu_name]
    totals = [0, 0]
    decided = 0
    for crossing in under(name, menu_name):
        flagged, rejected, rejected_et = counts(crossing.beats[MONITOR_BEAT])
        assert (flagged, rejected, rejected_et) == expected_counts(crossing)
        assert flagged > 0
        assert rejected == 0 if menu.oot_mode == 0 else 0 < rejected
        if menu.oot_mode == 2:
            assert rejected == flagged
        if menu.oot_mode == 1:
            assert rejected < flagged
            assert crossing.result.et[2, 17] == menu.oot_thr and crossing.result.et[5, 6] == 0
        totals[0] += flagged
        totals[1] += rejected

        # Each other mode gives another frame
        others = [rerun(crossing, case["instance"], oot_mode=mode)[1] for mode in range(3) if mode != menu.oot_mode]
        assert all(beats[MONITOR_BEAT] != crossing.beats[MONITOR_BEAT] for beats in others)
        decided += all(beats[1:9] != crossing.beats[1:9] for beats in others)
    print(f"{name}: mode {menu.oot_mode}: {totals[0]} flagged and {totals[1]} rejected core towers, "
          f"objects decided by the mode in {decided} crossings")
    assert decided >= MIN_CROSSINGS


def test_mode_three_refused_and_threshold_bits():
    name = "oot_modes"
    _, commands, _, builder = generate(name)
    transfers = [cmd for cmd in commands if cmd.kind in ("W", "R", "K")
                 and (cmd.kind == "K" or cmd.args[0] in (0x08C0, 0x08C4))]
    mode_write = next(cmd for cmd in transfers if cmd.kind == "W" and cmd.args[1] == 3)
    mode_read = transfers[transfers.index(mode_write) + 1]
    thr_write = next(cmd for cmd in transfers if cmd.kind == "W" and cmd.args[1] == 0xFFFF0155)
    thr_read = transfers[transfers.index(thr_write) + 1]

    # The threshold write after it is taken, so the mode write was refused for its value alone
    assert transfers.index(mode_write) < transfers.index(thr_write)
    assert all(cmd.kind != "K" for cmd in transfers[transfers.index(mode_write):])
    assert mode_write.args[3] == 1 and mode_read.kind == "R" and mode_read.args[1] == builder.menus["off"].oot_mode
    assert thr_write.args[3] == 0 and thr_read.kind == "R" and thr_read.args[1] == 0x0155
    assert builder.menus["off"].oot_thr != 0x0155
    print(f"{name}: OOT_CFG = 3 refused, reads {mode_read.args[1]}; OOT_THR reads {thr_read.args[1]:#x}")


def test_threshold_edge():
    name = "oot_threshold_edge"
    case, _, _, _ = generate(name)
    shown = {"on": 0, "below": 0, "above": 0}
    for crossing in under(name):
        menu, result = crossing.menu, crossing.result
        segment = case["traffic"][0] if crossing.index < case["traffic"][0]["to"] else case["traffic"][1]
        towers = {"on": [], "below": [], "above": []}
        for row, col, *_ in segment["deposits"]:
            difference = exact(menu, crossing, row, col) - 32 * menu.oot_thr
            towers["on" if difference == 0 else "below" if difference == -1 else "above"].append((row, col))
        assert all(len(towers[kind]) >= 2 for kind in towers)
        for row, col in towers["on"] + towers["above"]:
            assert result.et[row, col] >= menu.oot_thr
        for row, col in towers["below"]:
            assert result.et[row, col] == 0
            assert crossing.timing[row, col] and rerun(crossing, 0, oot_mode=0)[0].et[row, col] == menu.oot_thr
        assert counts(crossing.beats[MONITOR_BEAT]) == (9, len(towers["below"]), menu.oot_thr * len(towers["below"]))

        # One LSB of threshold more rejects the towers on it, one less keeps those below it
        higher, higher_beats = rerun(crossing, case["instance"], oot_thr=menu.oot_thr + 1)
        lower, lower_beats = rerun(crossing, case["instance"], oot_thr=menu.oot_thr - 1)
        assert all(higher.et[row, col] == 0 for row, col in towers["on"])
        assert all(lower.et[row, col] == menu.oot_thr for row, col in towers["below"])
        assert higher_beats[MONITOR_BEAT] != crossing.beats[MONITOR_BEAT] != lower_beats[MONITOR_BEAT]
        for kind in towers:
            shown[kind] += len(towers[kind])
    print(f"{name}: towers on, below and above OOT_THR = {menu.oot_thr}: {shown}")


@pytest.mark.parametrize("menu_name", ["all", "below_max"])
def test_saturated_flagged_towers_are_kept(menu_name):
    name = "oot_saturated"
    kept = clamped = 0
    for crossing in under(name, menu_name):
        result, menu = crossing.result, crossing.menu
        flagged = flagged_towers(crossing)
        full = [(row, col) for row, col in flagged if saturated(crossing, row, col)]
        assert len(core(full)) >= 4 and len(full) > len(core(full))
        for row, col in full:
            assert result.sat[row, col] and result.et[row, col] >= spec.CAL_FULL_SCALE
        flagged_count, rejected, _ = counts(crossing.beats[MONITOR_BEAT])
        assert flagged_count == len(core(flagged)) and rejected == flagged_count - len(core(full))

        # A tower clamped at full scale without saturation is rejected, though no smaller
        lowest = min(exact(menu, crossing, row, col) for row, col in full)
        for row, col in ((22, 18), (13, 15)):
            assert (row, col) in flagged and not saturated(crossing, row, col)
            assert result.et[row, col] == 0 and exact(menu, crossing, row, col) >= lowest
            assert rerun(crossing, 0, oot_mode=0)[0].et[row, col] >= spec.CAL_FULL_SCALE
            clamped += 1
        kept += len(full)
    print(f"{name}: {menu_name}: {kept} saturated flagged towers kept, {clamped} clamped ones rejected")


def test_halo_towers_change_windows_not_counts():
    name = "oot_halo"
    case, _, _, _ = generate(name)
    changed = 0
    for crossing in under(name):
        halo_flagged = [(row, col) for row, col in flagged_towers(crossing) if col in HALO]
        assert len(halo_flagged) >= 6
        assert all(crossing.result.et[row, col] == 0 and crossing.em[row, col] > 0 for row, col in halo_flagged)
        assert counts(crossing.beats[MONITOR_BEAT])[0] == int(crossing.timing[:, CORE].sum())

        # The halo bits alone move core jets and leave beat 9 alone
        timing = crossing.timing.copy()
        timing[:, HALO] = 0
        result, beats = rerun(crossing, case["instance"], timing=timing)
        assert beats[MONITOR_BEAT] == crossing.beats[MONITOR_BEAT]
        if [(jet.eta, jet.phi, jet.et) for jet in result.jets_sent] != \
                [(jet.eta, jet.phi, jet.et) for jet in crossing.result.jets_sent]:
            changed += 1
    print(f"{name}: halo timing bits change the core jets in {changed} crossings and the counts in none")
    assert changed >= MIN_CROSSINGS


def test_hot_masked_tower_is_not_flagged():
    name = "oot_hot_masked"
    case, _, _, _ = generate(name)
    for crossing in under(name):
        menu = crossing.menu
        masked = [(int(r), int(c)) for r, c in zip(*np.nonzero(crossing.timing.astype(bool) & hot(menu)))]
        assert len(core(masked)) == 4 and len(masked) == 6
        assert all(crossing.result.et[row, col] == 0 and crossing.em[row, col] > 0 for row, col in masked)
        flagged, rejected, rejected_et = counts(crossing.beats[MONITOR_BEAT])
        assert flagged == len(core(flagged_towers(crossing))) == int(crossing.timing[:, CORE].sum()) - 4

        # Without the mask the same towers would be flagged and rejected
        unmasked, beats = rerun(crossing, case["instance"], hot_mask=[0] * spec.NUM_COLS)
        more = counts(beats[MONITOR_BEAT])
        plain = rerun(crossing, case["instance"], hot_mask=[0] * spec.NUM_COLS, oot_mode=0)[0]
        assert more[0] == flagged + 4 and more[1] == rejected + 4
        assert more[2] == rejected_et + sum(int(plain.et[row, col]) for row, col in core(masked))
    print(f"{name}: {len(masked)} masked towers with timing bits, none flagged")


def test_rejected_tower_enters_the_density_as_a_zero_tower():
    name = "oot_pileup_zero"
    case, _, _, _ = generate(name)
    instance = case["instance"]
    differs = 0
    for crossing in under(name):
        menu, result = crossing.menu, crossing.result
        rejected = [(row, col) for row, col in flagged_towers(crossing) if result.et[row, col] == 0]
        assert len(rejected) == 3
        for row, col in rejected:
            assert exact(menu, crossing, row, col) >= 32 * menu.pu_thr and result.below[row, col]

        # A raw zero tower without a timing bit gives the same density and frame
        em, had, timing = crossing.em.copy(), crossing.had.copy(), crossing.timing.copy()
        for row, col in rejected:
            em[row, col] = had[row, col] = timing[row, col] = 0
        zero, beats = rerun(crossing, instance, em=em, had=had, timing=timing)
        assert (zero.rho == result.rho).all() and beats[:MONITOR_BEAT] == crossing.beats[:MONITOR_BEAT]

        # A masked tower leaves the density, so the frame would differ
        mask = list(menu.hot_mask)
        for row, col in rejected:
            mask[col] |= 1 << row
        masked, masked_beats = rerun(crossing, instance, hot_mask=mask)
        rows = sorted({row for row, _ in rejected})
        assert all(masked.rho[row] != result.rho[row] for row in rows if result.rho[row])
        differs += masked_beats[1:4] != crossing.beats[1:4]
    print(f"{name}: rejected towers at {rejected}; the jets differ from a masked tower's in {differs} crossings")
    assert differs >= MIN_CROSSINGS


def test_bad_links_timing_bits_not_counted():
    name = "oot_bad_links"
    case, commands, prediction, _ = generate(name)
    xs = [cmd for cmd in commands if cmd.kind == "X"]
    codes = set()
    bad_crossings = 0
    for crossing in under(name):
        if not crossing.bad_links:
            continue
        bad_crossings += 1
        timing = sent(name, crossing)
        bad = [col for col in range(spec.NUM_COLS) if (crossing.bad_links >> col) & 1]
        assert all(timing[:, col].any() and not crossing.timing[:, col].any() for col in bad)
        flagged = counts(crossing.beats[MONITOR_BEAT])[0]
        good_core = [col for col in range(spec.CORE_FIRST, spec.CORE_FIRST + spec.CORE_COLS) if col not in bad]
        assert flagged == int(timing[:, good_core].sum())
        if len(good_core) < spec.CORE_COLS:
            assert flagged < int(timing[:, CORE].sum())
        codes |= {xs[crossing.index].faults[col] for col in bad
                  if spec.CORE_FIRST <= col < spec.CORE_FIRST + spec.CORE_COLS}
    print(f"{name}: {bad_crossings} crossings with bad links, fault codes on core links {sorted(codes)}")
    assert {1, 2, 3, 5} <= codes and bad_crossings >= MIN_CROSSINGS


def test_skew_at_the_largest_align_delay():
    name = "oot_skew_max"
    case, _, _, builder = generate(name)
    assert builder.align_delay == spec.ALIGN_DELAY_MAX and max(builder.skews) + 11 == spec.ALIGN_DELAY_MAX
    chosen = under(name)
    assert len(chosen) >= 2 * spec.SLOTS
    neighbours_differ = 0
    previous = None
    for crossing in chosen:
        assert crossing.bad_links == 0
        assert all(crossing.timing[:, col].any() for col in range(spec.NUM_COLS))
        assert counts(crossing.beats[MONITOR_BEAT]) == expected_counts(crossing)
        if previous is not None and previous.index == crossing.index - 1:
            assert all((crossing.timing[:, col] != previous.timing[:, col]).any() for col in range(spec.NUM_COLS))
            _, beats = rerun(crossing, case["instance"], timing=previous.timing)
            neighbours_differ += beats[MONITOR_BEAT] != crossing.beats[MONITOR_BEAT]
        previous = crossing
    print(f"{name}: arrival offsets {min(builder.skews)} to {max(builder.skews)}, the previous crossing's "
          f"timing bits would change beat 9 in {neighbours_differ} of {len(chosen) - 1} crossings")
    assert neighbours_differ >= len(chosen) - 2


def test_switch_fields_decide_the_switching_crossing():
    name = "oot_switch"
    case, _, prediction, builder = generate(name)
    by_index = {c.index: c for c in prediction.crossings}
    shown = []
    for entry in case["menu_contrast"]:
        old, new = builder.menus[entry["from"]], builder.menus[entry["to"]]
        changed = [field for field in ("oot_mode", "oot_thr") if getattr(old, field) != getattr(new, field)]
        assert changed == entry["fields"] == entry["last_group_fields"]
        marked, before = by_index[entry["crossing"]], by_index[entry["crossing"] - 1]
        assert marked.menu_switch and marked.menu == new and before.menu == old
        for crossing, other in ((before, new), (marked, old)):
            _, beats = rerun(crossing, case["instance"], **{field: getattr(other, field) for field in changed})
            assert beats[MONITOR_BEAT] != crossing.beats[MONITOR_BEAT]
        shown.append(f"{changed[0]} {getattr(old, changed[0])} to {getattr(new, changed[0])}")
    print(f"{name}: switches {shown}")
    modes = {builder.menus[entry[side]].oot_mode for entry in case["menu_contrast"] for side in ("from", "to")}
    assert modes == {0, 1, 2}


# Pinned transfers: each A line sets the setup cycle of the transfer after it
def pinned_transfers(commands, starts):
    transfers = []
    index = 0
    phase = None
    for cmd in commands:
        if cmd.kind == "X":
            index += 1
        elif cmd.kind == "A":
            phase = cmd.args[0]
        elif cmd.kind in ("W", "R") and phase is not None:
            transfers.append((starts[index] + phase, cmd))
            phase = None
    return transfers


def test_counter_follows_beat_nine_and_the_clear():
    name = "oot_counter_clear"
    case, commands, prediction, builder = generate(name)
    crossings = [c for c in prediction.crossings if c.beats is not None]
    starts = {c.index: c.start for c in prediction.crossings}
    counted = []
    for crossing in crossings:
        beat_nine = crossing.start + builder.align_delay + spec.FRAME_OFFSET + MONITOR_BEAT
        assert crossing.frame_time + MONITOR_BEAT == beat_nine
        counted.append((beat_nine, counts(crossing.beats[MONITOR_BEAT])[1], crossing.index))

    # Replay the counter from the counting rule and the clear rule
    clears = []
    checked = 0
    for setup, cmd in pinned_transfers(commands, starts):
        if cmd.kind == "W" and cmd.args[0] == REG_CTRL and cmd.args[1] == COUNTER_CLEAR:
            clears.append(setup + 1)
        elif cmd.kind == "R" and cmd.args[0] == REG_OOT_REJECTED:
            last_clear = max([t for t in clears if t < setup], default=-1)
            expected = sum(amount for cycle, amount, _ in counted if last_clear < cycle < setup)
            assert cmd.args[1] == expected, f"read at cycle {setup}"
            checked += 1
    assert checked == 12 and len(clears) == 4

    # After the first, each clear lies one cycle before, in and one cycle after the counting cycle
    by_index = {index: (cycle, amount) for cycle, amount, index in counted}
    offsets = []
    for access, action in zip(clears[1:], [a for a in case["actions"] if "write" in a][1:]):
        cycle, amount = by_index[action["at"]]
        assert amount > 0
        offsets.append(access - cycle)
    assert offsets == [-1, 0, 1]
    print(f"{name}: {checked} pinned reads of OOT_REJECTED match beat 9, clears at {offsets} from the count")


def test_spy_timing_words():
    name = "oot_spy"
    case, commands, prediction, _ = generate(name)
    reads = [cmd for cmd in commands if cmd.kind == "R" and cmd.args[0] >= REG_SPY_BASE]
    dump = reads[-(SPY_TOWER_WORDS + spec.NUM_COLS):]
    assert [cmd.args[0] for cmd in dump] == [REG_SPY_BASE + 4 * word for word in range(len(dump))]
    captured = next(c for c in prediction.crossings if c.index == 39)
    assert captured.bcid == 7 and captured.bad_links
    timing = sent(name, captured)
    bad = [col for col in range(spec.NUM_COLS) if (captured.bad_links >> col) & 1]
    assert sorted(bad) == [2, 9, 14]
    for col in range(spec.NUM_COLS):
        word = dump[SPY_TOWER_WORDS + col].args[1]
        bits = sum(int(timing[row, col]) << row for row in range(spec.NUM_ROWS))
        assert bits != 0
        assert word == (0 if col in bad else bits), f"SPY_TIMING[{col}]"

    # Tower words hold the raw counts, rejected towers included
    raw_shown = 0
    for row in range(spec.NUM_ROWS):
        for col in range(spec.NUM_COLS):
            word = dump[row * 12 + col // 2].args[1] >> (16 * (col % 2)) & 0xFFFF
            expected = 0 if col in bad else (int(captured.had[row, col]) << 8) | int(captured.em[row, col])
            assert word == expected
            if captured.timing[row, col] and captured.result.et[row, col] == 0 and word:
                raw_shown += 1
    print(f"{name}: bad links {bad} read zero, {raw_shown} rejected towers show their raw counts")
    assert raw_shown >= 10


@pytest.mark.parametrize("name", ["oot_random_off", "oot_random_below", "oot_random_all"])
def test_random_traffic_in_each_mode(name):
    case, _, prediction, _ = generate(name)
    totals = np.zeros(3, dtype=np.int64)
    saturated_kept = 0
    for crossing in under(name):
        found = counts(crossing.beats[MONITOR_BEAT])
        assert found == expected_counts(crossing)
        assert found[0] > 0
        totals += found
        saturated_kept += sum(saturated(crossing, row, col) for row, col in core(flagged_towers(crossing)))
    mode = under(name)[0].menu.oot_mode
    print(f"{name}: mode {mode}: flagged, rejected and rejected ET {totals.tolist()}, "
          f"{saturated_kept} saturated flagged towers kept, {len(prediction.outputs.events)} events")
    assert len(prediction.outputs.events) >= 3
    if mode == 0:
        assert totals[1] == 0
    else:
        assert 0 < totals[1] <= totals[0]
    if mode == 1:
        assert totals[1] < totals[0]
    if name == "oot_random_all":
        assert saturated_kept >= MIN_CROSSINGS
    if name == "oot_random_below":
        assert any(c.bad_links for c in under(name))


def test_long_throughput_keeps_every_saturated_tower():
    case = cases.load(CASES / "long_throughput.json")
    menu = cases.Builder(case).menus[case["menu"]]
    segment = next(s for s in case.get("ring", case)["traffic"] if s["kind"] == "saturated")
    em, had = events.saturated_ring().instance(case["instance"])
    timing = np.ones_like(em)
    weights = cases.weight_set(case["anomaly_weights"][str(menu.anomaly_bank)])
    result = fixed.run(em, had, menu, case["instance"], timing=timing, weights=weights)
    beats = fixed.frame_beats(result, 0, case["instance"], menu.menu_id, 0, True, False, 0)
    print(f"long_throughput: mode {menu.oot_mode}, saturated crossing beat 9 {beats[MONITOR_BEAT]:#x}")
    assert menu.oot_mode == 2 and segment["timing"] == "all"
    assert counts(beats[MONITOR_BEAT]) == (spec.NUM_ROWS * spec.CORE_COLS, 0, 0)

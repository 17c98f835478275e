# Block-level model checks

import random

import numpy as np
import pytest

from model import cases, fixed, gen_chip, spec, stim, system

SIMPLE = {"menu_id": 0x5001, "jet_size": 1, "jet_seed_thr": 32, "jet_thr": 160, "eg_seed_thr": 48, "eg_thr": 96}
LIGHT = {"pileup_em": 0.5, "pileup_had": 0.5, "jets": 4, "egs": 2}


def make_case(**fields):
    case = {"seed": 5, "instance": 1, "orbit_length": 20, "crossings": 40, "menus": {"main": SIMPLE},
            "menu": "main", "traffic": [{"kind": "random", "mix": LIGHT}]}
    case.update(fields)
    return case


def play(case):
    commands, prediction, builder = cases.generate(case)
    return commands, prediction


def test_crc_table_matches_bitwise():
    rng = random.Random(3)
    for _ in range(200):
        words = [rng.getrandbits(64) for _ in range(9)]
        assert spec.crc16(words) == spec.crc16_fast(words)
    assert spec.crc16([]) == 0xFFFF


def test_stim_round_trip(tmp_path):
    commands, _ = play(make_case(crossings=6, final_reads=False))
    path = tmp_path / "stim.txt"
    stim.write_stim(path, commands)
    again = stim.read_stim(path)
    assert [stim.format_command(c) for c in again] == [stim.format_command(c) for c in commands]


@pytest.mark.parametrize("code, kinds", [
    (1, {"CRC"}), (2, {"CRC", "BCID"}), (3, {"BCID"}), (4, {"LINK_ID"}), (5, {"SOURCE"}),
    (6, {"MISSING"}), (7, {"FRAMING"}), (8, {"FRAMING", "CRC"})])
def test_fault_codes_raise_their_error_kinds(code, kinds):
    case = make_case(actions=[{"at": 25, "faults": [[6, code]]}], read_link_errors=[6, 7])
    commands, prediction = play(case)
    counts = {(cmd.args[0] - 0x100) // 4: cmd.args[1] for cmd in commands
              if cmd.kind == "R" and 0x100 <= cmd.args[0] < 0x480}
    counted = {name for index, name in enumerate(spec.LINK_ERR_KINDS) if counts.get(0x20 * index + 6)}
    others = sum(value for key, value in counts.items() if key % 0x20 != 6)
    print(f"fault {code}: {sorted(counted)}")
    if code == 8:
        assert counted - {"CRC"} == {"FRAMING"}
    else:
        assert counted == kinds
    assert others == 0
    bad = [c.seq for c in prediction.crossings if c.bad_links & (1 << 6) and c.seq < 40]
    assert bad == [25]


def test_first_header_error_locks_on_next_frame():
    case = make_case(skew=[3] * 24, actions=[{"at": 0, "faults": [[4, 2], [9, 1]]}], read_link_errors=[4, 9])
    commands, prediction = play(case)
    first = prediction.crossings[0]
    assert first.bad_links == (1 << 4) | (1 << 9)
    assert all(c.bad_links == 0 for c in prediction.crossings[1:30])
    assert sum(cmd.args[1] for cmd in commands if cmd.kind == "R" and 0x100 <= cmd.args[0] < 0x480) == 0


def test_lag_of_a_late_link():
    skews = [1] * 24
    skews[10] = 27
    _, prediction = play(make_case(skew=skews))
    assert prediction.crossings[0].read_time - prediction.crossings[0].start == 38
    assert all(c.bad_links == 0 for c in prediction.crossings[1:35])


def test_silent_link_is_bad_only_while_silent():
    commands, prediction = play(make_case(crossings=70, actions=[{"at": 20, "silent": [2, 25]}]))
    bad = [c.seq for c in prediction.crossings if c.bad_links & 4 and c.seq < 70]
    assert bad == list(range(20, 45))
    missing = [cmd.args[1] for cmd in commands if cmd.kind == "R" and cmd.args[0] == 0x100 + 0x80 * 5 + 8]
    assert missing == [25]


def test_menu_switch_at_first_id_zero_after_arming():
    case = make_case(menus={"a": SIMPLE, "b": dict(SIMPLE, menu_id=0x5002, jet_thr=400)}, menu="a",
                     crossings=70, actions=[{"at": 30, "menu": "b"}])
    _, prediction = play(case)
    switches = [c.seq for c in prediction.crossings if c.menu_switch]
    assert switches == [20, 40]
    ids = {c.seq: c.menu.menu_id for c in prediction.crossings if c.menu is not None}
    assert ids[19] == 0 and ids[20] == 0x5001 and ids[39] == 0x5001 and ids[40] == 0x5002


def test_refused_writes_while_armed_and_in_flight():
    case = make_case(crossings=40, actions=[
        {"at": 7, "write": ["0x0808", "0x5", "0xf"]},
        {"at": 21, "write": ["0x0808", "0x6", "0xf"]},
        {"at": 30, "write": ["0x0808", "0x7", "0xf"]},
        {"at": 30, "write": ["0x082C", "0xD", "0xf"]},
        {"at": 31, "write": ["0x0804", "0x1", "0x7"]}])
    commands, _ = play(case)
    results = [cmd.args[3] for cmd in commands if cmd.kind == "W" and cmd.args[0] in (0x0808, 0x082C, 0x0804)]
    assert results[-5:] == [1, 1, 0, 1, 1]


def test_derandomizer_overflow_drops_and_flags():
    actions = [{"at": 24, "ready": 0}] + [{"at": 25 + k, "l1a": 3} for k in range(10)]
    actions += [{"at": 40, "ready": 100}, {"at": 70, "l1a": 2}]
    case = make_case(crossings=120, registers={"l1_latency": 20}, actions=actions)
    _, prediction = play(case)
    events = prediction.outputs.events
    assert len(events) == 9
    assert [word & 0xFFFFFFFF for word in (e[0] for e in events)] == list(range(8)) + [10]
    assert [(e[0] >> 47) & 1 for e in events] == [0] * 8 + [1]
    assert prediction.counters["L1A_DROPPED"] == 2


def test_two_accepts_in_one_crossing():
    case = make_case(crossings=60, registers={"l1_latency": 20}, actions=[{"at": 30, "l1a": [1, 6]},
                                                                          {"at": 40, "l1a": 0}])
    _, prediction = play(case)
    events = prediction.outputs.events
    assert [e[0] & 0xFFFFFFFF for e in events] == [0, 2]
    assert (events[1][0] >> 47) & 1 == 1
    target = prediction.crossings[10]
    assert (events[0][0] >> 32) & 0xFFF == target.bcid
    assert events[0][1:] == [w for beat in target.beats for w in (beat & (2 ** 64 - 1), beat >> 64)]


def test_ambiguous_timing_is_refused():
    case = make_case(crossings=40, menus={"a": SIMPLE, "b": dict(SIMPLE, menu_id=9)}, menu="a",
                     actions=[{"at": 19, "menu": "b"}])
    case["menus"]["b"]["em_gain"] = 600
    with pytest.raises(system.CaseError):
        play(case)


def test_reset_restarts_the_sequence():
    case = make_case(crossings=70, align_delay=40, skew={"min": 1, "max": 29},
                     actions=[{"at": 30, "reset": [24, 9]}])
    _, prediction = play(case)
    seqs = [f.seq for f in prediction.outputs.frames]
    restart = seqs.index(0, 1)
    assert seqs[:restart] == list(range(restart))
    assert seqs[restart:restart + 5] == list(range(5))


def test_spy_captures_the_next_matching_read_after_arming():
    case = make_case(crossings=280, final_reads=False, actions=[
        {"at": 3, "write": ["0x002C", "0x5"]},
        {"at": 12, "write": ["0x0008", "0x10"]},
        {"at": 13, "read": ["0x000C"]},
        {"at": 13, "read": ["0x2004"]},
        {"at": 25, "faults": [[1, 6]]},
        {"at": 30, "read": ["0x000C"]},
        {"at": 31, "spy_dump": True, "per_crossing": 6}])
    commands, prediction = play(case)
    reads = [cmd for cmd in commands if cmd.kind == "R"]
    assert (reads[0].args[1] >> 4) & 3 == 1
    assert reads[1].args[3] == 1 and reads[1].args[1] == 0
    assert (reads[2].args[1] >> 4) & 3 == 2
    captured = next(c for c in prediction.crossings if c.index == 25)
    words = [cmd.args[1] for cmd in reads if cmd.args[0] >= 0x2000 and cmd.args[3] == 0]
    assert len(words) == 408
    assert words[384:] == [0] * 24
    for row in range(spec.NUM_ROWS):
        for col in range(spec.NUM_COLS):
            tower = (words[12 * row + col // 2] >> (16 * (col % 2))) & 0xFFFF
            assert tower == (int(captured.had[row, col]) << 8 | int(captured.em[row, col]))
            if col == 1:
                assert tower == 0


def test_setup_before_the_leading_idle_runs_before_the_first_strobe():
    case = make_case(crossings=30, setup_before_traffic=True, write_banks=[1])
    commands, prediction = play(case)
    first_x = next(i for i, cmd in enumerate(commands) if cmd.kind == "X")
    lead = next(i for i, cmd in enumerate(commands) if cmd.kind == "D")
    assert lead < first_x
    assert sum(1 for cmd in commands[:lead] if cmd.kind == "W" and 0x1000 <= cmd.args[0] < 0x2000) == 256
    assert all(cmd.kind in ("P", "W", "R") for cmd in commands[:lead])


def test_probe_must_lie_inside_a_reset():
    case = make_case(crossings=70, align_delay=40, skew={"min": 1, "max": 29},
                     actions=[{"at": 30, "reset": [21, 9], "probe": [12, 8]}])
    play(case)
    case["actions"][0]["probe"] = [12, 20]
    with pytest.raises(system.CaseError):
        play(case)


# Link commands, counters and the spy status against the cycles of the specification
def run_player(case):
    commands = cases.Builder(case).build()
    player = system.Player(commands, system.Timing(slow=False))
    player.run()
    return commands, player


def first_lock(player, link, after):
    return min(cycle for cycle, value in player.locked_view[link] if value and cycle > after)


def headers_near(player, link, t):
    start = player.xs[0][0]
    skew = player.params[f"skew{link}"]
    return [start + 10 * n + skew for n in range(len(player.xs)) if -4 <= t - (start + 10 * n + skew) <= 4]


@pytest.mark.parametrize("command", ["realign", "enable_set"])
@pytest.mark.parametrize("phase", [0, 5])
def test_first_lock_after_a_link_command_at_every_offset(command, phase):
    skews = [i % 10 for i in range(spec.NUM_LINKS)]
    actions = [{"at": 30, "phase": phase, "write": ["0x0008", "0x2"] if command == "realign"
                else ["0x001C", "0xFFFFFF"]}]
    if command == "enable_set":
        actions.insert(0, {"at": 20, "write": ["0x001C", "0x0"]})
    _, player = run_player(make_case(crossings=40, skew=skews, final_reads=False, actions=actions))
    t = player.xs[30][0] + phase + 1
    seen = set()
    for link in range(spec.NUM_LINKS):
        for h in headers_near(player, link, t):
            d = t - h
            seen.add(d)
            late = d >= 1 if command == "realign" else d >= 0
            assert first_lock(player, link, t) == h + (21 if late else 11), (link, d)
    assert seen == set(range(-4, 5))


def test_enable_clear_shows_in_link_locked_three_cycles_later():
    _, player = run_player(make_case(crossings=40, final_reads=False,
                                     actions=[{"at": 30, "phase": 3, "write": ["0x001C", "0xFFFFFE"]}]))
    t = player.xs[30][0] + 4
    assert player.link_locked(t + 2) & 1 == 1
    assert player.link_locked(t + 3) & 1 == 0


def test_counter_clear_loses_the_count_of_its_own_cycle():
    lost = make_case(crossings=50, registers={"l1_latency": 20}, final_reads=False,
                     actions=[{"at": 30, "l1a": 4}, {"at": 30, "phase": 4, "write": ["0x0008", "0x8"],
                                                      "reads": [["0x0040"], ["0x0040"]]}])
    commands, _ = run_player(lost)
    assert [cmd.result[0] for cmd in commands if cmd.kind == "R"] == [0, 0]
    kept = dict(lost, actions=[{"at": 30, "l1a": 5}, lost["actions"][1]])
    commands, _ = run_player(kept)
    assert [cmd.result[0] for cmd in commands if cmd.kind == "R"] == [0, 1]


def test_missing_header_counts_two_cycles_after_it():
    skews = [5] * spec.NUM_LINKS
    case = make_case(crossings=50, skew=skews, final_reads=False,
                     actions=[{"at": 30, "faults": [[2, 6]]},
                              {"at": 30, "phase": 7, "reads": [["0x0388"], ["0x0388"]], "step_cycles": 1}])
    with pytest.raises(system.CaseError):
        run_player(case)
    case["actions"][1] = {"at": 30, "phase": 7, "reads": [["0x0388"]]}
    commands, _ = run_player(case)
    assert [cmd.result[0] for cmd in commands if cmd.kind == "R"] == [0]
    case["actions"][1] = {"at": 30, "phase": 8, "reads": [["0x0388"]]}
    commands, _ = run_player(case)
    assert [cmd.result[0] for cmd in commands if cmd.kind == "R"] == [1]


def test_spy_status_and_reads_change_at_r_plus_10():
    # Crossing 25 has ID 5 and its read starts in R = S(27), with ALIGN_DELAY 20
    def read_at(addr, offset):
        case = make_case(crossings=60, final_reads=False, skew=[9] * spec.NUM_LINKS, actions=[
            {"at": 3, "write": ["0x002C", "0x5"]},
            {"at": 20, "phase": 4, "write": ["0x0008", "0x10"]},
            {"at": 27, "phase": offset, "reads": [[addr]]}])
        commands, player = run_player(case)
        assert player.regs["align_delay"] == 20
        return [cmd.result for cmd in commands if cmd.kind == "R"][-1]

    assert (read_at("0x000C", 9)[0] >> 4) & 3 == 1
    assert (read_at("0x000C", 10)[0] >> 4) & 3 == 2
    assert read_at("0x2000", 9)[1] == 1
    assert read_at("0x2000", 10)[1] == 0
def test_accept_of_a_crossing_never_written_sends_zero_words():
    case = make_case(crossings=60, registers={"l1_latency": 20}, actions=[{"at": 5, "l1a": 4}, {"at": 40, "l1a": 2}])
    _, prediction = play(case)
    events = prediction.outputs.events
    assert len(events) == 2
    assert events[0][0] == 1 << 44
    assert events[0][1:] == [0] * 20
    assert (events[1][0] & 0xFFFFFFFF) == 1 and any(events[1][1:])


def test_accept_after_a_resync_carries_the_frame_the_slot_holds():
    # The new lock's crossing 9 accepts slot 117, which holds the old lock's crossing 117
    case = make_case(crossings=160, registers={"l1_latency": 20}, final_reads=False,
                     actions=[{"at": 140, "resync": True}, {"at": 150, "l1a": 3}])
    _, prediction = play(case)
    old, new = lock_groups(prediction)[-2:]
    accepting = next(c for c in new if c.start <= prediction.crossings[150].start + 3 < c.start + 10)
    held = next(c for c in old if c.seq == (accepting.seq - 20) % spec.LATBUF_XINGS)
    assert held.frame_time < accepting.start
    events = prediction.outputs.events
    assert events == [fixed.event_words(0, held.bcid, 1, False, held.beats)]


def test_status_in_the_first_cycle_after_reset_shows_busy():
    case = make_case(crossings=60, align_delay=40,
                     actions=[{"at": 20, "reset": [21, 9], "release_reads": ["0x000C", "0x0040"]}])
    commands, _ = play(case)
    index = next(n for n, cmd in enumerate(commands) if cmd.kind == "A")
    assert commands[index].args == [0]
    assert [(cmd.args[0], cmd.args[1]) for cmd in commands[index + 1:index + 3]] == [(0x000C, 0x40), (0x0040, 0)]


def test_pattern_sink_fills_the_derandomizer_at_the_minimum_spacing():
    actions = [{"at": 30 + 3 * k, "l1a": k % 10} for k in range(11)] + [{"at": 90, "l1a": 5}]
    case = make_case(crossings=400, registers={"l1_latency": 20}, ready_pct=5, ready_pattern=True,
                     busy_check=True, actions=actions, final_reads=False)
    _, prediction = play(case)
    events = prediction.outputs.events
    assert [e[0] & 0xFFFFFFFF for e in events] == list(range(8)) + [11]
    assert [(e[0] >> 47) & 1 for e in events] == [0] * 8 + [1]
    assert prediction.outputs.figures["dropped"] == 3


def test_pattern_ready_fraction():
    ready = sum(system.pattern_ready(7, t, 50) for t in range(20000))
    assert 9600 < ready < 10400
    assert sum(system.pattern_ready(7, t, 5) for t in range(20000)) < 1200


def pinned_reads(case, at, phase, addresses, step=2):
    case = dict(case, actions=case["actions"] + [{"at": at, "phase": phase, "reads": [[a] for a in addresses],
                                                   "step_cycles": step}])
    commands, player = run_player(case)
    return [cmd.result[0] for cmd in commands if cmd.kind == "R"], player


def test_busy_cycles_counts_each_busy_cycle_in_its_own_cycle():
    # BUSY_THRESHOLD 8 holds busy high while one event is held, from the cycle after its accept
    case = make_case(crossings=60, registers={"l1_latency": 20, "busy_threshold": 8}, final_reads=False,
                     actions=[{"at": 30, "l1a": 4}])
    values, player = pinned_reads(case, 30, 3, ["0x0048", "0x0048", "0x0048"])
    assert values == [0, 0, 2]
    done = player.events[0].done_time
    start = player.xs[0][0]
    at, phase = divmod(done - 1 - start, spec.XING_CYCLES)
    values, _ = pinned_reads(case, at, phase, ["0x0048", "0x0048", "0x0048"])
    held = done - player.events[0].accept_time
    assert values == [held - 2, held, held]


def test_event_count_shows_a_last_word_from_the_next_cycle():
    case = make_case(crossings=60, registers={"l1_latency": 20}, final_reads=False, actions=[{"at": 30, "l1a": 4}])
    _, player = run_player(case)
    done = player.events[0].done_time
    start = player.xs[0][0]
    for offset, expected in ((0, [0, 1]), (-1, [0, 1])):
        at, phase = divmod(done + offset - start, spec.XING_CYCLES)
        values, _ = pinned_reads(case, at, phase, ["0x0044", "0x0044"])
        assert values == expected, offset


@pytest.mark.parametrize("offset, expected", [(0, [0, 0]), (-1, [0, 1])])
def test_counter_clear_against_a_last_word(offset, expected):
    case = make_case(crossings=60, registers={"l1_latency": 20}, final_reads=False, actions=[{"at": 30, "l1a": 4}])
    _, player = run_player(case)
    start = player.xs[0][0]
    at, phase = divmod(player.events[0].done_time + offset - 1 - start, spec.XING_CYCLES)
    case["actions"].append({"at": at, "phase": phase, "write": ["0x0008", "0x8"], "reads": [["0x0044"], ["0x0044"]]})
    commands, _ = run_player(case)
    values = [cmd.result[0] for cmd in commands if cmd.kind == "R"]
    assert values == expected


def test_busy_cycles_skip_the_first_cycle_after_reset():
    case = make_case(crossings=60, align_delay=40,
                     actions=[{"at": 20, "reset": [21, 9], "release_reads": ["0x000C", "0x0048"]}])
    commands, _ = play(case)
    index = next(n for n, cmd in enumerate(commands) if cmd.kind == "A")
    assert [(cmd.args[0], cmd.args[1]) for cmd in commands[index + 1:index + 3]] == [(0x000C, 0x40), (0x0048, 0)]


def contrast_case(em_count, at=30):
    menus = {"a": SIMPLE, "b": dict(SIMPLE, menu_id=0x5002, eg_seed_thr=400)}
    traffic = [{"kind": "deposits", "from": 38, "to": 43, "deposits": [[1, 8, em_count, 0]]},
               {"kind": "random", "mix": LIGHT}]
    contrast = [{"crossing": 40, "from": "a", "to": "b", "fields": ["eg_seed_thr"]}]
    return make_case(menus=menus, menu="a", crossings=70, actions=[{"at": at, "menu": "b"}], traffic=traffic,
                     menu_contrast=contrast)


def test_deposits_are_placed_on_an_empty_background():
    _, prediction = play(contrast_case(20))
    marked = next(c for c in prediction.crossings if c.index == 40)
    assert marked.em[1, 8] == 20 and marked.em.sum() == 20 and marked.had.sum() == 0


def test_contrast_accepts_a_seed_between_the_two_thresholds():
    _, prediction = play(contrast_case(20))
    assert any("rows 0 to 3 show eg_seed_thr" in note for note in prediction.notes)


def test_contrast_refuses_a_seed_above_both_thresholds():
    with pytest.raises(system.CaseError, match="eg_seed_thr"):
        play(contrast_case(40))


def test_contrast_refuses_a_switch_at_another_crossing():
    with pytest.raises(system.CaseError, match="not the switch"):
        play(contrast_case(20, at=45))


def tau_contrast_case(field, value, deposits, pu_thr=100):
    first = dict(SIMPLE, pu_thr=pu_thr)
    menus = {"a": first, "b": dict(first, menu_id=0x5002, **{field: value})}
    traffic = [{"kind": "deposits", "from": 38, "to": 43, "deposits": deposits},
               {"kind": "random", "mix": LIGHT}]
    contrast = [{"crossing": 40, "from": "a", "to": "b", "fields": [field]}]
    return make_case(menus=menus, menu="a", crossings=70, actions=[{"at": 30, "menu": "b"}], traffic=traffic,
                     menu_contrast=contrast)


CONE_DEPOSITS = [[1, 8, 40, 0], [1, 11, 20, 0]]
PILEUP_DEPOSITS = [[1, 8, 40, 0]] + [[2, col, 2, 0] for col in range(4, 20)]


@pytest.mark.parametrize("field, value, deposits", [("tau_cone", 2, CONE_DEPOSITS),
                                                     ("tau_pu_enable", 1, PILEUP_DEPOSITS)])
def test_contrast_accepts_a_tau_field_that_shows(field, value, deposits):
    _, prediction = play(tau_contrast_case(field, value, deposits))
    assert any(f"rows 0 to 3 show {field}" in note for note in prediction.notes)


def test_contrast_refuses_a_cone_change_that_does_not_show():
    with pytest.raises(system.CaseError, match="tau_cone"):
        play(tau_contrast_case("tau_cone", 2, [[1, 8, 40, 0], [1, 13, 20, 0]]))


def test_contrast_refuses_a_pileup_bit_without_density():
    with pytest.raises(system.CaseError, match="tau_pu_enable"):
        play(tau_contrast_case("tau_pu_enable", 1, PILEUP_DEPOSITS, pu_thr=0))


def test_contrast_refuses_an_unknown_field():
    case = tau_contrast_case("tau_cone", 2, CONE_DEPOSITS)
    case["menu_contrast"][0]["fields"] = ["tau_size"]
    with pytest.raises(system.CaseError, match="tau_size"):
        play(case)


def test_tau_registers_at_the_port():
    writes = [["0x0880", "0x0"], ["0x0880", "0x302"], ["0x082C", "0x58C"], ["0x082C", "0x38C"],
              ["0x088C", "0xFFFFFFFF"]]
    reads = ["0x0004", "0x0880", "0x082C", "0x088C", "0x0884", "0x0888"]
    actions = [{"at": 32 + index, "write": write + ["0xf"]} for index, write in enumerate(writes)]
    actions += [{"at": 25, "read": [reads[0]]}, {"at": 26, "read": [reads[1]]}, {"at": 27, "read": [reads[2]]}]
    actions += [{"at": 40 + index, "read": [addr]} for index, addr in enumerate(reads[1:])]
    commands, _ = play(make_case(crossings=50, final_reads=False, actions=actions))
    results = [(cmd.args[0], cmd.args[3]) for cmd in commands if cmd.kind == "W" and cmd.args[0] >= 0x0880]
    results += [(cmd.args[0], cmd.args[3]) for cmd in commands if cmd.kind == "W" and cmd.args[0] == 0x082C]
    assert results == [(0x0880, 1), (0x0880, 0), (0x088C, 0), (0x082C, 1), (0x082C, 0)]
    values = [(cmd.args[0], cmd.args[1]) for cmd in commands if cmd.kind == "R"]
    assert values == [(0x0004, spec.VERSION_VALUE), (0x0880, 0x1), (0x082C, 0x448C), (0x0880, 0x302), (0x082C, 0x38C),
                      (0x088C, 0x7FF), (0x0884, 0), (0x0888, 0)]


def lrjet_contrast_case(field, value, deposits, **base):
    first = dict(SIMPLE, lrj_deta2="default", dphi2="default", **base)
    menus = {"a": first, "b": dict(first, menu_id=0x5002, **{field: value})}
    traffic = [{"kind": "deposits", "from": 38, "to": 43, "deposits": deposits},
               {"kind": "random", "mix": LIGHT}]
    contrast = [{"crossing": 40, "from": "a", "to": "b", "fields": [field]}]
    return make_case(menus=menus, menu="a", crossings=70, actions=[{"at": 30, "menu": "b"}], traffic=traffic,
                     menu_contrast=contrast)


# Jets of 20 and 10 GeV, six columns apart (DPHI2 72) or three rows apart (LRJ_DETA2 18)
PHI_PAIR = [[1, 8, 40, 0], [1, 14, 20, 0]]
ETA_PAIR = [[0, 8, 40, 0], [3, 8, 20, 0]]


@pytest.mark.parametrize("field, value, deposits, base", [
    ("lrj_cut", 100, PHI_PAIR, {}),
    ("lrj_deta2", [0] + [255] * 31, ETA_PAIR, {"lrj_cut": 100}),
    ("lrj_subjet_thr", 400, PHI_PAIR, {"lrj_cut": 100}),
    ("lrj_seed_thr", 700, PHI_PAIR, {}),
    ("lrj_thr", 400, PHI_PAIR, {}),
    ("lrj_count", 1, PHI_PAIR, {})])
def test_contrast_accepts_a_lrjet_field_that_shows(field, value, deposits, base):
    _, prediction = play(lrjet_contrast_case(field, value, deposits, **base))
    assert any(f"rows 0 to 3 show {field}" in note for note in prediction.notes)
    marked = next(c for c in prediction.crossings if c.index == 40)
    before = next(c for c in prediction.crossings if c.index == 39)
    assert marked.beats[8] != before.beats[8]


def test_contrast_refuses_a_lrjet_cut_that_does_not_show():
    with pytest.raises(system.CaseError, match="lrj_cut"):
        play(lrjet_contrast_case("lrj_cut", 60, PHI_PAIR))


def test_lrjet_registers_at_the_port():
    writes = [["0x0890", "0xFFFFFFFF"], ["0x089C", "0xFFFF"], ["0x08A4", "0x04030201", "0x7"],
              ["0x08A4", "0x04030201"], ["0x082C", "0x548C"], ["0x082C", "0x148C"], ["0x0898", "0x40"]]
    actions = [{"at": 32 + index, "write": write + (["0xf"] if len(write) == 2 else [])}
               for index, write in enumerate(writes)]
    actions += [{"at": 7, "write": ["0x0894", "0x5", "0xf"]}, {"at": 21, "write": ["0x08BC", "0x5", "0xf"]}]
    reads = ["0x0004", "0x082C", "0x0890", "0x0894", "0x0898", "0x089C", "0x08A4", "0x08BC"]
    actions += [{"at": 26, "read": ["0x082C"]}]
    actions += [{"at": 42 + index, "read": [addr]} for index, addr in enumerate(reads)]
    commands, _ = play(make_case(crossings=52, final_reads=False, actions=actions))
    results = [(cmd.args[0], cmd.args[3]) for cmd in commands if cmd.kind == "W" and 0x0890 <= cmd.args[0] < 0x08C0]
    results += [(cmd.args[0], cmd.args[3]) for cmd in commands
                if cmd.kind == "W" and cmd.args[0] == 0x082C and cmd.args[1] in (0x548C, 0x148C)]
    assert results == [(0x0894, 1), (0x08BC, 1), (0x0890, 0), (0x089C, 0), (0x08A4, 1), (0x08A4, 0), (0x0898, 0),
                       (0x082C, 1), (0x082C, 0)]
    values = [(cmd.args[0], cmd.args[1]) for cmd in commands if cmd.kind == "R"]
    assert values == [(0x082C, 0x448C), (0x0004, spec.VERSION_VALUE), (0x082C, 0x148C), (0x0890, 0x1FFFFF), (0x0894, 0),
                      (0x0898, 0x40), (0x089C, 0x1FF), (0x08A4, 0x04030201), (0x08BC, 0)]


def short_lock_case(step, resync_phase, **fields):
    # The step puts the strobes of crossing 31 on late, so a resync acting between the start of
    # crossing 32 and its strobe makes the next strobe a new lock that many cycles after it
    actions = [{"at": 31, "step": step}, {"at": 31, "write": ["0x0008", "0x1"], "phase": resync_phase}]
    return make_case(orbit_length=16, crossings=60, actions=actions, **fields)


def lock_groups(prediction):
    groups = {}
    for crossing in prediction.crossings:
        groups.setdefault(crossing.epoch, []).append(crossing)
    return list(groups.values())


@pytest.mark.parametrize("step, resync_phase", [(2, 8), (3, 7), (5, 5), (9, 1), (9, 8)])
def test_short_lock_loses_its_first_crossing(step, resync_phase):
    commands, prediction = play(short_lock_case(step, resync_phase))
    old, new = lock_groups(prediction)[-2:]
    lost, first = new[0], new[1]
    print(f"step {step}: lock {lost.start - old[-1].start} cycles after the last start, frames "
          f"{[f.seq for f in prediction.outputs.frames][28:36]}")
    assert lost.start - old[-1].start == step
    assert lost.seq == 0 and lost.short and lost.lost
    assert lost.read_time is None and lost.frame_time is None and lost.beats is None

    # The old lock's last crossing and its frame finish normally
    assert not old[-1].lost and old[-1].frame_time == old[-1].start + 20 + spec.FRAME_OFFSET

    # The new lock sends from sequence number 1, every crossing at its usual cycle
    assert first.seq == 1 and first.bcid_locked and first.bad_links == 0
    sent = [c for c in new if not c.lost]
    assert [c.seq for c in sent] == list(range(1, len(sent) + 1))
    assert all(c.frame_time == lost.start + 10 * c.seq + 20 + spec.FRAME_OFFSET for c in sent)
    frames = prediction.outputs.frames
    seqs = [f.seq for f in frames]
    opening = seqs.index(1, seqs.index(old[-1].seq))
    assert seqs[opening - 1] == old[-1].seq and seqs[opening:opening + 5] == [1, 2, 3, 4, 5]
    assert all((f.beats[0] >> 72) & 0xFF == f.seq for f in frames[opening:])
    assert len(frames) == len([c for c in prediction.crossings if not c.lost])

    # The lost crossing's strobe opens the testbench lock at sequence number 0
    sequenced = [cmd.args[0] for cmd in commands if cmd.kind == "X"]
    assert sequenced[32:35] == [0, 1, 2]


def test_short_lock_frees_the_lost_crossings_slots():
    # The links relock on the lost crossing's bc0 and store its frames, so a slot left taken
    # would overflow 8 crossings later
    _, prediction = play(short_lock_case(4, 6))
    new = lock_groups(prediction)[-1]
    assert new[0].short and new[0].bcid == 0 and new[0].bcid_locked
    checked = [c for c in new[1:] if c.read_time is not None and c.seq <= 20]
    print(f"{len(checked)} crossings read after the short lock, notes {prediction.notes}")
    assert len(checked) == 20
    assert all(c.bad_links == 0 for c in checked)
    assert not [note for note in prediction.notes if "overflows" in note]


@pytest.mark.parametrize("step, resync_phase, gap", [(3, 9, 13), (3, 6, 13), (1, 8, 11)])
def test_lock_a_crossing_or_more_after_the_last_start_is_not_short(step, resync_phase, gap):
    # A resync in the strobe's cycle leaves the next strobe. One in the cycle where crossing 32
    # would start stops that crossing, so no lock can follow the last start by a single cycle.
    _, prediction = play(short_lock_case(step, resync_phase))
    old, new = lock_groups(prediction)[-2:]
    assert new[0].start - old[-1].start == gap
    assert not any(c.short for c in prediction.crossings)
    assert new[0].seq == 0 and not new[0].lost


def test_accept_of_a_lost_crossing_carries_the_frame_the_slot_holds():
    # The lost crossing has sequence number 0, so its slot still holds the old lock's crossing 128
    actions = [{"at": 141, "step": 3}, {"at": 141, "write": ["0x0008", "0x1"], "phase": 7}, {"at": 162, "l1a": 4}]
    case = make_case(orbit_length=16, crossings=180, actions=actions, registers={"l1_latency": 20},
                     final_reads=False)
    _, prediction = play(case)
    old, new = lock_groups(prediction)[-2:]
    assert new[0].lost and new[0].seq == 0
    held = next(c for c in old if c.seq == spec.LATBUF_XINGS)
    events = prediction.outputs.events
    assert len(events) == 1
    assert events[0] == fixed.event_words(0, held.bcid, 1, False, held.beats)


def test_lock_after_a_lost_crossing_counts_from_the_last_crossing_read():
    # The second resync opens a lock 10 cycles after the lost crossing and 13 after the last
    # crossing read, so the lost lock sends nothing and the next one sends from sequence 0
    case = short_lock_case(3, 7)
    case["actions"].append({"at": 32, "write": ["0x0008", "0x1"], "phase": 5})
    _, prediction = play(case)
    old, lost, new = lock_groups(prediction)[-3:]
    assert len(lost) == 1 and lost[0].short and lost[0].lost
    assert new[0].start - lost[0].start == 10 and new[0].start - old[-1].start == 13
    assert not new[0].short and new[0].seq == 0 and new[0].beats is not None
    locks = {frame.lock for frame in prediction.outputs.frames}
    assert prediction.outputs.figures["locks"] == len(lock_groups(prediction)) and len(locks) == 2


def test_lock_nine_cycles_after_a_lost_crossing_is_sent():
    # A resync and a strobe lose a crossing, then a second resync opens a lock with bc0 9 cycles
    # after it and 14 after the last crossing read. Every link relocks on that lock's crossing 0.
    resync = ["0x0008", "0x1"]
    actions = [{"at": 19, "write": resync, "phase": 2}, {"at": 19, "strobe": 5},
               {"at": 19, "write": resync, "phase": 7}, {"at": 20, "step": 4}]
    skew = [link % 10 for link in range(spec.NUM_LINKS)]
    _, prediction = play(make_case(crossings=40, align_delay=40, skew=skew, actions=actions))
    old, lost, new = lock_groups(prediction)[-3:]
    assert lost[0].start - old[-1].start == 5 and lost[0].lost and lost[0].seq == 0
    assert new[0].start - lost[0].start == 9 and new[0].start - old[-1].start == 14
    assert not new[0].short and new[0].bcid_locked and new[0].seq == 0
    assert all(crossing.bad_links == 0 for crossing in new[:10])


# Timing bits
def x_lines(commands):
    return [cmd for cmd in commands if cmd.kind == "X"]


def timing_word(bits):
    return sum(int(bit) << row for row, bit in enumerate(bits))


def test_timing_field_encoding():
    timing = np.zeros((spec.NUM_ROWS, spec.NUM_LINKS), dtype=np.int64)
    timing[5, 0] = 1
    timing[31, 23] = 1
    timing[0, 1] = 1
    text = stim.timing_to_hex(timing)
    assert text == "00000020" + "00000001" + "00000000" * 21 + "80000000"
    assert np.array_equal(stim.hex_to_timing(text), timing)
    with pytest.raises(ValueError):
        stim.hex_to_timing(text[:-1])
    em = np.zeros((spec.NUM_ROWS, spec.NUM_COLS), dtype=np.int64)
    line = stim.format_command(stim.Command("X", [3, 0x12, 0, [0] * 24], em=em, had=em, timing=timing))
    assert line.split()[-1] == text
    assert np.array_equal(stim.parse_command(line).timing, timing)
    with pytest.raises(ValueError, match="expected 6"):
        stim.parse_command(line.rsplit(" ", 1)[0])


def test_timing_rules_of_a_case():
    listed = [[0, 0], [31, 23], [7, 12]]
    deposits = [[2, 5, 10, 0, 1], [3, 6, 10, 0, 0], [4, 7, 10, 0]]
    traffic = [{"kind": "random", "mix": LIGHT, "to": 10, "timing": "all"},
               {"kind": "random", "mix": LIGHT, "from": 10, "to": 20, "timing": {"fraction": 0.25}},
               {"kind": "empty", "from": 20, "to": 25, "timing": listed},
               {"kind": "deposits", "from": 25, "to": 30, "deposits": deposits},
               {"kind": "random", "mix": LIGHT}]
    commands, _ = play(make_case(crossings=40, traffic=traffic, final_reads=False))
    xs = x_lines(commands)
    assert all(x.timing.all() for x in xs[:10])
    fractions = [x.timing.mean() for x in xs[10:20]]
    print(f"fraction of bits set at 0.25: {min(fractions):.3f} to {max(fractions):.3f}")
    assert all(0.18 < value < 0.32 for value in fractions)
    assert len({x.timing.tobytes() for x in xs[10:20]}) == 10
    for x in xs[20:25]:
        assert sorted(map(list, zip(*np.nonzero(x.timing)))) == sorted(listed)
    for x in xs[25:30]:
        assert list(zip(*np.nonzero(x.timing))) == [(2, 5)]
    assert not any(x.timing.any() for x in xs[30:])

    # The same seed draws the same bits, and the bits leave the towers as they were
    again, _ = play(make_case(crossings=40, traffic=traffic, final_reads=False))
    assert all(np.array_equal(a.timing, b.timing) for a, b in zip(xs, x_lines(again)))
    plain = [dict(segment) for segment in traffic]
    for segment in plain:
        segment.pop("timing", None)
    towers, _ = play(make_case(crossings=40, traffic=plain, final_reads=False))
    assert all(np.array_equal(a.em, b.em) and np.array_equal(a.had, b.had) for a, b in zip(xs, x_lines(towers)))


def test_timing_bits_reach_the_crossing_only_with_a_good_frame():
    # Link 6 has a header CRC fault, so its header carries the bits but fails its CRC and BCID checks
    faults = [[6, 2], [7, 1], [8, 6], [9, 3], [10, 5]]
    case = make_case(crossings=40, traffic=[{"kind": "random", "mix": LIGHT, "timing": "all"}],
                     actions=[{"at": 25, "faults": faults}], read_link_errors=[6, 7, 8, 9, 10])
    commands, prediction = play(case)
    crossings = {c.index: c for c in prediction.crossings}
    marked = crossings[25]
    assert x_lines(commands)[25].timing.all()
    assert marked.bad_links == sum(1 << link for link, _ in faults)
    for link in range(spec.NUM_LINKS):
        assert marked.timing[:, link].all() == (link not in (6, 7, 8, 9, 10)), link
        assert not marked.timing[:, link].any() or link not in (6, 7, 8, 9, 10)
    assert crossings[24].timing.all() and crossings[26].timing.all()
    counts = {(cmd.args[0] - 0x100) // 4: cmd.args[1] for cmd in commands
              if cmd.kind == "R" and 0x100 <= cmd.args[0] < 0x480}
    assert counts[6] == 1 and counts[0x20 + 6] == 1


def test_timing_bits_of_a_lagging_link_follow_its_towers():
    skews = [1] * spec.NUM_LINKS
    skews[10] = 27
    traffic = [{"kind": "random", "mix": LIGHT, "timing": {"fraction": 0.5}}]
    commands, prediction = play(make_case(skew=skews, traffic=traffic))
    xs = x_lines(commands)
    for crossing in prediction.crossings[1:35]:
        assert crossing.bad_links == 0
        assert np.array_equal(crossing.timing, xs[crossing.index].timing)
        assert np.array_equal(crossing.em, xs[crossing.index].em)


# Out-of-time registers, counter and spy words
OOT_MENU = dict(SIMPLE, oot_mode=2)
# Four flagged core towers, one of them saturated, and a flagged halo tower
OOT_DEPOSITS = [[2, 5, 10, 0, 1], [7, 9, 20, 3, 1], [12, 15, 4, 4, 1], [25, 10, 255, 0, 1], [20, 2, 30, 0, 1]]


def oot_case(**fields):
    traffic = [{"kind": "deposits", "from": 30, "to": 31, "deposits": OOT_DEPOSITS}, {"kind": "empty"}]
    return make_case(crossings=50, menus={"main": OOT_MENU}, traffic=traffic, final_reads=False, **fields)


def beat_nine_cycle(player, index):
    return next(c for c in player.crossings if c.index == index).frame_time + 9


def test_beat_nine_of_the_deposits():
    _, player = run_player(oot_case(actions=[]))
    marked = next(c for c in player.crossings if c.index == 30)
    beat = marked.beats[9]
    assert beat & 0x3FF == 4
    assert (beat >> 16) & 0x3FF == 3
    assert (beat >> 32) & 0x7FFFFF == 16 * (10 + 23 + 8)
    assert beat >> 55 == 0 and (beat >> 10) & 0x3F == 0 and (beat >> 26) & 0x3F == 0
    assert all(c.beats[9] == 0 for c in player.crossings if c.beats is not None and c.index != 30)


def test_oot_rejected_is_counted_in_the_cycle_of_beat_nine():
    _, player = run_player(oot_case(actions=[]))
    counted = beat_nine_cycle(player, 30)
    for first, expected in ((counted - 1, [0, 3]), (counted, [0, 3])):
        at, phase = divmod(first - player.xs[0][0], spec.XING_CYCLES)
        values, _ = pinned_reads(oot_case(actions=[]), at, phase, ["0x0058", "0x0058"])
        assert values == expected, first - counted


@pytest.mark.parametrize("offset, expected", [(-1, [0, 3]), (0, [0, 0]), (1, [0, 0])])
def test_counter_clear_against_an_oot_addition(offset, expected):
    _, player = run_player(oot_case(actions=[]))
    counted = beat_nine_cycle(player, 30)
    # The clear acts in the access cycle, one after the setup cycle that the action pins
    at, phase = divmod(counted + offset - 1 - player.xs[0][0], spec.XING_CYCLES)
    case = oot_case(actions=[{"at": at, "phase": phase, "write": ["0x0008", "0x8"],
                              "reads": [["0x0058"], ["0x0058"]]}])
    commands, _ = run_player(case)
    values = [cmd.result[0] for cmd in commands if cmd.kind == "R"]
    assert values == expected


def test_oot_rejected_sums_frames_saturates_and_resets():
    traffic = [{"kind": "deposits", "from": 22, "to": 60, "deposits": OOT_DEPOSITS}, {"kind": "empty"}]
    case = make_case(crossings=70, menus={"main": OOT_MENU}, traffic=traffic, final_reads=False,
                     align_delay=40, skew={"min": 1, "max": 29},
                     actions=[{"at": 40, "phase": 0, "reads": [["0x0058"]]},
                              {"at": 50, "reset": [21, 9], "release_reads": ["0x0058"]}])
    commands, player = run_player(case)
    reads = [(cmd.args[0], cmd.result[0]) for cmd in commands if cmd.kind == "R"]
    sent = [c for c in player.crossings if c.index >= 22 and c.frame_time is not None
            and c.frame_time + 9 < player.xs[40][0]]
    print(f"{len(sent)} frames with rejected towers before the read")
    assert len(sent) > 3
    assert reads == [(0x0058, 3 * len(sent)), (0x0058, 0)]
    player.counters["OOT_REJECTED"] = spec.COUNTER_MAX - 2
    player.count("OOT_REJECTED", 3)
    assert player.counters["OOT_REJECTED"] == spec.COUNTER_MAX


def test_oot_registers_at_the_port():
    writes = [["0x08C0", "0x3"], ["0x08C0", "0x2"], ["0x08C4", "0xFFFFFFFF"], ["0x08C0", "0x1", "0x3"],
              ["0x0058", "0x5"], ["0x2600", "0x1"], ["0x08C8", "0x1"]]
    actions = [{"at": 32 + index, "write": write + (["0xf"] if len(write) == 2 else [])}
               for index, write in enumerate(writes)]
    actions += [{"at": 7, "write": ["0x08C4", "0x5", "0xf"]}, {"at": 21, "write": ["0x08C0", "0x1", "0xf"]}]
    reads = ["0x0004", "0x08C0", "0x08C4", "0x0058", "0x08C8", "0x2660"]
    actions += [{"at": 26, "read": ["0x08C0"]}, {"at": 26, "read": ["0x08C4"]}]
    actions += [{"at": 42 + index, "read": [addr]} for index, addr in enumerate(reads)]
    commands, _ = play(make_case(crossings=52, final_reads=False, actions=actions))
    results = [(cmd.args[0], cmd.args[3]) for cmd in commands
               if cmd.kind == "W" and cmd.args[0] in (0x08C0, 0x08C4, 0x08C8, 0x0058, 0x2600)]
    assert results == [(0x08C4, 1), (0x08C0, 1), (0x08C0, 1), (0x08C0, 0), (0x08C4, 0), (0x08C0, 1),
                       (0x0058, 1), (0x2600, 1), (0x08C8, 0)]
    values = [(cmd.args[0], cmd.args[1], cmd.args[3]) for cmd in commands if cmd.kind == "R"]
    assert values == [(0x08C0, 0, 0), (0x08C4, 0, 0), (0x0004, spec.VERSION_VALUE, 0), (0x08C0, 2, 0), (0x08C4, 0x3FFF, 0),
                      (0x0058, 0, 0), (0x08C8, 1, 0), (0x2660, 0, 1)]


def test_spy_timing_words_hold_the_captured_crossing():
    # Crossing 25 has ID 5. Link 1 is silent and link 6 has a header CRC fault in it, so both
    # read zero, towers and timing bits alike.
    traffic = [{"kind": "random", "mix": LIGHT, "timing": {"fraction": 0.5}}]
    case = make_case(crossings=300, final_reads=False, traffic=traffic, actions=[
        {"at": 3, "write": ["0x002C", "0x5"]},
        {"at": 12, "write": ["0x0008", "0x10"]},
        {"at": 13, "read": ["0x2600"]},
        {"at": 25, "faults": [[1, 6], [6, 2]]},
        {"at": 31, "spy_dump": True, "per_crossing": 6}])
    commands, _ = play(case)
    reads = [cmd for cmd in commands if cmd.kind == "R"]
    assert reads[0].args[0] == 0x2600 and reads[0].args[3] == 1
    dump = [cmd for cmd in reads[1:] if cmd.args[0] >= 0x2000]
    assert [cmd.args[0] for cmd in dump] == [0x2000 + 4 * word for word in range(408)]
    assert all(cmd.args[3] == 0 for cmd in dump)
    sent = x_lines(commands)[25]
    words = [cmd.args[1] for cmd in dump[384:]]
    for col in range(spec.NUM_COLS):
        expected = 0 if col in (1, 6) else timing_word(sent.timing[:, col])
        assert words[col] == expected, col
        assert timing_word(sent.timing[:, col]) != 0
    towers = [cmd.args[1] for cmd in dump[:384]]
    assert all((towers[12 * row] >> 16) == 0 and (towers[12 * row + 3] & 0xFFFF) == 0 for row in range(32))


@pytest.mark.parametrize("beat", range(spec.FRAME_BEATS))
def test_reset_inside_a_frame_stops_it_after_the_beat_of_its_first_cycle(beat):
    # With ALIGN_DELAY 40 the frame of crossing n starts in cycle 10 n + 109, so crossing 20's
    # frame runs from cycle 309 to 318
    frame = 10 * 20 + 40 + spec.FRAME_OFFSET
    start = frame + beat
    case = make_case(crossings=70, align_delay=40,
                     actions=[{"at": start // 10, "reset": [20, start % 10]}])
    commands, player = run_player(case)
    prediction = player.prediction()
    cut = [c for c in prediction.crossings if c.reset_beat is not None]
    assert [(c.seq, c.frame_time, c.reset_beat, c.lost) for c in cut] == [(20, frame, beat, True)]

    # Frames 0 to 19 are sent, crossing 20 and later are lost, and the new lock starts again at 0
    seqs = [f.seq for f in prediction.outputs.frames]
    assert seqs[:21] == list(range(20)) + [0]
    assert all(c.lost for c in prediction.crossings if c.epoch == cut[0].epoch and c.seq >= 20)

    # The words of crossing 20 were sent before the reset and stay, and the word of crossing 21
    # due in the reset's first cycle (beat 0 or 6) is still sent. Nothing is sent after that cycle.
    assert player.outputs(frame - spec.NB_JET_LEAD) != (0, 0)
    assert player.outputs(frame - spec.NB_PIECE_LEAD) != (0, 0)
    word_due = beat in (spec.XING_CYCLES - spec.NB_JET_LEAD, spec.XING_CYCLES - spec.NB_PIECE_LEAD)
    assert (player.outputs(start) != (0, 0)) == word_due
    assert all(player.outputs(t) == (0, 0) for t in range(start + 1, start + 20))

    # The cut frame is listed with the beats sent up to the reset's first cycle
    assert [(line.seq, line.sent, line.lock) for line in prediction.outputs.cut] == [(20, beat + 1, 0)]
    assert prediction.outputs.cut[0].beats == list(cut[0].beats[:beat + 1]) + [None] * (spec.FRAME_BEATS - beat - 1)
    assert prediction.outputs.figures["cut"] == 1
    assert [line.seq for line in prediction.outputs.neighbours][:22] == list(range(21)) + [0]

    # The global stage sees beats 0 to the beat of the reset's first cycle
    frames = gen_chip.frames_by_cycle(prediction)
    assert len(frames[frame]) == beat + 1
    assert frames[frame] == list(cut[0].beats[:beat + 1])
    assert (frames[frame][0] >> 72) & 0xFF == 20
    assert frame + 10 not in frames

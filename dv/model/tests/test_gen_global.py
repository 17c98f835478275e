# Cycle rules of the global vector generator

import math

import numpy as np
import pytest

from model import gen_global, global_stage

ALWAYS = {"menu_id": 10, "inst_menu_id": 3, "conds": [{"kind": 4, "thr": 0, "prescale": 1}]}


def play(case):
    """Build and play a case, returning the script and the cycle model."""
    menus = {name: gen_global.build_menu(global_stage, entry) for name, entry in gen_global.expand_menus(case).items()}
    script, first_tick = gen_global.build_script(case, menus, np.random.default_rng(case.get("seed", 1)))
    model = gen_global.GlobalCycleModel(global_stage, script, gen_global.build_reset_menu(global_stage))
    model.run()
    return script, first_tick, model


def base_case(**extra):
    case = {"kind": "global", "seed": 3, "orbit_length": 16, "ticks": 40, "source_menu_id": 3,
            "first_menu": "always", "menus": {"always": ALWAYS}, "traffic": {"style": "random", "occupancy": 0.3}}
    case.update(extra)
    return case


def reads(script, addr):
    return [item for item in script.transfers if not item.write and item.addr == addr]


def test_frames_follow_every_crossing_at_the_latency():
    script, first_tick, model = play(base_case())
    starts = [frame["cycle"] for frame in model.frames]
    print(f"{len(starts)} frames, first in cycle {starts[0]}")
    assert starts[0] == first_tick + gen_global.FRAME_DELAY_RESET + gen_global.GL_LATENCY
    assert all(later - earlier == gen_global.XING for earlier, later in zip(starts, starts[1:]))
    assert all(frame["cycle"] - frame["frame_start"] == gen_global.GL_LATENCY for frame in model.frames)
    assert model.skipped_total == 0


@pytest.mark.parametrize("lowered_by", [1, 5, 9, 10, 11, 50, 99])
def test_lowered_delay_skips_the_crossings_that_would_overlap(lowered_by):
    value = gen_global.FRAME_DELAY_RESET - lowered_by
    case = base_case(actions=[{"tick": 30, "do": "frame_delay", "value": value, "offset": 3, "exact": True},
                              {"tick": 31, "do": "source_delay", "value": value}])
    script, first_tick, model = play(case)

    # Crossing k + j is sent once 10 j - d reaches 10
    expected = math.ceil((lowered_by + gen_global.XING) / gen_global.XING) - 1
    print(f"FRAME_DELAY lowered by {lowered_by}: {model.skipped_total} skipped, {expected} expected")
    assert model.skipped_total == expected
    final = [item for item in reads(script, gen_global.REG_FRAMES_SKIPPED)][-1]
    assert final.read_value == expected


def test_raised_delay_skips_nothing():
    case = base_case(actions=[{"tick": 30, "do": "frame_delay", "value": 159, "offset": 3, "exact": True},
                              {"tick": 31, "do": "source_delay", "value": 159}])
    script, first_tick, model = play(case)
    assert model.skipped_total == 0
    gaps = {later["cycle"] - earlier["cycle"] for earlier, later in zip(model.frames, model.frames[1:])}
    assert gaps == {gen_global.XING, gen_global.XING + 50}


def test_counter_read_in_the_cycle_of_the_increment_excludes_it():
    # The frame of tick 20 has beat 0 at offset 149, tick 34 offset 9
    case = base_case(actions=[{"tick": 34, "do": "read", "addr": "0x0040", "offset": 9, "exact": True},
                              {"tick": 34, "do": "read", "addr": "0x0040", "offset": 11, "exact": True}])
    script, first_tick, model = play(case)
    at_beat, after = reads(script, gen_global.REG_REQUEST_COUNT)[:2]
    beat0 = {frame["cycle"] for frame in model.frames}
    assert at_beat.setup in beat0 and after.setup - 2 in beat0
    print(f"REQUEST_COUNT {at_beat.read_value} in the cycle of beat 0, {after.read_value} two cycles later")
    assert after.read_value == at_beat.read_value + 1


def test_clear_in_the_cycle_of_an_increment_loses_it():
    case = base_case(actions=[{"tick": 34, "do": "clear", "offset": 8, "exact": True},
                              {"tick": 35, "do": "read", "addr": "0x0040", "offset": 0, "exact": True},
                              {"tick": 36, "do": "clear", "offset": 7, "exact": True},
                              {"tick": 37, "do": "read", "addr": "0x0040", "offset": 0, "exact": True}])
    script, first_tick, model = play(case)
    lost, kept = reads(script, gen_global.REG_REQUEST_COUNT)[:2]
    assert lost.read_value == 0
    assert kept.read_value == 1


def test_reset_stops_the_frame_in_progress():
    case = base_case(actions=[{"tick": 30, "do": "reset", "offset": 3, "cycles": 4}])
    script, first_tick, model = play(case)
    first = first_tick + 300 + 3
    assert model.dont_care == [0, first]
    cut = [frame for frame in model.frames if frame["length"] < gen_global.BEATS]
    assert len(cut) == 2 and cut[0]["cycle"] + cut[0]["length"] == first
    assert not any(first <= frame["cycle"] < first + 4 for frame in model.frames)

    # The phase locks again on the next strobe, whose crossing is sent
    later = [frame for frame in model.frames if frame["cycle"] > first]
    assert later[0]["frame_start"] == first_tick + 310 + gen_global.FRAME_DELAY_RESET


def test_short_lock_after_resync_skips_its_first_crossing():
    case = base_case(actions=[{"tick": 30, "do": "resync", "offset": 1, "exact": True},
                              {"tick": 30, "do": "strobe", "offset": 5}])
    script, first_tick, model = play(case)
    assert model.skipped_total == 1
    assert script.strobes[first_tick + 305] == 0


def test_switch_waits_for_crossing_id_zero():
    script, first_tick, model = play(base_case())
    first = [frame for frame in model.frames if frame["first_of_menu"]]
    assert len(first) == 1
    assert first[0]["bcid"] == 0 and first[0]["frame_start"] == first_tick + 160 + gen_global.FRAME_DELAY_RESET


@pytest.mark.parametrize("raised_by", [7, 8, 9, 10, 11])
def test_raised_delay_takes_a_crossing_near_the_last_beat_of_the_switch(raised_by):
    value = gen_global.FRAME_DELAY_RESET + raised_by
    case = base_case(actions=[{"tick": 19, "do": "frame_delay", "value": value, "offset": 4, "exact": True},
                              {"tick": 20, "do": "source_delay", "value": value}])
    script, first_tick, model = play(case)

    # Crossing 20 is taken 9 cycles before L without the raise
    switch = model.switches[0]
    taken = {frame["crossing"]: frame["frame_start"] for frame in model.frames}
    print(f"raised by {raised_by}: crossing 20 taken in L{taken[20] - switch['last']:+d}")
    assert switch["crossing"] == 16
    assert switch["last"] == switch["taken"] + gen_global.GL_LATENCY + gen_global.BEATS - 1
    assert taken[20] - switch["last"] == raised_by - 9

    # Offsets that the switch reaches pass, others are refused
    case["load_edges"] = {"takings": [raised_by - 9]}
    gen_global.load_edges(case, "test", script, model)
    case["load_edges"] = {"takings": [raised_by - 8], "reach": 0}
    with pytest.raises(gen_global.GlobalCaseError):
        gen_global.load_edges(case, "test", script, model)

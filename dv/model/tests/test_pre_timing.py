# Crossing timing rules of the preprocessor model

import numpy as np
import pytest

from model import gen_pre, preproc as pre
from model.pre_cycle import PreCaseError, PreCycleModel

HEADER_AFTER_STROBE = pre.BEATS - 1 + pre.HEADER_DELAY


def play(case):
    case = {"kind": "pre", "seed": 1, "orbit_length": 16, "settings": {"std": {}}, "first_settings": "std"} | case
    rng = np.random.default_rng(1)
    settings = gen_pre.build_settings(case)
    script, source, _, _ = gen_pre.build_script(case, settings, rng)
    model = PreCycleModel(script, settings.values())
    model.run()
    return script, source, model


def header_ids(source, model):
    """Header crossing ID by source crossing of the ADC frame."""
    return {(record["cycle"] - HEADER_AFTER_STROBE - source.start) // pre.XING: record["bcid"]
            for record in model.frames_out}


def orbit_write(crossing, data, offset):
    return {"at": crossing, "do": "write", "addr": pre.REG_ORBIT_LENGTH, "data": data, "offset": offset,
            "exact": True}


def test_orbit_length_write_in_the_cycle_before_a_start_counts_from_the_next():
    # Crossing 16 wraps on the old orbit of 16, so its header is 0 - 3 + 16 and crossing 48 is the next ID 0
    _, source, model = play({"crossings": 60, "actions": [orbit_write(16, 32, -2)]})
    ids = header_ids(source, model)
    print("test_pre_timing: headers from crossing 14:", [ids[n] for n in range(14, 20)])
    assert [ids[n] for n in range(14, 20)] == [11, 12, 13, 30, 31, 0]
    assert [ids[n] for n in (47, 48, 49)] == [28, 29, 30]

    # Two cycles earlier the new orbit is held in the cycle before crossing 16, which counts on to 16
    _, source, model = play({"crossings": 60, "actions": [orbit_write(16, 32, -3)]})
    ids = header_ids(source, model)
    assert [ids[n] for n in range(14, 20)] == [11, 12, 13, 14, 15, 16]
    assert [ids[n] for n in (31, 32, 33, 35)] == [28, 29, 30, 0]


def test_orbit_shorter_than_the_current_id_wraps_at_the_next_start():
    _, source, model = play({"crossings": 60, "orbit_length": 64, "actions": [orbit_write(40, 20, 0)]})
    ids = header_ids(source, model)
    assert [ids[n] for n in range(40, 46)] == [37, 17, 18, 19, 0, 1]


def test_bc0_without_a_strobe():
    # Counted at a start with a nonzero ID and between starts, not at a start with ID 0 nor while unlocked
    _, _, model = play({"crossings": 80, "actions": [{"at": 20, "do": "bc0"}, {"at": 32, "do": "bc0"},
                                                      {"at": 40, "do": "bc0", "offset": 4},
                                                      {"at": 50, "do": "resync", "offset": 2},
                                                      {"at": 50, "do": "bc0", "offset": 6},
                                                      {"at": 52, "do": "bc0"}]})
    assert model.counters["BC0_ERRORS"] == 3
    assert model.totals["bc0_errors"] == 3


def test_bc0_without_a_strobe_does_not_lock_the_id():
    _, source, model = play({"crossings": 60, "orbit_start": 3, "actions": [{"at": 13, "do": "bc0"}]})
    assert model.counters["BC0_ERRORS"] == 1
    ids = header_ids(source, model)
    assert min(ids) == 29
    assert ids[29] == 13


def test_strobe_in_the_cycle_of_a_resync_locks_nothing():
    script, source, model = play({"crossings": 60, "actions": [{"at": 30, "do": "resync", "offset": -1,
                                                                 "exact": True}]})
    assert model.totals["resyncs"] == 1
    assert model.counters.get("STROBE_ERRORS", 0) == 0
    assert model.lock.frames[min(model.lock.frames)].start == source.strobe(31)


def test_spy_arm_during_a_capture_starts_again():
    _, source, model = play({"crossings": 80, "actions": [{"at": 2, "do": "spy_arm", "bcid": 4},
                                                          {"at": 9, "do": "spy_arm", "bcid": 6}]})
    first, second = model.captures
    assert first["abandoned"] is not None and len(first["frames"]) == 6
    assert [frame.start for frame in second["frames"]] == [source.strobe(22 + k) for k in range(pre.SPY_XINGS)]
    assert model.totals["captures"] == 1 and model.totals["abandoned"] == 1


def test_spy_read_of_words_an_abandoned_capture_wrote_is_refused():
    with pytest.raises(PreCaseError):
        play({"crossings": 120, "actions": [{"at": 2, "do": "spy_arm", "bcid": 4},
                                            {"at": 40, "do": "spy_arm", "bcid": 4},
                                            {"at": 58, "do": "spy_arm", "bcid": 4},
                                            {"at": 60, "do": "spy_read", "words": [0, 0], "parts": [0]}]})

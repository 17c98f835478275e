# Cycle rules of the preprocessor model

import numpy as np

from model import gen_pre, preproc as pre
from model.pre_cycle import PreCycleModel


def play(case):
    case = {"kind": "pre", "seed": 1, "orbit_length": 16} | case
    rng = np.random.default_rng(1)
    settings = gen_pre.build_settings(case)
    script, source, _, _ = gen_pre.build_script(case, settings, rng)
    model = PreCycleModel(script, settings.values())
    model.run()
    return script, source, model


def test_header_latency_and_first_decisions():
    script, source, model = play({"crossings": 40, "adc_delay": 4, "settings": {"std": {}}, "first_settings": "std"})
    first = model.frames_out[0]
    assert first["cycle"] == source.strobe(0) + 4 + 7 + pre.HEADER_DELAY
    assert all(record["cycle"] - record["beat7"] == pre.HEADER_DELAY for record in model.frames_out)
    gaps = {b["cycle"] - a["cycle"] for a, b in zip(model.frames_out, model.frames_out[1:])}
    assert gaps == {pre.XING}
    bad = [bool(record["decisions"].bad.all()) for record in model.decisions[:8]]
    assert bad == [True] * 6 + [False] * 2


def test_switch_at_crossing_id_zero():
    script, source, model = play({"crossings": 60, "settings": {"std": {}, "other": {"core_id": 6}},
                                  "first_settings": "std",
                                  "actions": [{"at": 5, "do": "load", "settings": "other"}]})
    names = [(record["bcid"], record["settings"]) for record in model.frames_out]
    switched = [bcid for (bcid, name), (_, before) in zip(names[1:], names) if name == "other" and before == "std"]
    assert switched == [0]
    assert all((record["words"][0][0] >> 16) & 0x1F == (6 if record["settings"] == "other" else 0)
               for record in model.frames_out)


def test_resync_close_to_last_crossing_expects_no_frame():
    script, source, model = play({"crossings": 60, "settings": {"std": {}}, "first_settings": "std",
                                  "faults": [{"at": 21, "kind": "missing"}],
                                  "actions": [{"at": 20, "do": "resync", "offset": 2},
                                              {"at": 21, "do": "step", "cycles": -5}]})
    assert model.totals["not_expected"] == 1
    assert model.totals["resyncs"] == 1
    starts = sorted(record["beat7"] for record in model.decisions)
    assert all(b - a >= pre.XING for a, b in zip(starts, starts[1:]))


def test_counter_clear_loses_the_event_of_its_cycle():
    script, source, model = play({"crossings": 30, "settings": {"std": {}}, "first_settings": "std",
                                  "faults": [{"at": 10, "kind": "beat_error", "beat": 0}]})
    beat_cycle = source.strobe(10)
    assert model.counters["BEAT_ERRORS"] == 1
    script2, _, model2 = play({"crossings": 30, "settings": {"std": {}}, "first_settings": "std",
                               "faults": [{"at": 10, "kind": "beat_error", "beat": 0}],
                               "actions": [{"at": 10, "do": "clear", "offset": 1}]})
    clear = [item for item in script2.transfers if item.addr == pre.REG_CTRL and item.data & pre.CTRL_COUNTER_CLEAR][0]
    assert clear.setup + 1 == beat_cycle + 2
    assert model2.counters.get("BEAT_ERRORS", 0) == 0

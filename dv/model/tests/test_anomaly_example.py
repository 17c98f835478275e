# Example anomaly weights

import contextlib
import io
import json
import re
import sys
from pathlib import Path

import numpy as np
import pytest

from model import cases, fixed, spec
from model.menu import MENU_RESET, menu_from_dict

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))

import anomaly_weights  # noqa: E402

COMMITTED = ROOT / "dv" / "tests" / "cases" / "anomaly_example.json"
CASE = ROOT / "dv" / "tests" / "cases" / "an_example_weights.json"


@pytest.fixture(scope="module")
def run(tmp_path_factory):
    """Run the generator once, keeping its printout and the region values it drew."""
    out = tmp_path_factory.mktemp("anomaly") / "anomaly_example.json"
    drawn = {}
    original = anomaly_weights.samples

    def keep():
        drawn["sets"] = original()
        return drawn["sets"]

    printout = io.StringIO()
    with pytest.MonkeyPatch.context() as patch, contextlib.redirect_stdout(printout):
        patch.setattr(anomaly_weights, "samples", keep)
        anomaly_weights.main(["--out", str(out)])
    print(printout.getvalue())
    return out, printout.getvalue(), drawn["sets"]


@pytest.fixture(scope="module")
def committed():
    return json.loads(COMMITTED.read_text())


# Score every crossing again from the words of the RAM, apart from the generator
def reference_scores(regions, menu, weights):
    weights = fixed.weights_from_words(fixed.weight_words(weights))
    a = regions @ weights.T + np.asarray(menu["anomaly_bias"])
    s1, s2 = menu["anomaly_shift1"], menu["anomaly_shift2"]
    h = np.maximum(a, 0)
    h = np.minimum(255, (h + (1 << s1 >> 1)) >> s1)
    z = np.maximum(menu["anomaly_offset"] + h @ np.asarray(menu["anomaly_out_weight"]), 0)
    return np.minimum(65535, (z + (1 << s2 >> 1)) >> s2)


def printed_counts(printout):
    match = re.search(r"flagged (\d+) of (\d+) background and (\d+) of (\d+) signal crossings", printout)
    assert match, "the generator printed no flagged counts"
    return [int(group) for group in match.groups()]


def test_committed_set_is_the_generators(run):
    out, _, _ = run
    assert out.read_text() == COMMITTED.read_text()
    print(f"{COMMITTED.name} matches the generator's output")


def test_set_fits_the_block(committed):
    assert next(iter(committed)) == "generated"
    assert "scripts/anomaly_weights.py" in committed["generated"]
    menu = menu_from_dict(committed["menu"], MENU_RESET)
    menu.check()
    fixed.check_weights(committed["weights"])
    assert 0 < menu.anomaly_thr < spec.ANOMALY_SCORE_MAX
    print(f"the menu and weights fit the block, threshold {menu.anomaly_thr}")


def test_printed_fractions_are_measured(run, committed):
    _, printout, (fit_set, test_set, signal_set) = run
    menu, weights = committed["menu"], np.asarray(committed["weights"], dtype=np.int64)
    model_menu = menu_from_dict(menu, MENU_RESET)
    counts = []
    for sample in (test_set, signal_set):
        scores = reference_scores(sample, menu, weights)
        flags = [fixed.anomaly_network(x, weights, model_menu).flag for x in sample]
        assert np.array_equal(np.asarray(flags), scores >= menu["anomaly_thr"])
        counts += [int(np.count_nonzero(flags)), len(sample)]
    assert printed_counts(printout) == counts

    # Check that the threshold keeps 99.9 % of the fitted background and the score clip is never near
    fit_scores = reference_scores(fit_set, menu, weights)
    assert np.mean(fit_scores >= menu["anomaly_thr"]) <= 1 - anomaly_weights.BACKGROUND_KEPT
    assert np.mean(fit_scores >= menu["anomaly_thr"] - 1) > 1 - anomaly_weights.BACKGROUND_KEPT
    largest = max(fit_scores.max(), reference_scores(test_set, menu, weights).max())
    assert largest < spec.ANOMALY_SCORE_MAX // 4
    print("flagged {} of {} background and {} of {} signal crossings as printed, ".format(*counts)
          + f"largest background score {largest}")


def test_readme_gives_the_measured_figures(run):
    _, printout, _ = run
    background, crossings, signal, signal_crossings = printed_counts(printout)
    readme = (ROOT / "README.rst").read_text()
    section = readme[readme.index("Anomaly score example"):]
    for count, total in ((background, crossings), (signal, signal_crossings)):
        figure = f"{count:,} of {total:,} ({100 * count / total:.2f} %)"
        assert figure in section, f"README lacks {figure}"
    for name in ("Background", "Signal"):
        points = re.search(rf"{name.lower()} over \d+ crossings, percentiles 50 % (\d+), 90 % (\d+), 99 % (\d+), "
                           r"99.9 % (\d+), 100 % (\d+)", printout).groups()
        assert "Median {}, 90 % {}, 99 % {}, 99.9 % {}, largest {}".format(*points) in section
    threshold = re.search(r"threshold (\d+)", printout).group(1)
    assert f"``ANOMALY_THR`` = {threshold}" in section
    print(f"the README gives the printed counts, percentiles and threshold {threshold}")


def test_example_case_flags_deposits_only(committed):
    case = json.loads(CASE.read_text())
    menu = cases.menu_from_json(case["menus"][case["menu"]], {})
    for name, value in committed["menu"].items():
        assert getattr(menu, name) == value
    assert menu.anomaly_enable and case["anomaly_weights"] == {str(menu.anomaly_bank): {"file": str(
        COMMITTED.relative_to(ROOT))}}

    commands, prediction, _ = cases.generate(case)
    deposits = {n for segment in case["traffic"] if segment["kind"] == "deposits"
                for n in range(segment["from"], segment["to"])}
    crossing_seq = [cmd.seq for cmd in commands if cmd.kind == "X"]
    scored = [(crossing_seq.index(frame.seq), frame.beats[spec.BEAT_MONITOR]) for frame in prediction.outputs.frames
              if frame.beats[spec.BEAT_MONITOR] is not None and frame.seq in crossing_seq]
    flagged = {n for n, beat in scored if (beat >> spec.BEAT_ANOMALY_FLAG_BIT) & 1}
    scores = [(n, (beat >> spec.BEAT_ANOMALY_SCORE_LSB) & spec.ANOMALY_SCORE_MAX) for n, beat in scored]
    background = [score for n, score in scores if n not in deposits and score]
    assert len(flagged) >= 3 and flagged <= deposits
    assert len(background) >= 40
    print(f"{len(flagged)} flagged crossings, all with deposits, and {len(background)} scored background crossings")

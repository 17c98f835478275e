# Intent of the jet merging cases

import functools
from pathlib import Path

import pytest

from model import cases
from model.menu import Menu

import test_lrmerge_rule as loops

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
LRJ_CASES = sorted(path.stem for path in CASES.glob("lrj_*.json"))
ABSENT_LOW_BIT, ABSENT_HIGH_BIT = 96, 97


@functools.lru_cache(maxsize=None)
def generate(name):
    case = cases.load(CASES / f"{name}.json")
    commands, prediction, builder = cases.generate(case)
    print(f"{name}: {len(prediction.crossings)} crossings played")
    return case, prediction, builder


def framed(prediction):
    return [c for c in prediction.crossings if c.beats is not None and c.result is not None]


# Local rule alone with merging off
@pytest.mark.parametrize("name", LRJ_CASES)
def test_lrj_case_with_merging_off_matches_the_local_rule(name):
    case, prediction, _ = generate(name)
    instance = case["instance"]
    checked = 0
    filled = 0
    for crossing in framed(prediction):
        menu = crossing.menu
        assert not loops.merging(menu), f"{name} crossing {crossing.index} merges"
        jet_lists = [[] for _ in range(loops.INSTANCES)]
        menus = [Menu() for _ in range(loops.INSTANCES)]
        jet_lists[instance] = list(crossing.result.jets_sent)
        menus[instance] = menu
        pieces, _ = loops.ring_rule(jet_lists, menus)
        expected = loops.beat8(loops.slots(pieces[instance], menu), menu.lrj_count)
        assert crossing.beats[8] == expected, f"{name} crossing {crossing.index}"
        assert (crossing.beats[9] >> ABSENT_LOW_BIT) & 3 == 0, f"{name} crossing {crossing.index}"
        checked += 1
        filled += expected != 0
    print(f"{name}: beat 8 of {checked} crossings equals the local rule, {filled} of them filled")
    assert checked >= 8 and filled >= 1

# Accuracy targets with pulses exactly at the isolation distance

from model.tests.test_pre_accuracy import run


def test_pulses_five_crossings_apart():
    misses, counts = run(5, 13, (31.0, 9730.0))
    assert counts["in_time"] > 500
    assert not misses, f"{len(misses)} misses with pulses 5 crossings apart"


def test_pulses_at_the_isolation_bounds():
    misses, counts = run(9, 14, (31.0, 9730.0))
    assert counts["in_time"] > 500
    assert not misses, f"{len(misses)} misses with pulses 9 crossings apart"

# Accuracy targets of the preprocessor on the standard pulse

import numpy as np

from model import pre_pulses, preproc as pre


def run(spacing, seed, amplitude, crossings=900):
    rng = np.random.default_rng(seed)
    settings = pre.standard_settings()
    pulses = pre_pulses.random_pulses(rng, crossings, range(pre.CHANNELS), 0.3, amplitude, spacing=spacing,
                                      first=8, last=crossings - 8)
    samples = pre_pulses.samples_from(pre_pulses.analog(crossings, pulses), rng, 1.0)
    et, decided = [], {}
    no_bad = np.zeros(pre.CHANNELS, dtype=bool)
    for m in range(crossings):
        if pre.LOOKAHEAD <= m < crossings - pre.LOOKAHEAD:
            et.append(pre.decide(samples[m - 3:m + 4], no_bad, settings).et)
            decided[m] = True
        else:
            et.append(np.zeros(pre.CHANNELS, dtype=np.int64))
    return pre_pulses.accuracy_report(pulses, samples, et, settings, decided)


def test_unsaturated_pulses():
    misses, counts = run(8, 11, (31.0, 972.0))
    assert counts["in_time"] > 3000 and counts["peaks"] > 3000
    assert not misses


def test_saturated_pulses():
    misses, counts = run(8, 12, (973.0, 9730.0))
    assert counts["saturated"] > 3000
    assert not misses


def test_float_et_of_standard_pulse():
    settings = pre.standard_settings()
    pulse = pre_pulses.Pulse(10, 0, 500.0)
    samples = pre_pulses.samples_from(pre_pulses.analog(20, [pulse]))
    assert abs(pre_pulses.float_et(samples, settings, 10, 0) - 100.0) < 0.2


def test_saturated_lower_edge():
    misses, counts = run(8, 13, (973.0, 976.0))
    print(f"lower edge: {counts['saturated']} pulses with their own sample saturated, "
          f"{counts['in_time']} below 1023 judged as unsaturated")
    assert counts["saturated"] > 1000 and counts["in_time"] > 100
    assert not misses

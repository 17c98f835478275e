# Preprocessor decisions against a loop implementation

import numpy as np

from model import preproc as pre


def decide_loop(samples, bad, settings):
    """One channel at a time, written from the rule text."""
    et_out, timing_out = [], []
    for c in range(pre.CHANNELS):
        s = [int(samples[i][c]) for i in range(7)]
        if bad[c]:
            et_out.append(0)
            timing_out.append(False)
            continue
        if settings.mask[c]:
            et_out.append(0)
            timing_out.append(False)
            continue
        sat = [value == 1023 for value in s]
        if any(sat):
            # s[3] is crossing m
            high = int(settings.sat_high)
            assigned = (sat[3] and not sat[2] and s[2] >= high) or (sat[2] and not sat[1] and s[1] < high)
            et_out.append(255 if assigned else 0)
            timing_out.append(False)
            continue
        coef = [int(value) for value in settings.coef[c]]
        f = []
        for k in (2, 3, 4):
            f.append(sum(coef[i] * s[k - 2 + i] for i in range(5)))
        if not (f[1] > f[0] and f[1] >= f[2]):
            et_out.append(0)
            timing_out.append(False)
            continue
        amplitude = max(0, f[1] - int(settings.pedestal[c]))
        rounded = (amplitude * int(settings.gain[c]) + 32768) // 65536
        et = 0 if rounded < int(settings.noise_cut[c]) else min(rounded, 255)
        timing = et != 0 and et >= settings.timing_min_et and \
            abs(f[2] - f[0]) * 256 > settings.timing_limit * amplitude
        et_out.append(et)
        timing_out.append(timing)
    return et_out, timing_out


def random_settings(rng):
    settings = pre.Settings()
    settings.coef = rng.integers(-32, 32, size=(pre.CHANNELS, pre.TAPS))
    settings.pedestal = rng.integers(-(1 << 18), 1 << 18, size=pre.CHANNELS)
    settings.pedestal[rng.random(pre.CHANNELS) < 0.5] = rng.integers(-2000, 20000)
    settings.gain = rng.integers(0, 4096, size=pre.CHANNELS)
    settings.noise_cut = rng.integers(0, 256, size=pre.CHANNELS)
    settings.noise_cut[rng.random(pre.CHANNELS) < 0.6] = 0
    settings.mask = rng.random(pre.CHANNELS) < 0.1
    settings.sat_high = int(rng.integers(0, 1024))
    settings.timing_limit = int(rng.integers(0, 4096)) if rng.random() < 0.2 else int(rng.integers(0, 200))
    settings.timing_min_et = int(rng.integers(0, 256)) if rng.random() < 0.2 else int(rng.integers(0, 6))
    return settings


def random_samples(rng):
    style = rng.integers(0, 4)
    if style == 0:
        samples = rng.integers(0, 1024, size=(7, pre.CHANNELS))
    elif style == 1:
        samples = rng.integers(1015, 1024, size=(7, pre.CHANNELS))
    elif style == 2:
        samples = rng.choice([0, 199, 200, 201, 500, 1022, 1023], size=(7, pre.CHANNELS))
    else:
        samples = np.repeat(rng.integers(0, 1024, size=(1, pre.CHANNELS)), 7, axis=0)
        samples[3:5] += rng.integers(0, 3, size=(2, pre.CHANNELS))
        samples = np.minimum(samples, 1023)
    return samples


def test_random_against_loop():
    rng = np.random.default_rng(7)
    compared = sat_seen = timing_seen = 0
    for trial in range(400):
        settings = random_settings(rng)
        if trial % 3 == 0:
            settings.sat_high = int(rng.choice([199, 200, 201]))
        samples = random_samples(rng)
        bad = rng.random(pre.CHANNELS) < 0.05
        decisions = pre.decide(samples, bad, settings)
        et, timing = decide_loop(samples, bad, settings)
        assert list(decisions.et) == et, f"trial {trial}"
        assert list(decisions.timing) == timing, f"trial {trial}"
        compared += pre.CHANNELS
        sat_seen += sum(1 for value in et if value == 255)
        timing_seen += sum(timing)
    print(f"{compared} decisions compared, {sat_seen} of ET 255, {timing_seen} with the timing bit")
    assert sat_seen > 100 and timing_seen > 100


def test_standard_constants():
    assert abs(pre.standard_peak_gain() - 52.94) < 1e-9
    assert pre.standard_gain() == 248
    assert pre.standard_settings().pedestal[0] == 3600


def test_plateau_gives_one_peak():
    settings = pre.standard_settings()
    settings.coef[:] = (0, 0, 1, 0, 0)
    settings.pedestal[:] = 0
    settings.gain[:] = 4095
    settings.noise_cut[:] = 0
    track = [0, 0, 0, 100, 300, 300, 300, 100, 0, 0, 0]
    peaks = []
    for m in range(3, len(track) - 3):
        window = np.array([[track[k]] * pre.CHANNELS for k in range(m - 3, m + 4)])
        peaks.append(int(pre.decide(window, np.zeros(pre.CHANNELS, bool), settings).et[0] != 0))
    assert peaks == [0, 1, 0, 0, 0]


def test_saturated_assignment_edges():
    settings = pre.standard_settings()
    for before, expected in ((199, (0, 255)), (200, (255, 0)), (201, (255, 0))):
        track = [50, 50, 50, 50, before, 1023, 1023, 600, 300, 50, 50, 50]
        ets = []
        for m in (5, 6):
            window = np.array([[track[k]] * pre.CHANNELS for k in range(m - 3, m + 4)])
            ets.append(int(pre.decide(window, np.zeros(pre.CHANNELS, bool), settings).et[0]))
        assert tuple(ets) == expected, before

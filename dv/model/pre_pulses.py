# Preprocessor pulses, float model and accuracy report

import math
from dataclasses import dataclass

import numpy as np

from model import preproc as pre

SATURATION_AMPLITUDE = 973
# A pulse is isolated when no other pulse of its channel lies from 8 crossings before it to 6 after
ISOLATION_BEFORE = 8
ISOLATION_AFTER = 6


@dataclass
class Pulse:
    crossing: int
    channel: int
    amplitude: float
    phase: float = 0.0

    @property
    def true_et(self):
        return self.amplitude / pre.COUNTS_PER_ET

    @property
    def true_crossing(self):
        return self.crossing + int(math.floor(self.phase + 0.5))

    @property
    def in_time(self):
        return self.phase == 0.0


def shape(x):
    """Standard shape g(x), linear between its points and zero outside."""
    points = np.arange(pre.STANDARD_SHAPE_FIRST, pre.STANDARD_SHAPE_FIRST + len(pre.STANDARD_SHAPE))
    return np.interp(x, points, pre.STANDARD_SHAPE, left=0.0, right=0.0)


def analog(crossings, pulses, pedestal=pre.STANDARD_PEDESTAL):
    """Pedestal plus the sum of the pulses, by crossing and channel, before noise and rounding."""
    level = np.full((crossings, pre.CHANNELS), float(pedestal))
    index = np.arange(crossings)
    for pulse in pulses:
        level[:, pulse.channel] += pulse.amplitude * shape(index - pulse.crossing - pulse.phase)
    return level


def samples_from(level, rng=None, noise=1.0):
    if rng is not None and noise > 0:
        level = level + rng.normal(0.0, noise, size=level.shape)
    return np.clip(np.floor(level + 0.5), 0, pre.SATURATED).astype(np.int64)


def saturates(pulse, pedestal=pre.STANDARD_PEDESTAL):
    """An in-time pulse reaches 1023 from the saturation amplitude on."""
    return pedestal + pulse.amplitude * max(pre.STANDARD_SHAPE) >= pre.SATURATED - 0.5


def random_pulses(rng, crossings, channels, rate, amplitude, phase=(0.0, 0.0), spacing=1, first=0, last=None):
    """Pulses in a share rate of the crossings of each channel, at least spacing crossings apart."""
    pulses = []
    last = crossings if last is None else last
    for channel in channels:
        crossing = first
        while crossing < last:
            if rng.random() < rate:
                low, high = phase
                value = 0.0 if low == high == 0 else float(rng.uniform(low, high))
                pulses.append(Pulse(crossing, channel, float(rng.uniform(*amplitude)), value))
                crossing += spacing
            else:
                crossing += 1
    return pulses


def float_et(samples, settings, crossing, channel):
    """Float ET of crossing m on one channel, with the real conversion factor, floored at 0."""
    window = samples[crossing - pre.LOOKAHEAD:crossing + pre.LOOKAHEAD + 1, channel]
    outputs = pre.filter_outputs(window[:, None], settings.coef[channel:channel + 1])
    centre = float(outputs[1][0])
    return max(0.0, (centre - float(settings.pedestal[channel])) * pre.standard_factor())


def isolated(pulse, pulses):
    return all(other is pulse or other.channel != pulse.channel
               or not -ISOLATION_BEFORE <= other.crossing - pulse.crossing <= ISOLATION_AFTER
               for other in pulses)


def accuracy_report(pulses, samples, et, settings, decided, printer=print, label="accuracy"):
    """Check the accuracy targets. et[m][c] is the fixed-point ET of crossing m, decided[m] tells whether
    crossing m was decided with good samples on every channel. Returns the list of misses."""
    misses = []
    counts = {"in_time": 0, "saturated": 0, "peaks": 0}
    cut = 2 * int(settings.noise_cut[0])
    crossings = samples.shape[0]

    def decided_around(m):
        return all(0 <= k < crossings and decided.get(k, False) for k in (m - 1, m, m + 1))

    def miss(kind, pulse, m, fixed, floating):
        line = (f"{label}: MISS {kind}: crossing {m} channel {pulse.channel} amplitude {pulse.amplitude:.2f} "
                f"phase {pulse.phase:+.3f} fixed ET {fixed} float ET {floating:.3f}")
        misses.append(line)
        printer(line)

    for pulse in pulses:
        m = pulse.true_crossing
        if not pulse.in_time or not isolated(pulse, pulses) or not decided_around(m):
            continue
        channel = pulse.channel
        window = samples[max(0, m - pre.LOOKAHEAD):m + pre.LOOKAHEAD + 1, channel]
        if not (window == pre.SATURATED).any() and pulse.true_et > cut:
            counts["in_time"] += 1
            if et[m][channel] == 0:
                miss("no ET at its crossing", pulse, m, et[m][channel], float_et(samples, settings, m, channel))
            for side in (m - 1, m + 1):
                if et[side][channel] != 0:
                    miss(f"ET beside it at {side}", pulse, side, et[side][channel],
                         float_et(samples, settings, side, channel))
        elif samples[m, channel] == pre.SATURATED and pulse.amplitude <= 10 * SATURATION_AMPLITUDE:
            counts["saturated"] += 1
            if et[m][channel] != pre.ET_MAX:
                miss("saturated pulse not 255", pulse, m, et[m][channel], 0.0)
            for side in (m - 1, m + 1):
                if et[side][channel] != 0:
                    miss(f"saturated pulse gives ET beside it at {side}", pulse, side, et[side][channel], 0.0)

    # Every peak of ET 1 to 254 against the float ET
    nearest = {}
    for pulse in pulses:
        nearest.setdefault((pulse.true_crossing, pulse.channel), pulse)
    for m in sorted(k for k, good in decided.items() if good):
        if not pre.LOOKAHEAD <= m < crossings - pre.LOOKAHEAD:
            continue
        window = samples[m - pre.LOOKAHEAD:m + pre.LOOKAHEAD + 1]
        if (window == pre.SATURATED).any():
            window_sat = (window == pre.SATURATED).any(axis=0)
        else:
            window_sat = np.zeros(pre.CHANNELS, dtype=bool)
        for channel in np.nonzero((et[m] >= 1) & (et[m] <= pre.ET_MAX - 1) & ~window_sat & ~settings.mask)[0]:
            counts["peaks"] += 1
            floating = float_et(samples, settings, m, channel)
            if abs(int(et[m][channel]) - floating) > 1.0:
                pulse = nearest.get((m, int(channel)), Pulse(m, int(channel), float("nan"), float("nan")))
                miss("ET more than one count from the float ET", pulse, m, int(et[m][channel]), floating)
    printer(f"{label}: {counts['in_time']} isolated in-time pulses above twice the noise cut, "
            f"{counts['saturated']} saturated in-time pulses, {counts['peaks']} peaks of ET 1 to 254 checked, "
            f"{len(misses)} misses")
    return misses, counts

# MET and MHT accuracy against float

import math
import random

from model import fixed
from model import global_stage as gs

TURN = 4096


def magnitude_bound(length):
    return 1 + length / 2 ** 16


def angle_error(code, x, y):
    """Distance in counts, modulo the full turn, from a 12-bit phi code to the float angle of (x, y)."""
    exact = (math.atan2(y, x) % (2 * math.pi)) * TURN / (2 * math.pi)
    error = abs(code - exact) % TURN
    return min(error, TURN - error)


class Worst:
    def __init__(self, name, angle_unit="counts"):
        self.name = name
        self.angle_unit = angle_unit
        self.magnitude = (0.0, None)
        self.angle = (0.0, None)
        self.checked = 0

    def add(self, magnitude_excess, angle_counts, vector):
        self.checked += 1
        if magnitude_excess > self.magnitude[0] or self.magnitude[1] is None:
            self.magnitude = (max(magnitude_excess, self.magnitude[0]), vector)
        if angle_counts is not None and (angle_counts > self.angle[0] or self.angle[1] is None):
            self.angle = (max(angle_counts, self.angle[0]), vector)

    def report(self, capsys):
        # Show the worst errors in the log of a passing run too
        with capsys.disabled():
            print(f"\n{self.name}: {self.checked} vectors, worst |MAG - |v|| / bound {self.magnitude[0]:.4f} at "
                  f"{self.magnitude[1]}, worst phi error {self.angle[0]:.4f} {self.angle_unit} at {self.angle[1]}")


def check_vector(x, y, width, worst):
    magnitude, code = gs.cordic(x, y, width)
    length = math.hypot(x, y)
    assert 0 <= magnitude < 1 << width and 0 <= code < TURN
    assert abs(magnitude - length) <= magnitude_bound(length), (
        f"W={width} ({x}, {y}): MAG {magnitude}, |v| {length:.3f}")
    counts = None
    if length >= 32:
        counts = angle_error(code, x, y)
        assert counts <= 1, f"W={width} ({x}, {y}): phi {code}, float {math.atan2(y, x):.6f} rad"
    worst.add(abs(magnitude - length) / magnitude_bound(length), counts, (x, y))


def component_limit(width):
    # Largest component of the vector: six 24-bit sums for MET, the MHT field itself for MHT
    return 6 * (1 << 23) if width == 27 else (1 << 25) - 1


def test_random_vectors(capsys):
    rng = random.Random(21)
    for width in (27, 26):
        worst = Worst(f"cordic W={width} random")
        limit = component_limit(width)
        for case in range(6000):
            scale = 2 ** rng.uniform(0, math.log2(limit))
            x = rng.choice((-1, 1)) * min(limit, int(rng.random() * scale))
            y = rng.choice((-1, 1)) * min(limit, int(rng.random() * scale))
            check_vector(x, y, width, worst)
        worst.report(capsys)


def test_axes_and_octant_boundaries(capsys):
    rng = random.Random(22)
    for width in (27, 26):
        worst = Worst(f"cordic W={width} axes and diagonals")
        limit = component_limit(width)
        lengths = [1, 2, 31, 32, 33, 1000, limit - 1, limit] + [rng.randrange(1, limit) for _ in range(150)]
        for length in lengths:
            for x, y in ((length, 0), (0, length), (-length, 0), (0, -length)):
                check_vector(x, y, width, worst)
            for sx in (-1, 1):
                for sy in (-1, 1):
                    for offset in (-1, 0, 1):
                        other = min(limit, max(0, length + offset))
                        check_vector(sx * length, sy * other, width, worst)
                        check_vector(sx * other, sy * length, width, worst)
        worst.report(capsys)


def test_largest_values(capsys):
    for width in (27, 26):
        worst = Worst(f"cordic W={width} largest")
        limit = component_limit(width)
        for x in (-limit, limit):
            for y in (-limit, limit, 0, 1, -1):
                check_vector(x, y, width, worst)
                check_vector(y, x, width, worst)
        worst.report(capsys)


def test_saturated_and_zero():
    for width in (27, 26):
        magnitude, _ = gs.cordic(5, -7, width, saturated=True)
        assert magnitude == (1 << width) - 1
        assert gs.cordic(0, 0, width)[0] == 0
    print("cordic: a saturated vector gives full scale and the zero vector 0")


def test_atan_table():
    # Values as listed in the specification
    assert gs.ATAN == [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0]
    assert gs.CORDIC_GAIN == round(2 ** 16 * math.prod(1 / math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(16)))
    print("cordic: angle table and gain as specified")


# MHT from jets
def jet_frames(jets_by_input):
    frames = []
    for index, jets in enumerate(jets_by_input):
        beats = [0] * 10
        beats[0] = (index << 12) | (1 << 56)
        for slot, jet in enumerate(sorted(jets, key=lambda jet: -jet.et)):
            beats[1 + slot // 4] |= fixed.jet_slot(jet) << (32 * (slot % 4))
        frames.append(beats)
    return frames


def exact_mht(members):
    ax = sum(et * math.cos(2 * math.pi * (phi + 0.5) / 96) for et, phi, _ in members)
    ay = sum(et * math.sin(2 * math.pi * (phi + 0.5) / 96) for et, phi, _ in members)
    return -ax, -ay


def check_mht(jets_by_input, threshold, worst):
    menu = gs.GlobalMenu(mht_jet_thr=threshold)
    result = gs.compute(jet_frames(jets_by_input), 0, True, menu)
    everything = sorted(((jet.et, 16 * index + jet.phi, jet.sat) for index, jets in enumerate(jets_by_input)
                         for jet in jets), key=lambda item: -item[0])
    members = [item for item in everything[:12] if item[0] >= threshold]
    x, y = exact_mht(members)
    length = math.hypot(x, y)
    total = sum(et for et, _, _ in members)
    bound = magnitude_bound(length) + total / 2 ** 16 + 1
    saturated = any(sat for _, _, sat in members)
    assert result.mht_sat == saturated
    if saturated:
        assert result.mht_mag == (1 << 26) - 1
        return
    assert abs(result.mht_mag - length) <= bound, f"MHT {result.mht_mag}, float {length:.3f}, bound {bound:.3f}"
    assert abs(result.mht * 32 - length) < 1e-6 * max(1.0, length)
    counts = None
    if length >= 32:
        # The vector's own bound of 1 count, widened by the angle of the table error at this length
        counts = angle_error(result.mht_angle, x, y)
        allowed = 1 + (total / 2 ** 16 + 1) / length * TURN / (2 * math.pi)
        assert counts <= allowed, f"MHT phi {result.mht_angle}, float {math.atan2(y, x):.6f}, allowed {allowed:.3f}"
        assert abs(((result.mht_phi - math.atan2(y, x)) + math.pi) % (2 * math.pi) - math.pi) < 1e-9
        counts /= allowed
    worst.add(abs(result.mht_mag - length) / bound, counts, (round(x, 1), round(y, 1)))


def test_mht_random_jets(capsys):
    rng = random.Random(23)
    worst = Worst("MHT against exact cosine and sine", "of the allowed")
    for case in range(1500):
        count = rng.randrange(0, 16)
        top = rng.choice((200, 5000, 100000, (1 << 21) - 1))
        jets_by_input = [[] for _ in range(6)]
        used = set()
        for _ in range(count):
            index = rng.randrange(6)
            phi = rng.randrange(16)
            if (index, phi) in used or len(jets_by_input[index]) == 12:
                continue
            used.add((index, phi))
            # Keep ET distinct so that the leading twelve are known without the tie rule
            et = rng.randrange(top + 1)
            while any(jet.et == et for jets in jets_by_input for jet in jets):
                et = rng.randrange(top + 1)
            jets_by_input[index].append(fixed.Jet(et=et, eta=rng.randrange(32), phi=phi, sat=rng.random() < 0.03))
        threshold = rng.choice((0, 0, rng.randrange(top + 1)))
        check_mht(jets_by_input, threshold, worst)
    worst.report(capsys)


def test_mht_largest_jets(capsys):
    worst = Worst("MHT of twelve full-scale jets", "of the allowed")
    top = (1 << 21) - 1

    # Bunch the twelve jets together in phi, the largest MHT possible
    jets_by_input = [[] for _ in range(6)]
    for phi in range(12):
        jets_by_input[0].append(fixed.Jet(et=top - phi, eta=0, phi=phi, sat=False))
    check_mht(jets_by_input, 0, worst)

    # Spread them over the ring, and over one quadrant of each sign
    for start in range(0, 96, 8):
        jets_by_input = [[] for _ in range(6)]
        for number in range(12):
            phi = (start + number * 2) % 96
            jets_by_input[phi // 16].append(fixed.Jet(et=top - number, eta=5, phi=phi % 16, sat=False))
        check_mht(jets_by_input, 0, worst)
    worst.report(capsys)


def test_intermediate_width(capsys):
    # Track the largest intermediate value over the largest first-quadrant vectors of each width
    angles = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0]
    rng = random.Random(24)
    for width in (27, 26):
        limit = component_limit(width)
        largest_seen = 0
        vectors = [(limit, limit), (limit, 0), (0, limit), (limit, 1)]
        vectors += [(rng.randrange(limit + 1), rng.randrange(limit + 1)) for _ in range(2000)]
        for x, y in vectors:
            values = [x << 8, y << 8, 0]
            for i in range(16):
                cx, cy, cz = values
                if cy >= 0:
                    values = [cx + (cy >> i), cy - (cx >> i), cz + angles[i]]
                else:
                    values = [cx - (cy >> i), cy + (cx >> i), cz - angles[i]]
                largest_seen = max(largest_seen, *(abs(value) for value in values))
            assert largest_seen < 1 << (width + 9), f"W={width} ({x}, {y}) reaches {largest_seen:#x}"
            magnitude = min((1 << width) - 1, (values[0] * 39797 + (1 << 23)) >> 24)
            assert gs.cordic(x, y, width) == (magnitude, ((values[2] % 65536 + 8) >> 4) % 4096)
        with capsys.disabled():
            print(f"\ncordic W={width}: largest intermediate {largest_seen} = 2^{math.log2(largest_seen):.3f}, "
                  f"limit 2^{width + 9}")

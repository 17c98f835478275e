# Global frame layout

import math
import random

from model import fixed
from model import global_stage as gs

# Frame table: model field name, most and least significant bit
FRAME_TABLE = (
    ("bcid", 11, 0),
    ("bcid_locked", 12, 12),
    ("first", 13, 13),
    ("request", 14, 14),
    ("menu_id", 31, 16),
    ("absent", 37, 32),
    ("cut", 45, 40),
    ("jet_count", 51, 48),
    ("eg_count", 55, 52),
    ("tau_count", 58, 56),
    ("lrj_count", 62, 60),
    ("passed", 95, 64),
    ("accepted", 127, 96),
    ("sum_et", 1057, 1032),
    ("sum_et_sat", 1058, 1058),
    ("sum_ht", 1091, 1059),
    ("sum_ht_sat", 1092, 1092),
    ("sum_ex", 1119, 1093),
    ("sum_ex_sat", 1120, 1120),
    ("sum_ey", 1147, 1121),
    ("sum_ey_sat", 1148, 1148),
    ("met_mag", 1175, 1149),
    ("met_angle", 1187, 1176),
    ("met_sat", 1188, 1188),
    ("mht_mag", 1214, 1189),
    ("mht_angle", 1226, 1215),
    ("mht_sat", 1227, 1227),
    ("score", 1243, 1228),
    ("flag", 1244, 1244),
)

# Slot table: first bit, slot width, slots, fields from bit 0 with their widths
SLOT_TABLE = {
    "jet": (128, 34, 12, (("et", 21), ("phi", 7), ("eta", 5), ("sat", 1))),
    "eg": (536, 29, 8, (("et", 14), ("phi", 7), ("eta", 5), ("iso", 1), ("hoe", 1), ("sat", 1))),
    "tau": (768, 32, 4, (("et", 18), ("phi", 7), ("eta", 5), ("iso", 1), ("sat", 1))),
    "lrj": (896, 34, 4, (("et", 17), ("phi", 7), ("eta", 5), ("subjets", 4), ("sat", 1))),
}
LIST_ENDS = {"jet": 535, "eg": 767, "tau": 895, "lrj": 1031}
SIGNED = ("sum_ex", "sum_ey")


def frame_int(beats):
    assert len(beats) == 10
    for beat in beats:
        assert 0 <= beat < 1 << 128
    return sum(beat << (128 * number) for number, beat in enumerate(beats))


def bits(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def largest(name, msb, lsb):
    return -1 if name in SIGNED else (1 << (msb - lsb + 1)) - 1


def slot_word(kind, values):
    word = 0
    lsb = 0
    for name, width in SLOT_TABLE[kind][3]:
        word |= values.get(name, 0) << lsb
        lsb += width
    return word


def test_each_field_alone():
    for name, msb, lsb in FRAME_TABLE:
        frame = frame_int(gs.pack_frame({name: largest(name, msb, lsb)}, {}))
        assert frame == bits(msb, lsb), f"{name}: set {frame:#x}, expected bits {msb}:{lsb}"
    print(f"frame: each of {len(FRAME_TABLE)} header, sum and missing-energy fields sits at its bits alone")


def test_each_slot_field_alone():
    checked = 0
    for kind, (first, width, slots, fields) in SLOT_TABLE.items():
        assert first + width * slots - 1 == LIST_ENDS[kind]
        offset = 0
        for name, field_width in fields:
            for slot in range(slots):
                words = [0] * slots
                words[slot] = slot_word(kind, {name: (1 << field_width) - 1})
                frame = frame_int(gs.pack_frame({}, {kind: words}))
                lsb = first + width * slot + offset
                assert frame == bits(lsb + field_width - 1, lsb), f"{kind} slot {slot} {name}"
                checked += 1
            offset += field_width
        assert offset == width
    print(f"frame: {checked} slot fields sit at their bits alone")


def test_everything_largest_bit_by_bit():
    values = {name: largest(name, msb, lsb) for name, msb, lsb in FRAME_TABLE}
    slots = {kind: [(1 << width) - 1] * count for kind, (_, width, count, _) in SLOT_TABLE.items()}
    frame = frame_int(gs.pack_frame(values, slots))

    expected = 0
    for _, msb, lsb in FRAME_TABLE:
        expected |= bits(msb, lsb)
    for kind, (first, width, count, _) in SLOT_TABLE.items():
        expected |= bits(first + width * count - 1, first)
    for position in range(1280):
        assert (frame >> position) & 1 == (expected >> position) & 1, f"bit {position}"
    # Bits 15, 39:38, 47:46, 59 and 63 of the header are spare
    assert bin(frame).count("1") == 1245 - 7
    assert frame >> 1244 == 1
    assert gs.spare_bits(gs.pack_frame(values, slots)) == 0
    print("frame: every field at its largest value sets exactly the bits of the table, up to bit 1244")


def test_round_trip():
    rng = random.Random(51)
    for case in range(500):
        values = {}
        for name, msb, lsb in FRAME_TABLE:
            width = msb - lsb + 1
            if name in SIGNED:
                values[name] = rng.randrange(-(1 << (width - 1)), 1 << (width - 1))
            else:
                values[name] = rng.randrange(1 << width)
        slots = {kind: [rng.randrange(1 << width) for _ in range(count)]
                 for kind, (_, width, count, _) in SLOT_TABLE.items()}
        beats = gs.pack_frame(values, slots)
        assert gs.unpack_frame(beats) == (values, slots)

        # Unpack a random frame and pack it again: only the spare bits are lost
        raw = [rng.randrange(1 << 128) for _ in range(10)]
        again = gs.pack_frame(*gs.unpack_frame(raw))
        spare = gs.spare_bits(raw)
        assert frame_int(again) == frame_int(raw) & ~spare
        assert spare & bits(1279, 1245) == frame_int(raw) & bits(1279, 1245)
    print("frame: 500 random frames pack and unpack to the same fields")


# Largest inputs through the whole crossing
def largest_input(index, bcid, menu_id):
    beats = [0] * 10
    beats[0] = bcid | (index << 12) | (menu_id << 16) | (1 << 56) | (1 << 58)
    for slot in range(12):
        jet = fixed.Jet(et=(1 << 21) - 1, eta=31, phi=15 - slot, sat=True)
        beats[1 + slot // 4] |= fixed.jet_slot(jet) << (32 * (slot % 4))
    for slot in range(8):
        eg = fixed.EGamma(et=(1 << 14) - 1, eta=31, phi=15 - slot, iso=True, hoe=True, sat=True)
        beats[4 + slot // 4] |= fixed.eg_slot(eg) << (32 * (slot % 4))
    for slot in range(4):
        tau = fixed.Tau(et=(1 << 18) - 1, eta=31, phi=15 - slot, iso=True, sat=True)
        beats[7] |= fixed.tau_slot(tau) << (32 * slot)
        lrjet = fixed.LargeJet(et=(1 << 17) - 1, eta=31, phi=15 - slot, subjets=15, sat=True)
        beats[8] |= fixed.lrjet_slot(lrjet) << (32 * slot)
    full_xy = (1 << 23) - 1
    beats[6] = (((1 << 23) - 1) | (1 << 31) | (((1 << 30) - 1) << 32) | (1 << 63)
                | (full_xy << 64) | (1 << 95) | (full_xy << 96) | (1 << 127))
    beats[9] = 0xFFFF << 64
    return beats


def test_largest_crossing():
    menu = gs.GlobalMenu(menu_id=0xFFFF, inst_menu_id=0xABCD)
    for index in range(32):
        menu.conds[index] = gs.Condition(enable=True, kind=4, thr=(1 << 32) - 1, prescale=1)
    stage = gs.GlobalStage()
    stage.switch(menu)
    frames = [largest_input(index, 0xFFF, 0xABCD) for index in range(6)]
    result = stage.crossing(frames, 0xFFF, True)
    frame = frame_int(result.beats)

    def read(name):
        for field, msb, lsb in FRAME_TABLE:
            if field == name:
                return (frame >> lsb) & ((1 << (msb - lsb + 1)) - 1)
        raise KeyError(name)

    # Header, counts and sums by hand
    expected = {
        "bcid": 0xFFF, "bcid_locked": 1, "first": 1, "request": 1, "menu_id": 0xFFFF, "absent": 0, "cut": 0,
        "jet_count": 12, "eg_count": 8, "tau_count": 4, "lrj_count": 4,
        "passed": 0xFFFFFFFF, "accepted": 0xFFFFFFFF,
        "sum_et": 6 * ((1 << 23) - 1), "sum_et_sat": 1, "sum_ht": 6 * ((1 << 30) - 1), "sum_ht_sat": 1,
        "sum_ex": 6 * ((1 << 23) - 1), "sum_ex_sat": 1, "sum_ey": 6 * ((1 << 23) - 1), "sum_ey_sat": 1,
        "met_mag": (1 << 27) - 1, "met_sat": 1, "mht_mag": (1 << 26) - 1, "mht_sat": 1,
        "score": 0xFFFF, "flag": 1,
    }
    for name, value in expected.items():
        assert read(name) == value, f"{name}: {read(name):#x}, expected {value:#x}"

    # Angles of the two vectors against float: MET points to 225 degrees, MHT away from the jets of input 0
    assert abs(read("met_angle") - 2560) <= 1
    mht_angle = math.atan2(-sum(math.sin(2 * math.pi * (g + 0.5) / 96) for g in range(4, 16)),
                           -sum(math.cos(2 * math.pi * (g + 0.5) / 96) for g in range(4, 16))) % (2 * math.pi)
    assert abs(read("mht_angle") - mht_angle * 4096 / (2 * math.pi)) <= 1

    # Lists: equal ET everywhere, so input 0 fills them in its own slot order
    for kind, (first, width, count, fields) in SLOT_TABLE.items():
        for slot in range(count):
            word = (frame >> (first + width * slot)) & ((1 << width) - 1)
            full = {"et": (1 << fields[0][1]) - 1, "phi": 15 - slot, "eta": 31, "iso": 1, "hoe": 1,
                    "subjets": 15, "sat": 1}
            assert word == slot_word(kind, {name: full[name] for name, _ in fields}), f"{kind} slot {slot}"
    assert frame >> 1245 == 0
    print("frame: a crossing of six full-scale inputs gives every field by hand")

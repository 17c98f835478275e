# Global stage model

import copy
import math
from dataclasses import dataclass, field

from . import spec

# Inputs and frames
INPUTS = spec.NUM_INSTANCES
BEATS = spec.FRAME_BEATS
BEAT_BITS = 128
BEAT_MASK = (1 << BEAT_BITS) - 1
FRAME_BITS = BEATS * BEAT_BITS
GL_LATENCY = 40
FRAME_DELAY_MIN = 10
FRAME_DELAY_MAX = 159
FRAME_DELAY_RESET = 109

# Input frame fields
IN_BCID_BITS = 12
IN_INSTANCE_LSB = 12
IN_INSTANCE_BITS = 3
IN_MENU_LSB = 16
IN_LOCKED_BIT = 56
IN_ANOMALY_FLAG_BIT = 58
IN_JET_BEAT = 1
IN_EG_BEAT = 4
IN_SUMS_BEAT = 6
IN_TAU_BEAT = 7
IN_LRJ_BEAT = 8
IN_SCORE_BEAT = 9
IN_SCORE_LSB = 64
SLOT_BITS = 32
LANES = BEAT_BITS // SLOT_BITS

# Global lists
GL_JETS = 12
GL_EGS = 8
GL_TAUS = 4
GL_LRJS = 4
PHI_BITS = 4
GL_PHI_BITS = 7
ETA_BITS = 5

# Ring sums and missing energy
GL_ET_BITS = 26
GL_HT_BITS = 33
GL_EXY_BITS = 27
GL_MET_BITS = GL_EXY_BITS
GL_MHT_BITS = 26
GL_ANGLE_BITS = 12
LSB_GEV = 1.0 / 32

# CORDIC
CORDIC_ITERATIONS = 16
CORDIC_GUARD = 8
CORDIC_Z_BITS = 16
CORDIC_GAIN = 39797
ATAN = [round(2 ** 16 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(CORDIC_ITERATIONS)]

# Conditions
CONDS = 32
COND_TYPES = 10
COND_JET, COND_EG, COND_TAU, COND_LRJ = 0, 1, 2, 3
COND_ET, COND_HT, COND_MET, COND_MHT = 4, 5, 6, 7
COND_ANOMALY, COND_MASS = 8, 9
THR_BITS = 32
MASS_BITS = 32
MASS_SHIFT = 21
PRESCALE_BITS = 24
COUNT_BITS = 2
COSH_BITS = 20
COSH_FRAC = 12
COSH_ROWS = 32
COSH_ONE = 1 << COSH_FRAC
COSD_ENTRIES = 49
DM_BITS = 20
DM_MAX = (1 << DM_BITS) - 1
MASS_JETS = 4

# Registers
REG_IDENT = 0x0000
REG_VERSION = 0x0004
REG_CTRL = 0x0008
REG_STATUS = 0x000C
REG_ORBIT_LENGTH = 0x0014
REG_FRAME_DELAY = 0x0018
REG_ACTIVE_MENU_ID = 0x0030
REG_REQUEST_COUNT = 0x0040
REG_FRAMES_SKIPPED = 0x0044
REG_STROBE_ERRORS = 0x0050
REG_BC0_ERRORS = 0x0054
REG_INPUT_MISSED_BASE = 0x0080
REG_COND_PASSED_BASE = 0x0100
REG_COND_ACCEPTED_BASE = 0x0180
REG_MENU_ID = 0x0800
REG_INST_MENU_ID = 0x0804
REG_MHT_JET_THR = 0x0808
REG_COSH_BASE = 0x0900
REG_SINH_BASE = 0x0980
REG_COND_BASE = 0x0C00
REG_COND_STRIDE = 0x10
REG_COND_CFG = 0x0
REG_COND_THR = 0x4
REG_COND_MASS = 0x8
REG_PRESCALE = 0xC
MENU_FIRST = 0x0800
MENU_LAST = 0x0DFF
IDENT_VALUE = 0x45525947
VERSION_VALUE = 0x00010200

# Condition word fields
CFG_TYPE_LSB = 0
CFG_COUNT_LSB = 4
CFG_ISO_BIT = 6
CFG_HOE_BIT = 7
CFG_SCORE_BIT = 8
CFG_ETA_LOW_LSB = 10
CFG_ETA_HIGH_LSB = 15
CFG_MIN_DETA_LSB = 20
CFG_ENABLE_BIT = 31

# Instance slot fields: name, lsb, width
INSTANCE_SLOTS = {
    "jet": (("valid", 0, 1), ("et", 1, spec.WSUM_BITS), ("phi", 22, PHI_BITS), ("eta", 26, ETA_BITS),
            ("sat", 31, 1)),
    "eg": (("valid", 0, 1), ("et", 1, spec.EG_ET_BITS), ("phi", 15, PHI_BITS), ("eta", 19, ETA_BITS),
           ("iso", 24, 1), ("hoe", 25, 1), ("sat", 26, 1)),
    "tau": (("valid", 0, 1), ("et", 1, spec.TAU_ET_BITS), ("phi", 19, PHI_BITS), ("eta", 23, ETA_BITS),
            ("iso", 28, 1), ("sat", 29, 1)),
    "lrj": (("valid", 0, 1), ("et", 1, spec.LRJ_ET_BITS), ("phi", 18, PHI_BITS), ("eta", 22, ETA_BITS),
            ("subjets", 27, spec.LRJ_SUBJETS_BITS), ("sat", 31, 1)),
}

# Global slot fields: name, lsb, width
GLOBAL_SLOTS = {
    "jet": (("et", 0, spec.WSUM_BITS), ("phi", 21, GL_PHI_BITS), ("eta", 28, ETA_BITS), ("sat", 33, 1)),
    "eg": (("et", 0, spec.EG_ET_BITS), ("phi", 14, GL_PHI_BITS), ("eta", 21, ETA_BITS), ("iso", 26, 1),
           ("hoe", 27, 1), ("sat", 28, 1)),
    "tau": (("et", 0, spec.TAU_ET_BITS), ("phi", 18, GL_PHI_BITS), ("eta", 25, ETA_BITS), ("iso", 30, 1),
            ("sat", 31, 1)),
    "lrj": (("et", 0, spec.LRJ_ET_BITS), ("phi", 17, GL_PHI_BITS), ("eta", 24, ETA_BITS),
            ("subjets", 29, spec.LRJ_SUBJETS_BITS), ("sat", 33, 1)),
}
GLOBAL_SLOT_BITS = {"jet": 34, "eg": 29, "tau": 32, "lrj": 34}

# Lists of an input frame: first beat and length
LISTS = {
    "jet": (IN_JET_BEAT, GL_JETS),
    "eg": (IN_EG_BEAT, GL_EGS),
    "tau": (IN_TAU_BEAT, GL_TAUS),
    "lrj": (IN_LRJ_BEAT, GL_LRJS),
}
LIST_SIZE = {"jet": GL_JETS, "eg": GL_EGS, "tau": GL_TAUS, "lrj": GL_LRJS}
KINDS = ("jet", "eg", "tau", "lrj")

# Global frame fields: name, lsb, width
FRAME_FIELDS = (
    ("bcid", 0, 12),
    ("bcid_locked", 12, 1),
    ("first", 13, 1),
    ("request", 14, 1),
    ("menu_id", 16, 16),
    ("absent", 32, INPUTS),
    ("cut", 40, INPUTS),
    ("jet_count", 48, 4),
    ("eg_count", 52, 4),
    ("tau_count", 56, 3),
    ("lrj_count", 60, 3),
    ("passed", 64, CONDS),
    ("accepted", 96, CONDS),
    ("sum_et", 1032, GL_ET_BITS),
    ("sum_et_sat", 1058, 1),
    ("sum_ht", 1059, GL_HT_BITS),
    ("sum_ht_sat", 1092, 1),
    ("sum_ex", 1093, GL_EXY_BITS),
    ("sum_ex_sat", 1120, 1),
    ("sum_ey", 1121, GL_EXY_BITS),
    ("sum_ey_sat", 1148, 1),
    ("met_mag", 1149, GL_MET_BITS),
    ("met_angle", 1176, GL_ANGLE_BITS),
    ("met_sat", 1188, 1),
    ("mht_mag", 1189, GL_MHT_BITS),
    ("mht_angle", 1215, GL_ANGLE_BITS),
    ("mht_sat", 1227, 1),
    ("score", 1228, spec.ANOMALY_SCORE_BITS),
    ("flag", 1244, 1),
)
SIGNED_FIELDS = ("sum_ex", "sum_ey")
SLOT_LSB = {"jet": 128, "eg": 536, "tau": 768, "lrj": 896}


def field_of(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def cosd_table():
    return [spec.round_half_away(2 ** 14 * math.cos(2 * math.pi * d / spec.RING_PHI)) for d in range(COSD_ENTRIES)]


COSD = cosd_table()


# Menu
@dataclass
class Condition:
    enable: bool = False
    kind: int = 0
    count: int = 0
    iso: bool = False
    hoe: bool = False
    score: bool = False
    eta_low: int = 0
    eta_high: int = 0
    min_deta: int = 0
    thr: int = 0
    mass: int = 0
    prescale: int = 0

    def cfg_word(self):
        return ((self.kind << CFG_TYPE_LSB) | (self.count << CFG_COUNT_LSB) | (int(self.iso) << CFG_ISO_BIT)
                | (int(self.hoe) << CFG_HOE_BIT) | (int(self.score) << CFG_SCORE_BIT)
                | (self.eta_low << CFG_ETA_LOW_LSB) | (self.eta_high << CFG_ETA_HIGH_LSB)
                | (self.min_deta << CFG_MIN_DETA_LSB) | (int(self.enable) << CFG_ENABLE_BIT))

    def set_cfg_word(self, word):
        self.kind = field_of(word, CFG_TYPE_LSB, 4)
        self.count = field_of(word, CFG_COUNT_LSB, COUNT_BITS)
        self.iso = bool(field_of(word, CFG_ISO_BIT, 1))
        self.hoe = bool(field_of(word, CFG_HOE_BIT, 1))
        self.score = bool(field_of(word, CFG_SCORE_BIT, 1))
        self.eta_low = field_of(word, CFG_ETA_LOW_LSB, ETA_BITS)
        self.eta_high = field_of(word, CFG_ETA_HIGH_LSB, ETA_BITS)
        self.min_deta = field_of(word, CFG_MIN_DETA_LSB, ETA_BITS)
        self.enable = bool(field_of(word, CFG_ENABLE_BIT, 1))

    def check(self):
        limits = (("kind", COND_TYPES - 1), ("count", (1 << COUNT_BITS) - 1), ("eta_low", 31), ("eta_high", 31),
                  ("min_deta", 31), ("thr", (1 << THR_BITS) - 1), ("mass", (1 << MASS_BITS) - 1),
                  ("prescale", (1 << PRESCALE_BITS) - 1))
        for name, top in limits:
            value = getattr(self, name)
            if not 0 <= value <= top:
                raise ValueError(f"condition {name} = {value} is outside 0 to {top}")


def reset_conditions():
    return [Condition() for _ in range(CONDS)]


@dataclass
class GlobalMenu:
    menu_id: int = 0
    inst_menu_id: int = 0
    mht_jet_thr: int = 0
    cosh: list = field(default_factory=lambda: [COSH_ONE] * COSH_ROWS)
    sinh: list = field(default_factory=lambda: [0] * COSH_ROWS)
    conds: list = field(default_factory=reset_conditions)

    def check(self):
        if not 0 <= self.menu_id < 1 << 16 or not 0 <= self.inst_menu_id < 1 << 16:
            raise ValueError("menu IDs are 16 bits")
        if not 0 <= self.mht_jet_thr < 1 << spec.WSUM_BITS:
            raise ValueError("MHT_JET_THR is 21 bits")
        if len(self.cosh) != COSH_ROWS or len(self.sinh) != COSH_ROWS or len(self.conds) != CONDS:
            raise ValueError("a menu has 32 COSH, 32 SINH and 32 conditions")
        for value in self.cosh:
            if not 0 <= value < 1 << COSH_BITS:
                raise ValueError(f"COSH value {value} is not 20 bits unsigned")
        for value in self.sinh:
            if not -(1 << (COSH_BITS - 1)) <= value < 1 << (COSH_BITS - 1):
                raise ValueError(f"SINH value {value} is not 20 bits signed")
        for condition in self.conds:
            condition.check()

    def register_writes(self, previous=None):
        """Return the (address, value) writes that load this menu into the shadow menu. With previous, only the
        registers whose value differs from that menu are written."""
        self.check()
        writes = [(REG_MENU_ID, self.menu_id), (REG_INST_MENU_ID, self.inst_menu_id),
                  (REG_MHT_JET_THR, self.mht_jet_thr)]
        writes += [(REG_COSH_BASE + 4 * row, self.cosh[row]) for row in range(COSH_ROWS)]
        writes += [(REG_SINH_BASE + 4 * row, self.sinh[row] & ((1 << COSH_BITS) - 1)) for row in range(COSH_ROWS)]
        for index, condition in enumerate(self.conds):
            base = REG_COND_BASE + REG_COND_STRIDE * index
            writes += [(base + REG_COND_CFG, condition.cfg_word()), (base + REG_COND_THR, condition.thr),
                       (base + REG_COND_MASS, condition.mass), (base + REG_PRESCALE, condition.prescale)]
        if previous is not None:
            old = dict(previous.register_writes())
            writes = [(address, value) for address, value in writes if old[address] != value]
        return writes

    def apply_write(self, address, value):
        """Apply one shadow menu write as the register map takes it. Return False for an address outside the
        menu's registers or a value outside a field's legal range, which the block refuses."""
        value &= 0xFFFFFFFF
        if address == REG_MENU_ID:
            self.menu_id = value & 0xFFFF
        elif address == REG_INST_MENU_ID:
            self.inst_menu_id = value & 0xFFFF
        elif address == REG_MHT_JET_THR:
            self.mht_jet_thr = value & ((1 << spec.WSUM_BITS) - 1)
        elif REG_COSH_BASE <= address < REG_COSH_BASE + 4 * COSH_ROWS and address % 4 == 0:
            self.cosh[(address - REG_COSH_BASE) // 4] = value & ((1 << COSH_BITS) - 1)
        elif REG_SINH_BASE <= address < REG_SINH_BASE + 4 * COSH_ROWS and address % 4 == 0:
            self.sinh[(address - REG_SINH_BASE) // 4] = spec.signed(value, COSH_BITS)
        elif REG_COND_BASE <= address < REG_COND_BASE + REG_COND_STRIDE * CONDS and address % 4 == 0:
            condition = self.conds[(address - REG_COND_BASE) // REG_COND_STRIDE]
            offset = (address - REG_COND_BASE) % REG_COND_STRIDE
            if offset == REG_COND_CFG:
                if field_of(value, CFG_TYPE_LSB, 4) >= COND_TYPES:
                    return False
                condition.set_cfg_word(value)
            elif offset == REG_COND_THR:
                condition.thr = value
            elif offset == REG_COND_MASS:
                condition.mass = value
            else:
                condition.prescale = value & ((1 << PRESCALE_BITS) - 1)
        else:
            return False
        return True

    def read_word(self, address):
        """Value that a read of a shadow menu register returns, reserved bits zero."""
        return dict(self.register_writes())[address]

    def copy(self):
        return copy.deepcopy(self)


# Global objects and result
@dataclass
class GlobalObject:
    kind: str
    et: int
    phi: int
    eta: int
    sat: bool = False
    iso: bool = False
    hoe: bool = False
    subjets: int = 0
    source: tuple = (0, 0)


@dataclass
class GlobalResult:
    beats: list
    request: bool
    passed: int
    accepted: int
    absent: int
    cut: int
    met: float
    met_phi: float
    mht: float
    mht_phi: float
    bcid: int = 0
    bcid_locked: bool = False
    first: bool = False
    menu_id: int = 0
    used: list = field(default_factory=list)
    lists: dict = field(default_factory=dict)
    counts: dict = field(default_factory=dict)
    sum_et: int = 0
    sum_et_sat: bool = False
    sum_ht: int = 0
    sum_ht_sat: bool = False
    sum_ex: int = 0
    sum_ex_sat: bool = False
    sum_ey: int = 0
    sum_ey_sat: bool = False
    met_mag: int = 0
    met_angle: int = 0
    met_sat: bool = False
    mht_x: int = 0
    mht_y: int = 0
    mht_mag: int = 0
    mht_angle: int = 0
    mht_sat: bool = False
    mht_jets: list = field(default_factory=list)
    score: int = 0
    flag: bool = False
    pair_mass2: list = field(default_factory=list)


# Taking of inputs
def taken(beat0, input_index, bcid, inst_menu_id):
    """True when beat 0 of a frame that starts at the expected cycle passes the checks of the header."""
    return (field_of(beat0, 0, IN_BCID_BITS) == bcid
            and field_of(beat0, IN_LOCKED_BIT, 1) == 1
            and field_of(beat0, IN_INSTANCE_LSB, IN_INSTANCE_BITS) == input_index
            and field_of(beat0, IN_MENU_LSB, 16) == inst_menu_id)


def take_inputs(frames, bcid, inst_menu_id):
    """Return the used beats of every input (ten beats, zero where not used) and the absent and cut masks."""
    if len(frames) != INPUTS:
        raise ValueError(f"a crossing has {INPUTS} inputs, got {len(frames)}")
    used = []
    absent = 0
    cut = 0
    for index, frame in enumerate(frames):
        beats = [0] * BEATS
        if frame is not None and len(frame) > BEATS:
            raise ValueError(f"input {index} has {len(frame)} beats")
        if not frame or not taken(frame[0] & BEAT_MASK, index, bcid, inst_menu_id):
            absent |= 1 << index
        else:
            if len(frame) < BEATS:
                cut |= 1 << index
            for beat, value in enumerate(frame):
                beats[beat] = value & BEAT_MASK
        used.append(beats)
    return used, absent, cut


def slot_fields(kind, word):
    return {name: field_of(word, lsb, width) for name, lsb, width in INSTANCE_SLOTS[kind]}


def input_slots(kind, beats):
    """Instance slot words of one list of an input, in slot order."""
    first, size = LISTS[kind]
    return [field_of(beats[first + slot // LANES], SLOT_BITS * (slot % LANES), SLOT_BITS) for slot in range(size)]


def instance_slot(kind, **fields):
    """Instance slot word of a valid object, from its fields (et, phi, eta, sat and the kind's flags)."""
    word = 1
    for name, lsb, width in INSTANCE_SLOTS[kind][1:]:
        value = int(fields.pop(name, 0))
        if not 0 <= value < 1 << width:
            raise ValueError(f"{kind} {name} = {value} does not fit {width} bits")
        word |= value << lsb
    if fields:
        raise ValueError(f"{kind} slot has no field {sorted(fields)}")
    return word


def input_frame(index, bcid, inst_menu_id, slots=None, sums=None, flag=False, score=0, locked=True):
    """Ten beats of an instance frame as the global stage takes it. slots: slot words of each kind in list
    order; sums: et, ht, ex, ey and their _sat flags."""
    beats = [0] * BEATS
    beats[0] = ((bcid & ((1 << IN_BCID_BITS) - 1)) | (index << IN_INSTANCE_LSB) | (inst_menu_id << IN_MENU_LSB)
                | (int(locked) << IN_LOCKED_BIT) | (int(flag) << IN_ANOMALY_FLAG_BIT))
    for kind, words in (slots or {}).items():
        first, size = LISTS[kind]
        if len(words) > size:
            raise ValueError(f"{len(words)} {kind} slots")
        for slot, word in enumerate(words):
            beats[first + slot // LANES] |= (word & 0xFFFFFFFF) << (SLOT_BITS * (slot % LANES))
    # Sign-extend Ex and Ey to bit 30 as the instance sends them
    sums = sums or {}
    xy_mask = (1 << 31) - 1
    beats[IN_SUMS_BEAT] = (sums.get("et", 0) | int(sums.get("et_sat", 0)) << 31
                           | sums.get("ht", 0) << 32 | int(sums.get("ht_sat", 0)) << 63
                           | (sums.get("ex", 0) & xy_mask) << 64 | int(sums.get("ex_sat", 0)) << 95
                           | (sums.get("ey", 0) & xy_mask) << 96 | int(sums.get("ey_sat", 0)) << 127)
    beats[IN_SCORE_BEAT] = score << IN_SCORE_LSB
    return beats


# Global lists
def object_beats(a, b):
    """Order of the global lists on (input, slot, valid, et) tuples."""
    input_a, slot_a, valid_a, et_a = a
    input_b, slot_b, valid_b, et_b = b
    if valid_a and not valid_b:
        return True
    if valid_a and valid_b:
        if et_a != et_b:
            return et_a > et_b
        if input_a != input_b:
            return input_a < input_b
    return input_a == input_b and slot_a < slot_b


def rank_merge(kind, used):
    """Return the global list of one kind as GlobalObjects in slot order and the number sent."""
    size = LIST_SIZE[kind]
    entries = []
    for index, beats in enumerate(used):
        for slot, word in enumerate(input_slots(kind, beats)):
            fields = slot_fields(kind, word)
            entries.append(((index, slot, fields["valid"], fields["et"]), fields))
    valid = [entry for entry in entries if entry[0][2]]

    # Rank each valid object by the objects of the other inputs that beat it
    placed = [None] * size
    for key, fields in valid:
        rank = key[1] + sum(1 for other, _ in valid if other[0] != key[0] and object_beats(other, key))
        if rank < size:
            obj = GlobalObject(kind=kind, et=fields["et"], phi=16 * key[0] + fields["phi"], eta=fields["eta"],
                               sat=bool(fields["sat"]), iso=bool(fields.get("iso", 0)),
                               hoe=bool(fields.get("hoe", 0)), subjets=fields.get("subjets", 0), source=key[:2])
            # Two objects meet in a slot only for inputs out of order, where the list is undefined
            if placed[rank] is None:
                placed[rank] = obj
    count = min(size, len(valid))
    listed = []
    for slot in range(count):
        obj = placed[slot]
        if obj is None:
            obj = GlobalObject(kind=kind, et=0, phi=0, eta=0, source=(None, None))
        listed.append(obj)
    return listed, count


def global_slot(obj):
    word = 0
    for name, lsb, width in GLOBAL_SLOTS[obj.kind]:
        value = int(getattr(obj, name))
        if not 0 <= value < 1 << width:
            raise ValueError(f"{obj.kind} {name} = {value} does not fit {width} bits")
        word |= value << lsb
    return word


def decode_global_slot(kind, word):
    fields = {name: field_of(word, lsb, width) for name, lsb, width in GLOBAL_SLOTS[kind]}
    return GlobalObject(kind=kind, et=fields["et"], phi=fields["phi"], eta=fields["eta"], sat=bool(fields["sat"]),
                        iso=bool(fields.get("iso", 0)), hoe=bool(fields.get("hoe", 0)),
                        subjets=fields.get("subjets", 0), source=(None, None))


# Ring sums
def input_sums(beats):
    word = beats[IN_SUMS_BEAT]
    return {
        "et": field_of(word, 0, spec.SUM_ET_BITS), "et_sat": field_of(word, 31, 1),
        "ht": field_of(word, 32, spec.SUM_HT_BITS), "ht_sat": field_of(word, 63, 1),
        "ex": spec.signed(field_of(word, 64, spec.SUM_XY_BITS), spec.SUM_XY_BITS), "ex_sat": field_of(word, 95, 1),
        "ey": spec.signed(field_of(word, 96, spec.SUM_XY_BITS), spec.SUM_XY_BITS), "ey_sat": field_of(word, 127, 1),
    }


def ring_sums(used):
    total = {"et": 0, "et_sat": 0, "ht": 0, "ht_sat": 0, "ex": 0, "ex_sat": 0, "ey": 0, "ey_sat": 0}
    for beats in used:
        for name, value in input_sums(beats).items():
            total[name] = total[name] | value if name.endswith("_sat") else total[name] + value
    return total


# Vectoring CORDIC
def cordic(x, y, width, saturated=False):
    """Return (MAG, PHI) of the vector (x, y) for a result of the given width."""
    xi = abs(x) << CORDIC_GUARD
    yi = abs(y) << CORDIC_GUARD
    zi = 0
    for i in range(CORDIC_ITERATIONS):
        if yi >= 0:
            xi, yi, zi = xi + (yi >> i), yi - (xi >> i), zi + ATAN[i]
        else:
            xi, yi, zi = xi - (yi >> i), yi + (xi >> i), zi - ATAN[i]
    full = (1 << width) - 1
    magnitude = full if saturated else min(full, (xi * CORDIC_GAIN + (1 << 23)) >> 24)

    # Unfold from the first quadrant
    if x >= 0 and y >= 0:
        turn = zi
    elif x < 0 and y >= 0:
        turn = (1 << 15) - zi
    elif x < 0:
        turn = (1 << 15) + zi
    else:
        turn = (1 << 16) - zi
    turn %= 1 << CORDIC_Z_BITS
    angle = ((turn + 8) >> 4) % (1 << GL_ANGLE_BITS)
    return magnitude, angle


def float_vector(x, y):
    """Magnitude in GeV and phi in radians, 0 to 2 pi, of a vector in 1/32 GeV."""
    return math.hypot(x, y) * LSB_GEV, math.atan2(y, x) % (2 * math.pi)


def mht_vector(jets, count, threshold):
    """Return HX, HY, the saturation and the jets that enter MHT."""
    members = [jet for jet in jets[:count] if jet.et >= threshold]
    ax = sum(jet.et * spec.COS[jet.phi] for jet in members)
    ay = sum(jet.et * spec.SIN[jet.phi] for jet in members)
    hx = (-ax + (1 << 14)) >> 15
    hy = (-ay + (1 << 14)) >> 15
    return hx, hy, any(jet.sat for jet in members), members


def mht_float(members):
    ax = sum(jet.et * math.cos(2 * math.pi * (jet.phi + 0.5) / spec.RING_PHI) for jet in members)
    ay = sum(jet.et * math.sin(2 * math.pi * (jet.phi + 0.5) / spec.RING_PHI) for jet in members)
    return float_vector(-ax, -ay)


# Dijet mass
def delta_phi(phi_a, phi_b):
    d = abs(phi_a - phi_b)
    return spec.RING_PHI - d if d > spec.RING_PHI // 2 else d


def mass_dm(menu, jet_a, jet_b):
    ch = menu.cosh[jet_a.eta] * menu.cosh[jet_b.eta] - menu.sinh[jet_a.eta] * menu.sinh[jet_b.eta]
    diff = ch - (COSD[delta_phi(jet_a.phi, jet_b.phi)] << 10)
    return min(DM_MAX, max(0, (diff + (1 << 11)) >> 12))


def mass2_float(menu, jet_a, jet_b):
    """Dijet mass squared in GeV squared from the real values of COSH, SINH and COSD."""
    cosh = menu.cosh[jet_a.eta] * menu.cosh[jet_b.eta] / COSH_ONE ** 2
    sinh = menu.sinh[jet_a.eta] * menu.sinh[jet_b.eta] / COSH_ONE ** 2
    cosine = COSD[delta_phi(jet_a.phi, jet_b.phi)] / 2 ** 14

    # Clip at zero, where rounded tables give cosh^2 - sinh^2 just under 1 for a row with itself
    return 2 * (jet_a.et * LSB_GEV) * (jet_b.et * LSB_GEV) * max(0.0, cosh - sinh - cosine)


def mass_passes(condition, menu, jets, count):
    leading = jets[:min(MASS_JETS, count)]
    for a in range(len(leading)):
        for b in range(a + 1, len(leading)):
            jet_a, jet_b = leading[a], leading[b]
            if jet_a.et < condition.thr or jet_b.et < condition.thr:
                continue
            if abs(jet_a.eta - jet_b.eta) < condition.min_deta:
                continue
            if jet_a.et * jet_b.et * mass_dm(menu, jet_a, jet_b) >= condition.mass << MASS_SHIFT:
                return True
    return False


# Conditions
OBJECT_TYPES = {COND_JET: "jet", COND_EG: "eg", COND_TAU: "tau", COND_LRJ: "lrj"}


def object_passes(condition, obj):
    if obj.et < condition.thr or not condition.eta_low <= obj.eta <= condition.eta_high:
        return False
    if condition.iso and obj.kind in ("eg", "tau") and not obj.iso:
        return False
    if condition.hoe and obj.kind == "eg" and not obj.hoe:
        return False
    return True


def condition_passes(condition, menu, result):
    if not condition.enable:
        return False
    kind = condition.kind
    if kind in OBJECT_TYPES:
        name = OBJECT_TYPES[kind]
        passing = sum(1 for obj in result.lists[name] if object_passes(condition, obj))
        return passing >= condition.count + 1
    if kind == COND_ET:
        return result.sum_et >= condition.thr or result.sum_et_sat
    if kind == COND_HT:
        return result.sum_ht >= condition.thr or result.sum_ht_sat
    if kind == COND_MET:
        return result.met_mag >= condition.thr or result.met_sat
    if kind == COND_MHT:
        return result.mht_mag >= condition.thr or result.mht_sat
    if kind == COND_ANOMALY:
        return result.score >= condition.thr if condition.score else result.flag
    if kind == COND_MASS:
        return mass_passes(condition, menu, result.lists["jet"], result.counts["jet"])
    raise ValueError(f"condition type {kind} is not defined")


def prescale_step(counter, prescale, passed):
    """Return (bit after prescale, new counter) of one condition for one sent crossing."""
    if not passed or prescale == 0:
        return False, counter
    if counter + 1 == prescale:
        return True, 0
    return False, counter + 1


# Frame packing
def pack_frame(values, slots):
    """values: the frame fields by name; slots: the global slot words of each kind. Return the ten beats."""
    frame = 0
    for name, lsb, width in FRAME_FIELDS:
        value = int(values.get(name, 0))
        if name in SIGNED_FIELDS:
            value &= (1 << width) - 1
        if not 0 <= value < 1 << width:
            raise ValueError(f"frame field {name} = {value} does not fit {width} bits")
        frame |= value << lsb
    for kind in KINDS:
        words = slots.get(kind, [])
        if len(words) > LIST_SIZE[kind]:
            raise ValueError(f"{len(words)} {kind} slots")
        for index, word in enumerate(words):
            if not 0 <= word < 1 << GLOBAL_SLOT_BITS[kind]:
                raise ValueError(f"{kind} slot {index} does not fit {GLOBAL_SLOT_BITS[kind]} bits")
            frame |= word << (SLOT_LSB[kind] + GLOBAL_SLOT_BITS[kind] * index)
    return [(frame >> (BEAT_BITS * beat)) & BEAT_MASK for beat in range(BEATS)]


def unpack_frame(beats):
    """Return the frame fields by name and the slot words of each kind from ten beats."""
    if len(beats) != BEATS:
        raise ValueError(f"a global frame has {BEATS} beats")
    frame = 0
    for beat, value in enumerate(beats):
        frame |= (value & BEAT_MASK) << (BEAT_BITS * beat)
    values = {}
    for name, lsb, width in FRAME_FIELDS:
        value = field_of(frame, lsb, width)
        values[name] = spec.signed(value, width) if name in SIGNED_FIELDS else value
    slots = {}
    for kind in KINDS:
        width = GLOBAL_SLOT_BITS[kind]
        slots[kind] = [field_of(frame, SLOT_LSB[kind] + width * index, width) for index in range(LIST_SIZE[kind])]
    return values, slots


def spare_bits(beats):
    """Frame bits that no field holds, which must be zero."""
    frame = 0
    for beat, value in enumerate(beats):
        frame |= value << (BEAT_BITS * beat)
    used = 0
    for _, lsb, width in FRAME_FIELDS:
        used |= ((1 << width) - 1) << lsb
    for kind in KINDS:
        used |= ((1 << (GLOBAL_SLOT_BITS[kind] * LIST_SIZE[kind])) - 1) << SLOT_LSB[kind]
    return frame & ~used & ((1 << FRAME_BITS) - 1)


def frame_values(result):
    return {
        "bcid": result.bcid, "bcid_locked": result.bcid_locked, "first": result.first, "request": result.request,
        "menu_id": result.menu_id, "absent": result.absent, "cut": result.cut,
        "jet_count": result.counts["jet"], "eg_count": result.counts["eg"], "tau_count": result.counts["tau"],
        "lrj_count": result.counts["lrj"], "passed": result.passed, "accepted": result.accepted,
        "sum_et": result.sum_et, "sum_et_sat": result.sum_et_sat, "sum_ht": result.sum_ht,
        "sum_ht_sat": result.sum_ht_sat, "sum_ex": result.sum_ex, "sum_ex_sat": result.sum_ex_sat,
        "sum_ey": result.sum_ey, "sum_ey_sat": result.sum_ey_sat, "met_mag": result.met_mag,
        "met_angle": result.met_angle, "met_sat": result.met_sat, "mht_mag": result.mht_mag,
        "mht_angle": result.mht_angle, "mht_sat": result.mht_sat, "score": result.score, "flag": result.flag,
    }


# One crossing without prescales
def compute(frames, bcid, bcid_locked, menu, first=False):
    """Return the GlobalResult of one sent crossing before prescales (accepted and request left at zero)."""
    used, absent, cut = take_inputs(frames, bcid, menu.inst_menu_id)
    result = GlobalResult(beats=[], request=False, passed=0, accepted=0, absent=absent, cut=cut, met=0.0,
                          met_phi=0.0, mht=0.0, mht_phi=0.0, bcid=bcid & ((1 << IN_BCID_BITS) - 1),
                          bcid_locked=bool(bcid_locked), first=bool(first), menu_id=menu.menu_id, used=used)

    # Merge the lists
    for kind in KINDS:
        result.lists[kind], result.counts[kind] = rank_merge(kind, used)

    # Add the ring sums
    sums = ring_sums(used)
    result.sum_et, result.sum_et_sat = sums["et"], bool(sums["et_sat"])
    result.sum_ht, result.sum_ht_sat = sums["ht"], bool(sums["ht_sat"])
    result.sum_ex, result.sum_ex_sat = sums["ex"], bool(sums["ex_sat"])
    result.sum_ey, result.sum_ey_sat = sums["ey"], bool(sums["ey_sat"])

    # Missing ET
    result.met_sat = result.sum_ex_sat or result.sum_ey_sat
    result.met_mag, result.met_angle = cordic(-result.sum_ex, -result.sum_ey, GL_MET_BITS, result.met_sat)
    result.met, result.met_phi = float_vector(-result.sum_ex, -result.sum_ey)

    # Missing HT
    hx, hy, result.mht_sat, result.mht_jets = mht_vector(result.lists["jet"], result.counts["jet"],
                                                         menu.mht_jet_thr)
    result.mht_x, result.mht_y = hx, hy
    result.mht_mag, result.mht_angle = cordic(hx, hy, GL_MHT_BITS, result.mht_sat)
    result.mht, result.mht_phi = mht_float(result.mht_jets)

    # Anomaly summary
    result.score = max(field_of(beats[IN_SCORE_BEAT], IN_SCORE_LSB, spec.ANOMALY_SCORE_BITS) for beats in used)
    result.flag = any(field_of(beats[0], IN_ANOMALY_FLAG_BIT, 1) for beats in used)

    # Float dijet masses of the leading jets
    leading = result.lists["jet"][:min(MASS_JETS, result.counts["jet"])]
    result.pair_mass2 = [(a, b, mass2_float(menu, leading[a], leading[b]))
                         for a in range(len(leading)) for b in range(a + 1, len(leading))]

    # Conditions before prescale
    for index, condition in enumerate(menu.conds):
        if condition_passes(condition, menu, result):
            result.passed |= 1 << index
    return result


def finish(result):
    """Set the request and pack the frame once the prescales are applied."""
    result.request = result.accepted != 0
    slots = {kind: [global_slot(obj) for obj in result.lists[kind]] for kind in KINDS}
    result.beats = pack_frame(frame_values(result), slots)
    return result


# Crossing scheduling
def skip_rule(expected, last_sent):
    """True when a crossing whose first input beat is expected in cycle `expected` is skipped, given the cycle
    expected of the last crossing sent (None when none was sent since reset)."""
    return last_sent is not None and expected < last_sent + BEATS


class GlobalStage:
    """Active menu, prescale counters and frame counters of the global stage, one sent crossing at a time."""

    def __init__(self, menu=None):
        self.menu = (menu or GlobalMenu()).copy()
        self.menu.check()
        self.prescale_counters = [0] * CONDS
        self.first_pending = False
        self.clear_counters()

    def reset(self):
        self.__init__()

    def clear_counters(self):
        self.request_count = 0
        self.input_missed = [0] * INPUTS
        self.cond_passed = [0] * CONDS
        self.cond_accepted = [0] * CONDS

    def switch(self, menu):
        menu.check()
        self.menu = menu.copy()
        self.prescale_counters = [0] * CONDS
        self.first_pending = True

    def crossing(self, frames, bcid, bcid_locked):
        first = self.first_pending
        self.first_pending = False
        result = compute(frames, bcid, bcid_locked, self.menu, first)

        # Apply the prescales
        for index, condition in enumerate(self.menu.conds):
            bit, self.prescale_counters[index] = prescale_step(self.prescale_counters[index], condition.prescale,
                                                               bool(result.passed >> index & 1))
            if bit:
                result.accepted |= 1 << index
        finish(result)

        # Count as the registers do, saturating at 32 bits
        def bump(value, event):
            return min(spec.COUNTER_MAX, value + int(bool(event)))

        self.request_count = bump(self.request_count, result.request)
        for index in range(INPUTS):
            self.input_missed[index] = bump(self.input_missed[index], (result.absent | result.cut) >> index & 1)
        for index in range(CONDS):
            self.cond_passed[index] = bump(self.cond_passed[index], result.passed >> index & 1)
            self.cond_accepted[index] = bump(self.cond_accepted[index], result.accepted >> index & 1)
        return result

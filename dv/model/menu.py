# Trigger menu and its registers

import copy

from . import spec

REG_MENU_ID = 0x0800
REG_JET_CFG = 0x0804
REG_JET_SEED_THR = 0x0808
REG_JET_THR = 0x080C
REG_PU_THR = 0x0810
REG_EG_SEED_THR = 0x0814
REG_EG_THR = 0x0818
REG_EG_CUTS = 0x081C
REG_OLR_CFG = 0x0820
REG_OLR_CUT = 0x0824
REG_OLR_EG_MIN_ET = 0x0828
REG_OBJ_COUNTS = 0x082C
REG_SUM_TOWER_THR = 0x0830
REG_HT_THR = 0x0834
REG_DPHI_BASE = 0x0840
REG_TAU_CFG = 0x0880
REG_TAU_SEED_THR = 0x0884
REG_TAU_THR = 0x0888
REG_TAU_ISO = 0x088C
REG_LRJ_SUBJET_THR = 0x0890
REG_LRJ_SEED_THR = 0x0894
REG_LRJ_THR = 0x0898
REG_LRJ_CUT = 0x089C
REG_LRJ_DETA_BASE = 0x08A0
LRJ_DETA_WORDS = spec.LRJ_DETA_ENTRIES // 4
REG_OOT_CFG = 0x08C0
REG_OOT_THR = 0x08C4
REG_LRJ_MERGE = 0x08C8
REG_CAL_BASE = 0x0900
REG_HOT_MASK_BASE = 0x0A00
REG_ANOMALY_CFG = spec.REG_ANOMALY_CFG
REG_ANOMALY_THR = spec.REG_ANOMALY_THR
REG_ANOMALY_OFFSET = spec.REG_ANOMALY_OFFSET
REG_ANOMALY_BIAS_BASE = spec.REG_ANOMALY_BIAS_BASE
REG_ANOMALY_OUT_BASE = spec.REG_ANOMALY_OUT_BASE
SHADOW_FIRST = 0x0800
SHADOW_LAST = 0x0AFF

# Plain threshold registers: field name and width
THRESHOLDS = {
    REG_JET_SEED_THR: ("jet_seed_thr", 14),
    REG_JET_THR: ("jet_thr", 21),
    REG_PU_THR: ("pu_thr", 14),
    REG_EG_SEED_THR: ("eg_seed_thr", 13),
    REG_EG_THR: ("eg_thr", 14),
    REG_OLR_CUT: ("olr_cut", 9),
    REG_OLR_EG_MIN_ET: ("olr_eg_min_et", 14),
    REG_SUM_TOWER_THR: ("sum_tower_thr", 14),
    REG_HT_THR: ("ht_thr", 21),
    REG_TAU_SEED_THR: ("tau_seed_thr", 14),
    REG_TAU_THR: ("tau_thr", spec.TAU_ET_BITS),
    REG_LRJ_SUBJET_THR: ("lrj_subjet_thr", spec.WSUM_BITS),
    REG_LRJ_SEED_THR: ("lrj_seed_thr", spec.WSUM_BITS),
    REG_LRJ_THR: ("lrj_thr", spec.WSUM_BITS),
    REG_LRJ_CUT: ("lrj_cut", spec.DR2_BITS),
}

OLR_BITS = {"olr_enable": 0, "olr_jet_priority": 1, "olr_qual_et": 2, "olr_qual_iso": 3,
            "olr_qual_hoe": 4, "olr_bank": 8}

SCALARS = ("menu_id", "jet_size", "pu_enable", "jet_seed_thr", "jet_thr", "pu_thr",
           "eg_seed_thr", "eg_thr", "eg_hoe_cut", "eg_iso_cut", "olr_enable",
           "olr_jet_priority", "olr_qual_et", "olr_qual_iso", "olr_qual_hoe",
           "olr_eg_min_et", "olr_cut", "olr_bank", "jet_count", "eg_count",
           "sum_tower_thr", "ht_thr", "tau_seed_thr", "tau_thr", "tau_cone", "tau_pu_enable",
           "tau_iso_only", "tau_iso_cut", "tau_iso_shift", "tau_count", "lrj_subjet_thr",
           "lrj_seed_thr", "lrj_thr", "lrj_cut", "lrj_count", "oot_mode", "oot_thr", "lrj_merge",
           "anomaly_enable", "anomaly_bank", "anomaly_shift1", "anomaly_shift2", "anomaly_thr",
           "anomaly_offset")

# Anomaly fields, reset 0: signed fields hold their value, the registers two's complement
ANOMALY_FIELDS = ("anomaly_enable", "anomaly_bank", "anomaly_shift1", "anomaly_shift2", "anomaly_thr",
                  "anomaly_offset", "anomaly_bias", "anomaly_out_weight")


class Menu:
    def __init__(self, **fields):
        self.menu_id = 0
        self.jet_size = 0
        self.pu_enable = 0
        self.jet_seed_thr = 0
        self.jet_thr = 0
        self.pu_thr = 0
        self.eg_seed_thr = 0
        self.eg_thr = 0
        self.eg_hoe_cut = 0
        self.eg_iso_cut = 0
        self.olr_enable = 0
        self.olr_jet_priority = 0
        self.olr_qual_et = 0
        self.olr_qual_iso = 0
        self.olr_qual_hoe = 0
        self.olr_eg_min_et = 0
        self.olr_cut = 0
        self.olr_bank = 0
        self.dphi2 = [0] * spec.CORE_COLS
        self.jet_count = spec.OUT_JETS
        self.eg_count = spec.OUT_EGS
        self.sum_tower_thr = 0
        self.ht_thr = 0
        self.tau_seed_thr = 0
        self.tau_thr = 0
        self.tau_cone = spec.TAU_CONE_MIN
        self.tau_pu_enable = 0
        self.tau_iso_only = 0
        self.tau_iso_cut = 0
        self.tau_iso_shift = 0
        self.tau_count = spec.OUT_TAUS
        self.lrj_subjet_thr = 0
        self.lrj_seed_thr = 0
        self.lrj_thr = 0
        self.lrj_cut = 0
        self.lrj_deta2 = [0] * spec.LRJ_DETA_ENTRIES
        self.lrj_count = spec.OUT_LRJETS
        self.oot_mode = spec.OOT_OFF
        self.oot_thr = 0
        self.lrj_merge = 0
        self.anomaly_enable = 0
        self.anomaly_bank = 0
        self.anomaly_shift1 = 0
        self.anomaly_shift2 = 0
        self.anomaly_thr = 0
        self.anomaly_offset = 0
        self.anomaly_bias = [0] * spec.ANOMALY_HIDDEN
        self.anomaly_out_weight = [0] * spec.ANOMALY_HIDDEN
        self.em_gain = [spec.GAIN_ONE] * spec.NUM_ROWS
        self.em_offset = [0] * spec.NUM_ROWS
        self.had_gain = [spec.GAIN_ONE] * spec.NUM_ROWS
        self.had_offset = [0] * spec.NUM_ROWS
        self.hot_mask = [0] * spec.NUM_COLS
        for name, value in fields.items():
            if not hasattr(self, name):
                raise KeyError(f"unknown menu field {name}")
            setattr(self, name, copy.deepcopy(value))
        self.check()

    @property
    def window(self):
        return spec.window_size(self.jet_size)

    @property
    def tau_cone_size(self):
        return spec.window_size(self.tau_cone)

    def copy(self):
        return copy.deepcopy(self)

    def to_dict(self):
        return {name: copy.deepcopy(value) for name, value in vars(self).items()}

    def __eq__(self, other):
        return isinstance(other, Menu) and vars(self) == vars(other)

    def check(self):
        limits = {name: width for name, width in THRESHOLDS.values()}
        limits.update(menu_id=16, jet_size=2, pu_enable=1, eg_hoe_cut=8, eg_iso_cut=8, tau_cone=2,
                      tau_pu_enable=1, tau_iso_only=1, tau_iso_cut=8, tau_iso_shift=3,
                      oot_thr=spec.OOT_THR_BITS, lrj_merge=1, anomaly_enable=1, anomaly_bank=1,
                      anomaly_shift1=spec.ANOMALY_SHIFT_BITS, anomaly_shift2=spec.ANOMALY_SHIFT_BITS,
                      anomaly_thr=spec.ANOMALY_SCORE_BITS)
        limits.update({name: 1 for name in OLR_BITS})
        for name, width in limits.items():
            value = getattr(self, name)
            if not 0 <= value < (1 << width):
                raise ValueError(f"menu field {name} = {value} out of range")
        if not 0 <= self.jet_count <= spec.OUT_JETS or not 0 <= self.eg_count <= spec.OUT_EGS \
                or not 0 <= self.tau_count <= spec.OUT_TAUS or not 0 <= self.lrj_count <= spec.OUT_LRJETS:
            raise ValueError("object counts out of range")
        if self.tau_cone < spec.TAU_CONE_MIN:
            raise ValueError(f"menu field tau_cone = {self.tau_cone} out of range")
        if not 0 <= self.oot_mode <= spec.OOT_MODE_MAX:
            raise ValueError(f"menu field oot_mode = {self.oot_mode} out of range")
        for row in range(spec.NUM_ROWS):
            for gain, offset in ((self.em_gain[row], self.em_offset[row]),
                                 (self.had_gain[row], self.had_offset[row])):
                if not 0 <= gain < 2048 or not -8192 <= offset < 8192:
                    raise ValueError(f"calibration of row {row} out of range")
        if any(not 0 <= value < 256 for value in self.dphi2):
            raise ValueError("delta-phi table out of range")
        if len(self.lrj_deta2) != spec.LRJ_DETA_ENTRIES or any(not 0 <= value < 256 for value in self.lrj_deta2):
            raise ValueError("large-radius delta-eta table out of range")
        if any(not 0 <= mask < (1 << 32) for mask in self.hot_mask):
            raise ValueError("hot mask out of range")
        if not in_signed(self.anomaly_offset, spec.ANOMALY_OFFSET_BITS):
            raise ValueError(f"menu field anomaly_offset = {self.anomaly_offset} out of range")
        if len(self.anomaly_bias) != spec.ANOMALY_HIDDEN or \
                any(not in_signed(value, spec.ANOMALY_BIAS_BITS) for value in self.anomaly_bias):
            raise ValueError("anomaly biases out of range")
        if len(self.anomaly_out_weight) != spec.ANOMALY_HIDDEN or \
                any(not in_signed(value, spec.ANOMALY_WEIGHT_BITS) for value in self.anomaly_out_weight):
            raise ValueError("anomaly output weights out of range")

    # Register image
    def registers(self):
        regs = {
            REG_MENU_ID: self.menu_id,
            REG_JET_CFG: self.jet_size | (self.pu_enable << 8),
            REG_EG_CUTS: self.eg_hoe_cut | (self.eg_iso_cut << 8),
            REG_OLR_CFG: sum(getattr(self, name) << bit for name, bit in OLR_BITS.items()),
            REG_OBJ_COUNTS: (self.jet_count | (self.eg_count << 4) | (self.tau_count << 8)
                             | (self.lrj_count << 12)),
            REG_TAU_CFG: self.tau_cone | (self.tau_pu_enable << 8) | (self.tau_iso_only << 9),
            REG_TAU_ISO: self.tau_iso_cut | (self.tau_iso_shift << 8),
            REG_OOT_CFG: self.oot_mode,
            REG_OOT_THR: self.oot_thr,
            REG_LRJ_MERGE: self.lrj_merge,
            REG_ANOMALY_CFG: ((self.anomaly_enable << spec.ANOMALY_CFG_ENABLE_BIT)
                              | (self.anomaly_bank << spec.ANOMALY_CFG_BANK_BIT)
                              | (self.anomaly_shift1 << spec.ANOMALY_CFG_SHIFT1_LSB)
                              | (self.anomaly_shift2 << spec.ANOMALY_CFG_SHIFT2_LSB)),
            REG_ANOMALY_THR: self.anomaly_thr,
            REG_ANOMALY_OFFSET: self.anomaly_offset & ((1 << spec.ANOMALY_OFFSET_BITS) - 1),
        }
        for unit in range(spec.ANOMALY_HIDDEN):
            regs[REG_ANOMALY_BIAS_BASE + 4 * unit] = self.anomaly_bias[unit] & ((1 << spec.ANOMALY_BIAS_BITS) - 1)
        for word in range(spec.ANOMALY_OUT_WORDS):
            regs[REG_ANOMALY_OUT_BASE + 4 * word] = sum((self.anomaly_out_weight[4 * word + k] & 0xFF) << (8 * k)
                                                        for k in range(4))
        for addr, (name, _) in THRESHOLDS.items():
            regs[addr] = getattr(self, name)
        for word in range(4):
            regs[REG_DPHI_BASE + 4 * word] = sum(self.dphi2[4 * word + j] << (8 * j) for j in range(4))
        for word in range(LRJ_DETA_WORDS):
            regs[REG_LRJ_DETA_BASE + 4 * word] = sum(self.lrj_deta2[4 * word + j] << (8 * j) for j in range(4))
        for row in range(spec.NUM_ROWS):
            regs[REG_CAL_BASE + 8 * row] = cal_word(self.em_gain[row], self.em_offset[row])
            regs[REG_CAL_BASE + 8 * row + 4] = cal_word(self.had_gain[row], self.had_offset[row])
        for col in range(spec.NUM_COLS):
            regs[REG_HOT_MASK_BASE + 4 * col] = self.hot_mask[col]
        return regs

    def writes_from(self, other):
        mine = self.registers()
        theirs = other.registers()
        return [(addr, mine[addr]) for addr in sorted(mine) if mine[addr] != theirs[addr]]

    # Register access, returns False when the write is refused
    def write(self, addr, data):
        if addr == REG_MENU_ID:
            self.menu_id = data & 0xFFFF
        elif addr == REG_JET_CFG:
            self.jet_size = data & 3
            self.pu_enable = (data >> 8) & 1
        elif addr in THRESHOLDS:
            name, width = THRESHOLDS[addr]
            setattr(self, name, data & ((1 << width) - 1))
        elif addr == REG_EG_CUTS:
            self.eg_hoe_cut = data & 0xFF
            self.eg_iso_cut = (data >> 8) & 0xFF
        elif addr == REG_OLR_CFG:
            for name, bit in OLR_BITS.items():
                setattr(self, name, (data >> bit) & 1)
        elif addr == REG_OBJ_COUNTS:
            jets = data & 0xF
            egs = (data >> 4) & 0xF
            taus = (data >> 8) & 0xF
            lrjets = (data >> 12) & 0xF
            if jets > spec.OUT_JETS or egs > spec.OUT_EGS or taus > spec.OUT_TAUS or lrjets > spec.OUT_LRJETS:
                return False
            self.jet_count = jets
            self.eg_count = egs
            self.tau_count = taus
            self.lrj_count = lrjets
        elif addr == REG_TAU_CFG:
            if data & 3 < spec.TAU_CONE_MIN:
                return False
            self.tau_cone = data & 3
            self.tau_pu_enable = (data >> 8) & 1
            self.tau_iso_only = (data >> 9) & 1
        elif addr == REG_TAU_ISO:
            self.tau_iso_cut = data & 0xFF
            self.tau_iso_shift = (data >> 8) & 7
        elif addr == REG_OOT_CFG:
            if data & 3 > spec.OOT_MODE_MAX:
                return False
            self.oot_mode = data & 3
        elif addr == REG_OOT_THR:
            self.oot_thr = data & ((1 << spec.OOT_THR_BITS) - 1)
        elif addr == REG_LRJ_MERGE:
            self.lrj_merge = data & 1
        elif addr == REG_ANOMALY_CFG:
            self.anomaly_enable = (data >> spec.ANOMALY_CFG_ENABLE_BIT) & 1
            self.anomaly_bank = (data >> spec.ANOMALY_CFG_BANK_BIT) & 1
            self.anomaly_shift1 = (data >> spec.ANOMALY_CFG_SHIFT1_LSB) & 0xF
            self.anomaly_shift2 = (data >> spec.ANOMALY_CFG_SHIFT2_LSB) & 0xF
        elif addr == REG_ANOMALY_THR:
            self.anomaly_thr = data & spec.ANOMALY_SCORE_MAX
        elif addr == REG_ANOMALY_OFFSET:
            self.anomaly_offset = spec.signed(data, spec.ANOMALY_OFFSET_BITS)
        elif REG_ANOMALY_BIAS_BASE <= addr < REG_ANOMALY_BIAS_BASE + 4 * spec.ANOMALY_HIDDEN:
            self.anomaly_bias[(addr - REG_ANOMALY_BIAS_BASE) // 4] = spec.signed(data, spec.ANOMALY_BIAS_BITS)
        elif REG_ANOMALY_OUT_BASE <= addr < REG_ANOMALY_OUT_BASE + 4 * spec.ANOMALY_OUT_WORDS:
            word = (addr - REG_ANOMALY_OUT_BASE) // 4
            for k in range(4):
                self.anomaly_out_weight[4 * word + k] = spec.signed(data >> (8 * k), spec.ANOMALY_WEIGHT_BITS)
        elif REG_DPHI_BASE <= addr < REG_DPHI_BASE + 16:
            word = (addr - REG_DPHI_BASE) // 4
            for j in range(4):
                self.dphi2[4 * word + j] = (data >> (8 * j)) & 0xFF
        elif REG_LRJ_DETA_BASE <= addr < REG_LRJ_DETA_BASE + 4 * LRJ_DETA_WORDS:
            word = (addr - REG_LRJ_DETA_BASE) // 4
            for j in range(4):
                self.lrj_deta2[4 * word + j] = (data >> (8 * j)) & 0xFF
        elif REG_CAL_BASE <= addr < REG_CAL_BASE + 8 * spec.NUM_ROWS:
            row = (addr - REG_CAL_BASE) // 8
            gain = data & 0x7FF
            offset = (data >> 16) & 0x3FFF
            offset = offset - (1 << 14) if offset & (1 << 13) else offset
            if addr & 4:
                self.had_gain[row], self.had_offset[row] = gain, offset
            else:
                self.em_gain[row], self.em_offset[row] = gain, offset
        elif REG_HOT_MASK_BASE <= addr < REG_HOT_MASK_BASE + 4 * spec.NUM_COLS:
            self.hot_mask[(addr - REG_HOT_MASK_BASE) // 4] = data & 0xFFFFFFFF
        else:
            raise KeyError(f"no menu register at {addr:#06x}")
        return True

    def read(self, addr):
        return self.registers()[addr]

    # Check word of the neighbour words, over the fields that the boundary rule reads
    def check_word(self):
        bits = spec.field_bits(self.lrj_merge, 1) + spec.field_bits(self.lrj_cut, spec.DR2_BITS)
        for value in self.lrj_deta2:
            bits += spec.field_bits(value, 8)
        for value in self.dphi2[:spec.LRM_CHECK_DPHI_ENTRIES]:
            bits += spec.field_bits(value, 8)
        if len(bits) != spec.LRM_CHECK_BITS:
            raise AssertionError(f"check word over {len(bits)} bits")
        return spec.crc16_bits(bits)


def is_menu_register(addr):
    return addr in Menu().registers()


def in_signed(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def cal_word(gain, offset):
    return (gain & 0x7FF) | ((offset & 0x3FFF) << 16)


def menu_from_dict(fields, base=None):
    menu = (base or Menu()).copy()
    for name, value in fields.items():
        if not hasattr(menu, name):
            raise KeyError(f"unknown menu field {name}")
        if isinstance(value, list) and not isinstance(getattr(menu, name), list):
            raise ValueError(f"menu field {name} is a scalar")
        setattr(menu, name, copy.deepcopy(value))
    menu.check()
    return menu


MENU_RESET = Menu()

# Shared constants and tables

import math

# Region geometry
NUM_LINKS = 24
NUM_COLS = 24
NUM_ROWS = 32
HALO_COLS = 4
CORE_COLS = 16
CORE_FIRST = HALO_COLS
NUM_INSTANCES = 6
RING_PHI = NUM_INSTANCES * CORE_COLS

# Crossing timing
XING_CYCLES = 10
ORBIT_LENGTH_RESET = 3564
ORBIT_LENGTH_MIN = 16
ORBIT_LENGTH_MAX = 4095
LINK_LAG_MAX = 6
SLOTS = 8
ALIGN_DELAY_MIN = 11
ALIGN_DELAY_MAX = 63
ALIGN_DELAY_RESET = 40
FRAME_OFFSET = 69
LATENCY = 72
FRAME_BEATS = 10
BEAT_MONITOR = 9
BEAT_FLAGGED_LSB = 0
BEAT_REJECTED_LSB = 16
BEAT_REJECTED_ET_LSB = 32
BEAT_LOW_ABSENT_BIT = 96
BEAT_HIGH_ABSENT_BIT = 97
BEAT_ANOMALY_FLAG_COPY_BIT = 58
BEAT_ANOMALY_MISSING_BIT = 59
BEAT_ANOMALY_SCORE_LSB = 64
BEAT_ANOMALY_FLAG_BIT = 80
BEAT_ANOMALY_SAT_BIT = 81

# Link format
PAYLOAD_WORDS = 8
FRAME_WORDS = PAYLOAD_WORDS + 2
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF
HDR_LINK_ID_LSB = 16
HDR_SOURCE_ERROR_BIT = 24
HDR_TIMING_LSB = 32

LINK_ERR_KINDS = ("CRC", "BCID", "LINK_ID", "SOURCE", "FRAMING", "MISSING", "OVERFLOW")

# Calibrated towers
RAW_SATURATED = 255
RAW_COUNTS_PER_GEV = 2
CAL_FULL_SCALE = 8191
CAL_EXACT_FRAC = 5
GAIN_ONE = 512
WSUM_BITS = 21
EG_ET_BITS = 14
TAU_ET_BITS = 18
SUM_ET_BITS = 23
SUM_HT_BITS = 30
SUM_XY_BITS = 24

# Object lists
JET_SORT_K = 16
EG_SORT_K = 8
OUT_JETS = 12
OUT_EGS = 8
TAU_SORT_K = 4
OUT_TAUS = 4
TAU_CONE_MIN = 1

# Large-radius jets
OUT_LRJETS = 4
LRJ_SUM_BITS = 25
LRJ_ET_BITS = 17
LRJ_ET_MAX = (1 << LRJ_ET_BITS) - 1
LRJ_ET_SHIFT = 2
LRJ_SUBJETS_BITS = 4
LRJ_DETA_ENTRIES = NUM_ROWS
DR2_BITS = 9

# Jet merging across instances
LRM_REACH = 8
HALF_COLS = CORE_COLS // 2
LRM_SUM_BITS = 26
LRM_SUBJETS_MAX = 15
SIDE_LOW = 0
SIDE_HIGH = 1
PIECE_NONE = 0
PIECE_SEED = 1
PIECE_SUBJET = 2

# Neighbour words
NB_W = 416
NB_SLOTS = 12
NB_SLOT_BITS = 32
NB_SLOT_LSB = 32
NB_VALID_BIT = 0
NB_KIND_BIT = 1
NB_KIND_JET = 0
NB_KIND_PIECE = 1
NB_BCID_LSB = 2
NB_BCID_BITS = 12
NB_CHECK_LSB = 14
NB_CHECK_BITS = 16
PIECE_KIND_BITS = 2
PIECE_SUM_LSB = 2
PIECE_SUBJETS_LSB = 27
PIECE_SAT_BIT = 31
# Cycles of the jet word and the piece word before the frame
NB_JET_LEAD = 10
NB_PIECE_LEAD = 4
LRM_CHECK_POLY = 0x1021
LRM_CHECK_INIT = 0xFFFF
LRM_CHECK_BITS = 338
LRM_CHECK_DPHI_ENTRIES = LRM_REACH + 1
LRM_CHECK_RESET = 0xD8A6

# Out-of-time rejection
OOT_OFF = 0
OOT_BELOW = 1
OOT_ALL = 2
OOT_MODE_MAX = OOT_ALL
OOT_THR_BITS = 14
OOT_COUNT_BITS = 10
OOT_ET_BITS = 23

# Anomaly score
ANOMALY_REGION_SIDE = 4
ANOMALY_REGION_ROWS = NUM_ROWS // ANOMALY_REGION_SIDE
ANOMALY_REGIONS_PER_ROW = CORE_COLS // ANOMALY_REGION_SIDE
ANOMALY_REGIONS = ANOMALY_REGION_ROWS * ANOMALY_REGIONS_PER_ROW
ANOMALY_REGION_SHIFT = 4
ANOMALY_REGION_MAX = 1023
ANOMALY_HIDDEN = 16
ANOMALY_WEIGHT_BITS = 8
ANOMALY_BIAS_BITS = 20
ANOMALY_OFFSET_BITS = 20
ANOMALY_SHIFT_BITS = 4
ANOMALY_HIDDEN_MAX = 255
ANOMALY_LAYER1_BITS = 24
ANOMALY_LAYER2_BITS = 21
ANOMALY_SCORE_BITS = 16
ANOMALY_SCORE_MAX = (1 << ANOMALY_SCORE_BITS) - 1

# Anomaly registers
REG_ANOMALY_COUNT = 0x0064
REG_ANOMALY_CFG = 0x08CC
REG_ANOMALY_THR = 0x08D0
REG_ANOMALY_OFFSET = 0x08D4
REG_ANOMALY_BIAS_BASE = 0x0A60
REG_ANOMALY_OUT_BASE = 0x0AA0
ANOMALY_OUT_WORDS = ANOMALY_HIDDEN // 4
ANOMALY_CFG_ENABLE_BIT = 0
ANOMALY_CFG_BANK_BIT = 4
ANOMALY_CFG_SHIFT1_LSB = 8
ANOMALY_CFG_SHIFT2_LSB = 12

# Weight RAM: two banks of one row per region row, 16 words of four weights each
ANOMALY_BANKS = 2
ANOMALY_ROW_WORDS = 16
ANOMALY_WORD_WEIGHTS = 4
ANOMALY_REGION_WORDS = ANOMALY_HIDDEN // ANOMALY_WORD_WEIGHTS
ANOMALY_W_BASE = 0x3000
ANOMALY_W_BANK_STRIDE = 0x200
ANOMALY_W_ROW_STRIDE = 0x40
ANOMALY_W_END = ANOMALY_W_BASE + ANOMALY_BANKS * ANOMALY_W_BANK_STRIDE


def anomaly_w_address(bank, row, word):
    return ANOMALY_W_BASE + ANOMALY_W_BANK_STRIDE * bank + ANOMALY_W_ROW_STRIDE * row + 4 * word


def anomaly_w_byte(row, word, byte):
    """Hidden unit and region of a byte of a weight word in a region row."""
    unit = ANOMALY_WORD_WEIGHTS * (word % ANOMALY_REGION_WORDS) + byte
    region = ANOMALY_REGIONS_PER_ROW * row + word // ANOMALY_REGION_WORDS
    return unit, region


# Readout
LATBUF_XINGS = 128
L1_LATENCY_MIN = 20
L1_LATENCY_MAX = 120
L1_LATENCY_RESET = 100
DERAND_EVENTS = 8
BUSY_THRESHOLD_RESET = 2
EVENT_WORDS = 21
COUNTER_MAX = (1 << 32) - 1
LINK_COUNTER_MAX = (1 << 16) - 1

IDENT_VALUE = 0x45525931
VERSION_VALUE = 0x00020400


def signed(value, bits):
    """Two's complement field of the given width as a Python integer."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def window_size(size_code):
    return 2 * size_code + 3


def recip(count):
    return ((1 << 21) + count) // (2 * count)


RECIP = [0] + [recip(k) for k in range(1, 17)]


def round_half_away(x):
    return int(math.floor(abs(x) + 0.5)) * (1 if x >= 0 else -1)


COS = [round_half_away(32768 * math.cos(2 * math.pi * (k + 0.5) / RING_PHI)) for k in range(RING_PHI)]
SIN = [round_half_away(32768 * math.sin(2 * math.pi * (k + 0.5) / RING_PHI)) for k in range(RING_PHI)]


def crc16(words):
    crc = CRC_INIT
    for word in words:
        for bit in range(63, -1, -1):
            feedback = ((crc >> 15) & 1) ^ ((word >> bit) & 1)
            crc = (crc << 1) & 0xFFFF
            if feedback:
                crc ^= CRC_POLY
    return crc


# Byte-wise table for the same CRC, used on long cases
_CRC_TABLE = []
for _byte in range(256):
    _crc = _byte << 8
    for _ in range(8):
        _crc = ((_crc << 1) ^ CRC_POLY) if _crc & 0x8000 else (_crc << 1)
        _crc &= 0xFFFF
    _CRC_TABLE.append(_crc)


def crc16_fast(words):
    crc = CRC_INIT
    for word in words:
        for shift in range(56, -1, -8):
            byte = (word >> shift) & 0xFF
            crc = ((crc << 8) & 0xFFFF) ^ _CRC_TABLE[((crc >> 8) ^ byte) & 0xFF]
    return crc


def crc16_bits(bits):
    """CRC of the check word over a sequence of bits, first bit first."""
    crc = LRM_CHECK_INIT
    for bit in bits:
        feedback = ((crc >> 15) & 1) ^ bit
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= LRM_CHECK_POLY
    return crc


def field_bits(value, width):
    return [(value >> bit) & 1 for bit in range(width - 1, -1, -1)]

# Tower preprocessor arithmetic, link frames and settings

import numpy as np

# Package constants
ADC_SAMPLE_W = 10
LANES = 8
BEATS = 8
CHANNELS = LANES * BEATS
ROWS = CHANNELS // 2
SATURATED = (1 << ADC_SAMPLE_W) - 1
ADC_DELAY_MAX = 9
LOOKAHEAD = 3
WINDOW = 2 * LOOKAHEAD + 1
TAPS = 5
COEF_W = 6
PEDESTAL_W = 19
GAIN_W = 12
GAIN_FRAC = 16
ET_MAX = 255
TIMING_LIMIT_W = 12
TIMING_SHIFT = 8
HEADER_DELAY = 12
LINK_WORDS = 10
XING = 10
SPY_XINGS = 16
SPY_WORDS = SPY_XINGS * BEATS
SPY_ERROR_BIT = 80
SPY_IN_ORDER_BIT = 81
ORBIT_LENGTH_RESET = 3564
ORBIT_LENGTH_MIN = 16
COUNTER_MAX = (1 << 32) - 1
WORD_MASK = (1 << 64) - 1

# Register map
REG_IDENT = 0x0000
REG_VERSION = 0x0004
REG_CTRL = 0x0008
REG_STATUS = 0x000C
REG_ORBIT_LENGTH = 0x0014
REG_ADC_DELAY = 0x0018
REG_SPY_BCID = 0x001C
REG_MISSING_FRAMES = 0x0040
REG_BEAT_ERRORS = 0x0044
REG_SAT_PULSES = 0x0048
REG_ERROR_FRAMES = 0x004C
REG_STROBE_ERRORS = 0x0050
REG_BC0_ERRORS = 0x0054
REG_SAT_HIGH = 0x0800
REG_TIMING_LIMIT = 0x0804
REG_TIMING_MIN_ET = 0x0808
REG_LINK_CFG = 0x080C
REG_CHANNEL_BASE = 0x1000
REG_CHANNEL_STRIDE = 0x10
REG_COEF = 0x0
REG_PEDESTAL = 0x4
REG_CHANNEL_CFG = 0x8
REG_RATE_BASE = 0x2000
REG_SPY_BASE = 0x4000
REG_SPY_STRIDE = 0x10
SPY_PARTS = 3

IDENT_VALUE = 0x45525950
VERSION_VALUE = 0x00010000

CTRL_RESYNC = 1 << 0
CTRL_SET_ARM = 1 << 2
CTRL_COUNTER_CLEAR = 1 << 3
CTRL_SPY_ARM = 1 << 4

STATUS_PHASE_LOCKED = 0
STATUS_BCID_LOCKED = 1
STATUS_SET_ARMED = 2
STATUS_SET_IN_FLIGHT = 3
STATUS_CONFIGURED = 4
STATUS_SPY_ARMED = 5
STATUS_SPY_DONE = 6

COUNTERS = {REG_MISSING_FRAMES: "MISSING_FRAMES", REG_BEAT_ERRORS: "BEAT_ERRORS",
            REG_SAT_PULSES: "SAT_PULSES", REG_ERROR_FRAMES: "ERROR_FRAMES",
            REG_STROBE_ERRORS: "STROBE_ERRORS", REG_BC0_ERRORS: "BC0_ERRORS"}

# Standard pulse and settings
STANDARD_SHAPE = (0.0, 0.22, 1.0, 0.72, 0.38, 0.16, 0.05)
STANDARD_SHAPE_FIRST = -2
STANDARD_PEDESTAL = 50
STANDARD_COEF = (0, 7, 31, 22, 12)
STANDARD_NOISE_CUT = 3
STANDARD_SAT_HIGH = 200
STANDARD_TIMING_LIMIT = 64
STANDARD_TIMING_MIN_ET = 4
COUNTS_PER_ET = 5


def standard_peak_gain():
    """Filter output of an in-time pulse of amplitude 1 at its own crossing."""
    return sum(c * STANDARD_SHAPE[k - STANDARD_SHAPE_FIRST] for c, k in zip(STANDARD_COEF, range(-2, 3)))


def standard_factor():
    return 1.0 / (COUNTS_PER_ET * standard_peak_gain())


def standard_gain():
    return int(round(standard_factor() * (1 << GAIN_FRAC)))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Settings:
    """One copy of the settings: per-channel arrays and the block fields."""

    def __init__(self):
        self.coef = np.zeros((CHANNELS, TAPS), dtype=np.int64)
        self.pedestal = np.zeros(CHANNELS, dtype=np.int64)
        self.gain = np.zeros(CHANNELS, dtype=np.int64)
        self.noise_cut = np.zeros(CHANNELS, dtype=np.int64)
        self.mask = np.ones(CHANNELS, dtype=bool)
        self.sat_high = 0
        self.timing_limit = 0
        self.timing_min_et = 0
        self.core_id = 0
        self.halo_id = 0
        self.halo_enable = 0
        self.reset_copy = True
        self.name = "reset"

    def copy(self, name=None):
        other = Settings()
        other.coef = self.coef.copy()
        other.pedestal = self.pedestal.copy()
        other.gain = self.gain.copy()
        other.noise_cut = self.noise_cut.copy()
        other.mask = self.mask.copy()
        for key in ("sat_high", "timing_limit", "timing_min_et", "core_id", "halo_id", "halo_enable",
                    "reset_copy", "name"):
            setattr(other, key, getattr(self, key))
        if name is not None:
            other.name = name
        return other

    # Register words
    def words(self):
        """Every shadow register word, by address."""
        words = {REG_SAT_HIGH: self.sat_high, REG_TIMING_LIMIT: self.timing_limit,
                 REG_TIMING_MIN_ET: self.timing_min_et,
                 REG_LINK_CFG: self.core_id | (self.halo_id << 8) | (self.halo_enable << 16)}
        for channel in range(CHANNELS):
            base = REG_CHANNEL_BASE + REG_CHANNEL_STRIDE * channel
            coef = 0
            for tap in range(TAPS):
                coef |= (int(self.coef[channel, tap]) & 0x3F) << (COEF_W * tap)
            words[base + REG_COEF] = coef
            words[base + REG_PEDESTAL] = int(self.pedestal[channel]) & 0xFFFFFFFF
            words[base + REG_CHANNEL_CFG] = (int(self.gain[channel]) | (int(self.noise_cut[channel]) << 16)
                                             | (int(self.mask[channel]) << 31))
        return words

    def read_word(self, addr):
        return self.words()[addr]

    def write_word(self, addr, data):
        """Apply one served write. Returns False for an address outside the shadow."""
        if addr == REG_SAT_HIGH:
            self.sat_high = data & 0x3FF
        elif addr == REG_TIMING_LIMIT:
            self.timing_limit = data & 0xFFF
        elif addr == REG_TIMING_MIN_ET:
            self.timing_min_et = data & 0xFF
        elif addr == REG_LINK_CFG:
            self.core_id = data & 0x1F
            self.halo_id = (data >> 8) & 0x1F
            self.halo_enable = (data >> 16) & 1
        elif REG_CHANNEL_BASE <= addr < REG_CHANNEL_BASE + REG_CHANNEL_STRIDE * CHANNELS:
            channel, offset = divmod(addr - REG_CHANNEL_BASE, REG_CHANNEL_STRIDE)
            if offset == REG_COEF:
                for tap in range(TAPS):
                    self.coef[channel, tap] = signed(data >> (COEF_W * tap), COEF_W)
            elif offset == REG_PEDESTAL:
                self.pedestal[channel] = signed(data, PEDESTAL_W)
            elif offset == REG_CHANNEL_CFG:
                self.gain[channel] = data & 0xFFF
                self.noise_cut[channel] = (data >> 16) & 0xFF
                self.mask[channel] = bool((data >> 31) & 1)
            else:
                return False
        else:
            return False
        return True

    def is_shadow(self, addr):
        return addr in self.words()


SHADOW_ADDRESSES = frozenset(Settings().words())


def standard_settings(name="standard", **fields):
    """The standard settings of the algorithm specification on every channel, with overrides."""
    settings = Settings()
    settings.coef[:] = STANDARD_COEF
    settings.pedestal[:] = STANDARD_PEDESTAL * sum(STANDARD_COEF)
    settings.gain[:] = standard_gain()
    settings.noise_cut[:] = STANDARD_NOISE_CUT
    settings.mask[:] = False
    settings.sat_high = STANDARD_SAT_HIGH
    settings.timing_limit = STANDARD_TIMING_LIMIT
    settings.timing_min_et = STANDARD_TIMING_MIN_ET
    settings.reset_copy = False
    settings.name = name
    apply_fields(settings, fields)
    return settings


def channel_values(value):
    """One value for every channel, a list of 64, or {channel: value}."""
    result = {}
    if isinstance(value, dict):
        for key, item in value.items():
            result[int(key)] = item
    elif isinstance(value, list) and len(value) == CHANNELS and not isinstance(value[0], list):
        result = dict(enumerate(value))
    else:
        result = {channel: value for channel in range(CHANNELS)}
    return result


def apply_fields(settings, fields):
    block = {"sat_high": (0, 1023), "timing_limit": (0, 4095), "timing_min_et": (0, 255), "core_id": (0, 31),
             "halo_id": (0, 31), "halo_enable": (0, 1)}
    for key, value in fields.items():
        if key in block:
            low, high = block[key]
            if not low <= int(value) <= high:
                raise ValueError(f"{key} {value} outside {low} to {high}")
            setattr(settings, key, int(value))
        elif key == "coef":
            for channel, taps in channel_values(value).items():
                if len(taps) != TAPS or not all(-32 <= tap <= 31 for tap in taps):
                    raise ValueError(f"coefficients {taps} of channel {channel}")
                settings.coef[channel] = taps
        elif key in ("pedestal", "gain", "noise_cut", "mask"):
            limits = {"pedestal": (-(1 << 18), (1 << 18) - 1), "gain": (0, 4095), "noise_cut": (0, 255),
                      "mask": (0, 1)}[key]
            for channel, item in channel_values(value).items():
                if not limits[0] <= int(item) <= limits[1]:
                    raise ValueError(f"{key} {item} of channel {channel}")
                getattr(settings, key)[channel] = int(item)
        else:
            raise ValueError(f"unknown settings field {key}")


# Decisions

class Decisions:
    """The 64 decisions of one crossing."""

    def __init__(self, et, timing, bad, saturated_rule, masked):
        self.et = et
        self.timing = timing
        self.bad = bad
        self.saturated_rule = saturated_rule
        self.masked = masked

    @property
    def good(self):
        return ~self.bad & ~self.masked


def filter_outputs(samples, coef):
    """f(m-1), f(m) and f(m+1) of each channel from the seven samples s(m-3) to s(m+3)."""
    samples = np.asarray(samples, dtype=np.int64)
    return [np.sum(samples[first:first + TAPS] * coef.T, axis=0) for first in range(3)]


def decide(samples, bad, settings):
    """Decisions of crossing m from samples[7][64] (s(m-3) to s(m+3)) and the bad flags of each channel."""
    samples = np.asarray(samples, dtype=np.int64)
    bad = np.asarray(bad, dtype=bool)
    f_before, f_centre, f_after = filter_outputs(samples, settings.coef)

    # Normal path
    peak = (f_centre > f_before) & (f_centre >= f_after)
    amplitude = np.maximum(0, f_centre - settings.pedestal)
    rounded = (amplitude * settings.gain + (1 << (GAIN_FRAC - 1))) >> GAIN_FRAC
    et = np.where(rounded < settings.noise_cut, 0, np.minimum(rounded, ET_MAX))
    et = np.where(peak, et, 0)
    difference = np.abs(f_after - f_before) << TIMING_SHIFT
    timing = peak & (et != 0) & (et >= settings.timing_min_et) & (difference > settings.timing_limit * amplitude)

    # Saturated-pulse rule
    sat = samples == SATURATED
    any_sat = sat.any(axis=0)
    centre, before, before2 = LOOKAHEAD, LOOKAHEAD - 1, LOOKAHEAD - 2
    assigned = ((sat[centre] & ~sat[before] & (samples[before] >= settings.sat_high))
                | (sat[before] & ~sat[before2] & (samples[before2] < settings.sat_high)))
    et = np.where(any_sat, np.where(assigned, ET_MAX, 0), et)
    timing = timing & ~any_sat

    # Mask and bad decisions
    blocked = bad | settings.mask
    et = np.where(blocked, 0, et)
    timing = timing & ~blocked
    return Decisions(et.astype(np.int64), timing.astype(bool), bad.copy(), any_sat & ~blocked,
                     settings.mask & ~bad)


# Link frame

CRC_POLY = 0x1021
CRC_INIT = 0xFFFF


def _crc_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ CRC_POLY) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
        table.append(crc)
    return table


CRC_TABLE = _crc_table()


def crc16(words):
    """CRC of 64-bit words, each from bit 63 down, byte by byte through a table."""
    crc = CRC_INIT
    for word in words:
        for shift in range(56, -8, -8):
            byte = (word >> shift) & 0xFF
            crc = ((crc << 8) & 0xFFFF) ^ CRC_TABLE[((crc >> 8) ^ byte) & 0xFF]
    return crc


def header_word(bcid, link_id, error, timing):
    rows = 0
    timing = np.asarray(timing, dtype=bool)
    for row in range(ROWS):
        if timing[2 * row] or timing[2 * row + 1]:
            rows |= 1 << row
    return (bcid & 0xFFF) | ((link_id & 0x1F) << 16) | (int(bool(error)) << 24) | (rows << 32)


def payload_words(et):
    words = []
    for beat in range(BEATS):
        word = 0
        for j in range(4):
            row = 4 * beat + j
            tower = int(et[2 * row]) | (int(et[2 * row + 1]) << 8)
            word |= tower << (16 * j)
        words.append(word)
    return words


def link_frame(et, timing, bcid, link_id, error):
    words = [header_word(bcid, link_id, error, timing)] + payload_words(et)
    return words + [crc16(words)]

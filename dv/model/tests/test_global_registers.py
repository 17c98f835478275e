# Global menu registers against the packages

import random
import re
from pathlib import Path

from model import global_stage as gs

RTL = Path(__file__).resolve().parents[3] / "rtl"


def package_constants(name):
    text = (RTL / name).read_text()
    constants = {}
    for match in re.finditer(r"localparam\s+(?:int|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);", text):
        value = match.group(2).strip()
        number = re.fullmatch(r"(?:\d+'[hd])?([0-9A-Fa-f_]+)", value)
        if number:
            base = 16 if "'h" in value else 10
            constants[match.group(1)] = int(number.group(1).replace("_", ""), base)
    return constants


REGS = package_constants("ery_gl_regs_pkg.sv")
PKG = package_constants("ery_gl_pkg.sv")


def test_addresses_and_fields_match_the_register_package():
    pairs = {
        "GL_REG_IDENT": gs.REG_IDENT, "GL_REG_VERSION": gs.REG_VERSION, "GL_REG_CTRL": gs.REG_CTRL,
        "GL_REG_STATUS": gs.REG_STATUS, "GL_REG_ORBIT_LENGTH": gs.REG_ORBIT_LENGTH,
        "GL_REG_FRAME_DELAY": gs.REG_FRAME_DELAY, "GL_REG_ACTIVE_MENU_ID": gs.REG_ACTIVE_MENU_ID,
        "GL_REG_REQUEST_COUNT": gs.REG_REQUEST_COUNT, "GL_REG_FRAMES_SKIPPED": gs.REG_FRAMES_SKIPPED,
        "GL_REG_STROBE_ERRORS": gs.REG_STROBE_ERRORS, "GL_REG_BC0_ERRORS": gs.REG_BC0_ERRORS,
        "GL_REG_INPUT_MISSED_BASE": gs.REG_INPUT_MISSED_BASE, "GL_REG_COND_PASSED_BASE": gs.REG_COND_PASSED_BASE,
        "GL_REG_COND_ACCEPTED_BASE": gs.REG_COND_ACCEPTED_BASE, "GL_REG_MENU_ID": gs.REG_MENU_ID,
        "GL_REG_INST_MENU_ID": gs.REG_INST_MENU_ID, "GL_REG_MHT_JET_THR": gs.REG_MHT_JET_THR,
        "GL_REG_COSH_BASE": gs.REG_COSH_BASE, "GL_REG_SINH_BASE": gs.REG_SINH_BASE,
        "GL_REG_COND_BASE": gs.REG_COND_BASE, "GL_REG_COND_STRIDE": gs.REG_COND_STRIDE,
        "GL_REG_COND_CFG": gs.REG_COND_CFG, "GL_REG_COND_THR": gs.REG_COND_THR,
        "GL_REG_COND_MASS": gs.REG_COND_MASS, "GL_REG_PRESCALE": gs.REG_PRESCALE,
        "GL_MENU_FIRST": gs.MENU_FIRST, "GL_MENU_LAST": gs.MENU_LAST,
        "GL_IDENT_VALUE": gs.IDENT_VALUE, "GL_VERSION_VALUE": gs.VERSION_VALUE,
        "GL_COND_TYPE_LSB": gs.CFG_TYPE_LSB, "GL_COND_COUNT_LSB": gs.CFG_COUNT_LSB,
        "GL_COND_ISO_BIT": gs.CFG_ISO_BIT, "GL_COND_HOE_BIT": gs.CFG_HOE_BIT, "GL_COND_SCORE_BIT": gs.CFG_SCORE_BIT,
        "GL_COND_ETA_LOW_LSB": gs.CFG_ETA_LOW_LSB, "GL_COND_ETA_HIGH_LSB": gs.CFG_ETA_HIGH_LSB,
        "GL_COND_MIN_DETA_LSB": gs.CFG_MIN_DETA_LSB, "GL_COND_ENABLE_BIT": gs.CFG_ENABLE_BIT,
        "GL_COSH_RESET": gs.COSH_ONE,
    }
    for name, value in pairs.items():
        assert REGS[name] == value, f"{name}: package {REGS[name]:#x}, model {value:#x}"
    print(f"registers: {len(pairs)} addresses, values and field positions match the register package")


def test_constants_match_the_package():
    pairs = {
        "GL_INPUTS": gs.INPUTS, "GL_BEATS": gs.BEATS, "GL_BEAT_W": gs.BEAT_BITS, "GL_LATENCY": gs.GL_LATENCY,
        "FRAME_DELAY_MIN": gs.FRAME_DELAY_MIN, "FRAME_DELAY_MAX": gs.FRAME_DELAY_MAX,
        "FRAME_DELAY_RESET": gs.FRAME_DELAY_RESET, "IN_LOCKED_BIT": gs.IN_LOCKED_BIT,
        "IN_ANOMALY_FLAG_BIT": gs.IN_ANOMALY_FLAG_BIT, "IN_SCORE_LSB": gs.IN_SCORE_LSB,
        "IN_JET_BEAT": gs.IN_JET_BEAT, "IN_EG_BEAT": gs.IN_EG_BEAT, "IN_SUMS_BEAT": gs.IN_SUMS_BEAT,
        "IN_TAU_BEAT": gs.IN_TAU_BEAT, "IN_LRJ_BEAT": gs.IN_LRJ_BEAT, "IN_SCORE_BEAT": gs.IN_SCORE_BEAT,
        "GL_JETS": gs.GL_JETS, "GL_EGS": gs.GL_EGS, "GL_TAUS": gs.GL_TAUS, "GL_LRJS": gs.GL_LRJS,
        "GL_ET_W": gs.GL_ET_BITS, "GL_HT_W": gs.GL_HT_BITS, "GL_EXY_W": gs.GL_EXY_BITS,
        "GL_MHT_W": gs.GL_MHT_BITS, "GL_ANGLE_W": gs.GL_ANGLE_BITS, "CORDIC_ITERATIONS": gs.CORDIC_ITERATIONS,
        "CORDIC_GUARD": gs.CORDIC_GUARD, "CORDIC_Z_W": gs.CORDIC_Z_BITS, "CORDIC_GAIN": gs.CORDIC_GAIN,
        "GL_CONDS": gs.CONDS, "GL_THR_W": gs.THR_BITS, "GL_MASS_W": gs.MASS_BITS, "GL_MASS_SHIFT": gs.MASS_SHIFT,
        "PRESCALE_W": gs.PRESCALE_BITS, "COND_COUNT_W": gs.COUNT_BITS, "COSH_W": gs.COSH_BITS,
        "COSH_FRAC": gs.COSH_FRAC, "COSH_ROWS": gs.COSH_ROWS, "COSD_ENTRIES": gs.COSD_ENTRIES, "DM_W": gs.DM_BITS,
        "MASS_JETS": gs.MASS_JETS, "COND_TYPES": gs.COND_TYPES,
    }
    for name, value in pairs.items():
        assert PKG[name] == value, f"{name}: package {PKG[name]}, model {value}"
    print(f"registers: {len(pairs)} constants match the global package")


def random_menu(rng):
    menu = gs.GlobalMenu(menu_id=rng.randrange(1 << 16), inst_menu_id=rng.randrange(1 << 16),
                         mht_jet_thr=rng.randrange(1 << 21),
                         cosh=[rng.randrange(1 << 20) for _ in range(32)],
                         sinh=[rng.randrange(-(1 << 19), 1 << 19) for _ in range(32)])
    for index in range(32):
        menu.conds[index] = gs.Condition(
            enable=rng.random() < 0.5, kind=rng.randrange(10), count=rng.randrange(4), iso=rng.random() < 0.5,
            hoe=rng.random() < 0.5, score=rng.random() < 0.5, eta_low=rng.randrange(32), eta_high=rng.randrange(32),
            min_deta=rng.randrange(32), thr=rng.randrange(1 << 32), mass=rng.randrange(1 << 32),
            prescale=rng.randrange(1 << 24))
    return menu


def test_condition_word_by_hand():
    condition = gs.Condition(enable=True, kind=9, count=2, iso=True, hoe=False, score=True, eta_low=3, eta_high=28,
                             min_deta=17)
    word = 9 | (2 << 4) | (1 << 6) | (1 << 8) | (3 << 10) | (28 << 15) | (17 << 20) | (1 << 31)
    assert condition.cfg_word() == word
    menu = gs.GlobalMenu()
    menu.conds[5] = condition
    writes = dict(menu.register_writes())
    assert writes[0x0C50] == word
    assert writes[0x0900] == 0x1000 and writes[0x0980] == 0
    menu.sinh[31] = -1
    assert dict(menu.register_writes())[0x09FC] == 0xFFFFF
    print("registers: a condition word and a negative SINH are written as the register map gives them")


def test_writes_load_the_menu():
    rng = random.Random(81)
    for case in range(50):
        menu = random_menu(rng)
        writes = menu.register_writes()
        assert len(writes) == 3 + 64 + 128
        assert all(gs.MENU_FIRST <= address <= gs.MENU_LAST for address, _ in writes)
        assert all(0 <= value < 1 << 32 for _, value in writes)
        loaded = gs.GlobalMenu()
        for address, value in writes:
            assert loaded.apply_write(address, value)
        assert loaded == menu

        # Write only what differs from the menu already loaded
        other = random_menu(rng)
        for address, value in other.register_writes(previous=menu):
            assert loaded.apply_write(address, value)
        assert loaded == other
    print("registers: 50 random menus load through their writes, whole and as differences")


def test_refused_writes():
    menu = gs.GlobalMenu()
    for kind in range(10, 16):
        assert not menu.apply_write(0x0C00, kind)
    assert not menu.apply_write(0x080C, 1)
    assert not menu.apply_write(0x0A00, 1)
    assert menu == gs.GlobalMenu()
    print("registers: TYPE 10 to 15 and addresses outside the menu registers are refused")

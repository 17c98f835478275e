"""Register header against the register map package"""

import re
import shutil
import subprocess
from pathlib import Path

from model import spec
from model.menu import MENU_RESET, REG_OBJ_COUNTS, THRESHOLDS

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "ery_regs_pkg.sv"
HEADER = ROOT / "sw" / "ery_l1calo_regs.h"


def package_constants():
    constants = {}
    pattern = re.compile(r"localparam\s+(?:logic\s*\[[^\]]*\]|int)\s+(\w+)\s*=\s*([^;]+);")
    for name, value in pattern.findall(PACKAGE.read_text()):
        value = value.strip()
        if "'h" in value:
            constants[name] = int(value.split("'h")[1].replace("_", ""), 16)
        else:
            # A derived constant is a sum of numbers and earlier constants
            terms = [term.strip() for term in value.split("+")]
            constants[name] = sum(constants[term] if term in constants else int(term.replace("_", ""))
                                  for term in terms)
    return constants


def header_constants():
    constants = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+ERY_(\w+)\s+(.+)$", line.strip())
        if not match:
            continue
        text = match.group(2).split("/*")[0].strip()
        shift = re.fullmatch(r"\(1u\s*<<\s*(\d+)\)", text)
        number = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", text)
        if shift:
            constants[match.group(1)] = ("bit", int(shift.group(1)))
        elif number:
            constants[match.group(1)] = ("value", int(number.group(1), 0))
    return constants


def test_addresses_match():
    package = package_constants()
    header = header_constants()
    addresses = {name: value for name, value in package.items() if name.startswith("REG_")}
    assert len(addresses) > 40
    for name, value in addresses.items():
        assert name in header, f"{name} is missing from the header"
        assert header[name] == ("value", value), f"{name}: header {header[name]}, package {value}"


def test_command_and_status_bits_match():
    package = package_constants()
    header = header_constants()
    bits = {name: value for name, value in package.items()
            if name.startswith(("CTRL_", "STATUS_"))}
    assert len(bits) == 12
    for name, position in bits.items():
        assert header.get(name) == ("bit", position), f"{name}: header {header.get(name)}"


def test_identification_values_match():
    package = package_constants()
    header = header_constants()
    assert header["IDENT_VALUE"] == ("value", package["IDENT_VALUE"])
    assert header["VERSION_VALUE"] == ("value", package["VERSION_VALUE"])


def test_threshold_masks_match_the_model():
    header = header_constants()
    assert len(THRESHOLDS) == 15
    for name, width in THRESHOLDS.values():
        key = f"{name.upper()}_MASK"
        assert header.get(key) == ("value", (1 << width) - 1), f"{key}: header {header.get(key)}, model {width} bits"


def test_object_counts_match_the_model():
    package = package_constants()
    header = header_constants()
    limits = {"JETS": spec.OUT_JETS, "EGS": spec.OUT_EGS, "TAUS": spec.OUT_TAUS, "LRJETS": spec.OUT_LRJETS}
    for kind, limit in limits.items():
        shift = f"OBJ_COUNTS_{kind}_SHIFT"
        assert header.get(shift) == ("value", package[f"OBJ_COUNTS_{kind}_LSB"]), f"{shift}: header {header.get(shift)}"
        assert header.get(f"OBJ_COUNTS_{kind}_MAX") == ("value", limit), f"OBJ_COUNTS_{kind}_MAX"
    reset = MENU_RESET.registers()[REG_OBJ_COUNTS]
    found = header.get("OBJ_COUNTS_RESET")
    assert found == ("value", reset), f"OBJ_COUNTS_RESET: header {found}, model {reset:#x}"


def test_out_of_time_registers_match():
    package = package_constants()
    header = header_constants()
    assert header.get("OOT_CFG_MODE_SHIFT") == ("value", package["OOT_CFG_MODE_LSB"])
    # OOT_CFG modes 0 to 2 and OOT_THR bits 13:0, from the register map
    assert header.get("OOT_CFG_MODE_MAX") == ("value", 2)
    assert header.get("OOT_THR_MASK") == ("value", (1 << 14) - 1)


def test_spy_window_matches():
    package = package_constants()
    header = header_constants()
    for name in ("SPY_WORDS", "SPY_TOWER_WORDS", "SPY_TIMING_WORDS"):
        assert header.get(name) == ("value", package[name]), f"{name}: header {header.get(name)}"
    assert package["SPY_WORDS"] == package["SPY_TOWER_WORDS"] + package["SPY_TIMING_WORDS"]
    # SPY_TIMING[c] at 0x2600 + 4c, column c = 0 to 23, follows the tower words
    assert header.get("REG_SPY_TIMING_BASE") == ("value", 0x2600)
    assert package["REG_SPY_BASE"] + 4 * package["SPY_TOWER_WORDS"] == 0x2600
    assert package["SPY_TIMING_WORDS"] == spec.NUM_COLS


def test_header_compiles(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler found"
    source = tmp_path / "use_header.c"
    source.write_text('#include "ery_l1calo_regs.h"\nunsigned ident(void) { return ERY_IDENT_VALUE; }\n')
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-c", "-I", str(HEADER.parent),
                    str(source), "-o", str(tmp_path / "use_header.o")], check=True)

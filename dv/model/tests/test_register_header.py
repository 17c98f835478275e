"""Register header against the register map package"""

import re
import shutil
import subprocess
from pathlib import Path

from model import spec
from model.menu import MENU_RESET, REG_OBJ_COUNTS, THRESHOLDS, Menu

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "ery_regs_pkg.sv"
HEADER = ROOT / "sw" / "ery_l1calo_regs.h"
# Strides that the header gives only inside an address macro: the macro and its argument
MACRO_STRIDES = {"REG_ANOMALY_W_ROW_STRIDE": ("REG_ANOMALY_W", (0, 1, 0))}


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


def header_macro(name, *args):
    """Evaluate a function-like address macro of the header with integer arguments."""
    lines = HEADER.read_text().splitlines()
    for line in lines:
        match = re.match(rf"#define\s+ERY_{name}\(([^)]*)\)\s+(.+)$", line.strip())
        if match:
            break
    else:
        raise AssertionError(f"macro {name} is missing from the header")
    params = [param.strip() for param in match.group(1).split(",")]
    body = match.group(2).split("/*")[0]
    values = {key: value for key, (kind, value) in header_constants().items() if kind == "value"}
    body = re.sub(r"\bERY_(\w+)\b", lambda m: str(values[m.group(1)]), body)
    body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
    for param, arg in zip(params, args):
        body = re.sub(rf"\b{param}\b", str(arg), body)
    return eval(body, {"__builtins__": {}})


def test_addresses_match():
    package = package_constants()
    header = header_constants()
    addresses = {name: value for name, value in package.items() if name.startswith("REG_")}
    assert len(addresses) > 40
    for name, value in addresses.items():
        if name in MACRO_STRIDES:
            macro, step = MACRO_STRIDES[name]
            stride = header_macro(macro, *step) - header_macro(macro, 0, 0, 0)
            assert stride == value, f"{name}: header macro {macro} steps {stride:#x}, package {value:#x}"
            continue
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

    # After reset only BUSY is set, because busy is high in the first cycle after reset
    assert header.get("STATUS_RESET") == ("value", 1 << package["STATUS_BUSY"]), \
        f"STATUS_RESET: header {header.get('STATUS_RESET')}"
    print("header: command and status bits and the status reset value match the package")


def test_identification_values_match():
    package = package_constants()
    header = header_constants()
    assert header["IDENT_VALUE"] == ("value", package["IDENT_VALUE"])
    assert header["VERSION_VALUE"] == ("value", package["VERSION_VALUE"])
    assert package["VERSION_VALUE"] == spec.VERSION_VALUE


def test_anomaly_registers_match_the_model():
    package = package_constants()
    header = header_constants()
    registers = {"REG_ANOMALY_COUNT": spec.REG_ANOMALY_COUNT, "REG_ANOMALY_CFG": spec.REG_ANOMALY_CFG,
                 "REG_ANOMALY_THR": spec.REG_ANOMALY_THR, "REG_ANOMALY_OFFSET": spec.REG_ANOMALY_OFFSET,
                 "REG_ANOMALY_BIAS_BASE": spec.REG_ANOMALY_BIAS_BASE, "REG_ANOMALY_OUT_BASE": spec.REG_ANOMALY_OUT_BASE,
                 "REG_ANOMALY_W_BASE": spec.ANOMALY_W_BASE, "REG_ANOMALY_W_BANK_STRIDE": spec.ANOMALY_W_BANK_STRIDE}
    for name, value in registers.items():
        assert header.get(name) == ("value", value), f"{name}: header {header.get(name)}, model {value:#x}"
        assert package[name] == value, f"{name}: package {package[name]:#x}, model {value:#x}"
    assert header.get("ANOMALY_CFG_ENABLE") == ("bit", spec.ANOMALY_CFG_ENABLE_BIT)
    assert header.get("ANOMALY_CFG_BANK") == ("bit", spec.ANOMALY_CFG_BANK_BIT)
    assert header.get("ANOMALY_CFG_SHIFT1_SHIFT") == ("value", spec.ANOMALY_CFG_SHIFT1_LSB)
    assert header.get("ANOMALY_CFG_SHIFT2_SHIFT") == ("value", spec.ANOMALY_CFG_SHIFT2_LSB)
    fields = {"ANOMALY_CFG_ENABLE": spec.ANOMALY_CFG_ENABLE_BIT, "ANOMALY_CFG_BANK": spec.ANOMALY_CFG_BANK_BIT,
              "ANOMALY_CFG_SHIFT1_LSB": spec.ANOMALY_CFG_SHIFT1_LSB,
              "ANOMALY_CFG_SHIFT2_LSB": spec.ANOMALY_CFG_SHIFT2_LSB}
    for name, value in fields.items():
        assert package[name] == value, f"{name}: package {package[name]}, model {value}"
    assert header.get("ANOMALY_THR_MASK") == ("value", spec.ANOMALY_SCORE_MAX)
    assert header.get("ANOMALY_SIGNED_MASK") == ("value", (1 << spec.ANOMALY_BIAS_BITS) - 1)
    assert header.get("ANOMALY_HIDDEN") == ("value", spec.ANOMALY_HIDDEN)
    assert header.get("ANOMALY_OUT_WORDS") == ("value", spec.ANOMALY_OUT_WORDS)
    assert header.get("ANOMALY_W_ROWS") == ("value", spec.ANOMALY_REGION_ROWS)
    assert header.get("ANOMALY_W_WORDS") == ("value", spec.ANOMALY_ROW_WORDS)
    for unit in range(spec.ANOMALY_HIDDEN):
        assert header_macro("REG_ANOMALY_BIAS", unit) == spec.REG_ANOMALY_BIAS_BASE + 4 * unit
    for word in range(spec.ANOMALY_OUT_WORDS):
        assert header_macro("REG_ANOMALY_OUT", word) == spec.REG_ANOMALY_OUT_BASE + 4 * word
    for bank in range(spec.ANOMALY_BANKS):
        for row in range(spec.ANOMALY_REGION_ROWS):
            for word in range(spec.ANOMALY_ROW_WORDS):
                assert header_macro("REG_ANOMALY_W", bank, row, word) == spec.anomaly_w_address(bank, row, word)

    # Every anomaly menu register lies in the shadow menu
    menu_addresses = set(Menu().registers())
    anomaly = [spec.REG_ANOMALY_CFG, spec.REG_ANOMALY_THR, spec.REG_ANOMALY_OFFSET]
    anomaly += [spec.REG_ANOMALY_BIAS_BASE + 4 * unit for unit in range(spec.ANOMALY_HIDDEN)]
    anomaly += [spec.REG_ANOMALY_OUT_BASE + 4 * word for word in range(spec.ANOMALY_OUT_WORDS)]
    for address in anomaly:
        assert address in menu_addresses and header_constants()["MENU_FIRST"][1] <= address <= \
            header_constants()["MENU_LAST"][1], f"{address:#06x} is not a shadow menu register"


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

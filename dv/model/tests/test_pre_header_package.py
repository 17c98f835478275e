"""Preprocessor register header against the preprocessor register map package"""

import re
import shutil
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "ery_pre_regs_pkg.sv"
HEADER = ROOT / "sw" / "ery_l1pre_regs.h"


def package_constants():
    constants = {}
    pattern = re.compile(r"localparam\s+(?:logic\s*\[[^\]]*\]|int)\s+(\w+)\s*=\s*([^;]+);")
    for name, value in pattern.findall(PACKAGE.read_text()):
        value = value.strip()
        constants[name] = int(value.split("'h")[1].replace("_", ""), 16) if "'h" in value else int(value)
    return constants


def header_constants():
    constants = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+ERY_PRE_(\w+)\s+(.+)$", line.strip())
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
    # The package names its registers PRE_REG_*, the header ERY_PRE_REG_*
    addresses = {name[len("PRE_"):]: value for name, value in package.items()
                 if name.startswith("PRE_REG_") and name not in ("PRE_REG_CHANNEL_COEF",
                                                                  "PRE_REG_CHANNEL_PEDESTAL",
                                                                  "PRE_REG_CHANNEL_CFG")}
    assert len(addresses) == 22
    for name, value in addresses.items():
        assert header.get(name) == ("value", value), f"{name}: header {header.get(name)}, package {value:#x}"
    print(f"header: {len(addresses)} addresses match the package")


def test_command_and_status_bits_match():
    package = package_constants()
    header = header_constants()
    bits = {name[len("PRE_"):]: value for name, value in package.items()
            if name.startswith(("PRE_CTRL_", "PRE_STATUS_"))}
    assert len(bits) == 11
    for name, position in bits.items():
        assert header.get(name) == ("bit", position), f"{name}: header {header.get(name)}"


def test_identification_and_fields_match():
    package = package_constants()
    header = header_constants()
    assert header["IDENT_VALUE"] == ("value", package["PRE_IDENT_VALUE"])
    assert header["VERSION_VALUE"] == ("value", package["PRE_VERSION_VALUE"])
    assert header["LINK_CFG_CORE_ID_SHIFT"] == ("value", package["PRE_LINK_CORE_ID_LSB"])
    assert header["LINK_CFG_HALO_ID_SHIFT"] == ("value", package["PRE_LINK_HALO_ID_LSB"])
    assert header["LINK_CFG_HALO_ENABLE"] == ("bit", package["PRE_LINK_HALO_ENABLE_BIT"])
    assert header["CHANNEL_CFG_GAIN_SHIFT"] == ("value", package["PRE_CHANNEL_GAIN_LSB"])
    assert header["CHANNEL_CFG_NOISE_SHIFT"] == ("value", package["PRE_CHANNEL_NOISE_CUT_LSB"])
    assert header["CHANNEL_CFG_MASK"] == ("bit", package["PRE_CHANNEL_MASK_BIT"])
    assert header["CHANNEL_CFG_RESET"] == ("value", 1 << package["PRE_CHANNEL_MASK_BIT"])


def test_header_compiles(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler found"
    source = tmp_path / "use_header.c"
    source.write_text('#include "ery_l1pre_regs.h"\n'
                      "unsigned last(void) { return ERY_PRE_REG_SPY(127u, 2u) + ERY_PRE_REG_CHANNEL_CFG(63u); }\n")
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-c", "-I", str(HEADER.parent),
                    str(source), "-o", str(tmp_path / "use_header.o")], check=True)

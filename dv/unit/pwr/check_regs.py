#!/usr/bin/env python3
"""Register header check."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "core" / "sbp_pwr_pkg.sv"
HEADER = ROOT / "sw" / "sbp_regs.h"

# Header name, package name and kind. A value or address is compared as it
# is, a bit with its position, and a mask with the bits of several fields.
STATUS_SWEEP_BITS = ("StatusBtbBit", "StatusBimBit", "StatusTageBit", "StatusIttageBit", "StatusVpBit")
STATUS_CLOCK_BITS = ("StatusClockPipeBit", "StatusClockTableBit", "StatusClockUpdBit", "StatusClockVpBit",
                     "StatusClockVpvBit")

PAIRS = [
    ("SBP_ID", "AddrId", "value"),
    ("SBP_ID_VALUE", "IdValue", "value"),
    ("SBP_VERSION", "AddrVersion", "value"),
    ("SBP_VERSION_VALUE", "VersionValue", "value"),
    ("SBP_CTRL", "AddrCtrl", "value"),
    ("SBP_CTRL_UBTB_EN", "CtrlUbtbBit", "bit"),
    ("SBP_CTRL_BTB_EN", "CtrlBtbBit", "bit"),
    ("SBP_CTRL_TAGE_EN", "CtrlTageBit", "bit"),
    ("SBP_CTRL_ITTAGE_EN", "CtrlIttageBit", "bit"),
    ("SBP_CTRL_RAS_EN", "CtrlRasBit", "bit"),
    ("SBP_CTRL_VP_EN", "CtrlVpBit", "bit"),
    ("SBP_CTRL_GATE_EN", "CtrlGateBit", "bit"),
    ("SBP_CTRL_CLK_FORCE", "CtrlClockForceBit", "bit"),
    ("SBP_CTRL_RESET", "CtrlResetValue", "value"),
    ("SBP_STATUS", "AddrStatus", "value"),
    ("SBP_STATUS_BTB_SWEEP", "StatusBtbBit", "bit"),
    ("SBP_STATUS_BIM_SWEEP", "StatusBimBit", "bit"),
    ("SBP_STATUS_TAGE_SWEEP", "StatusTageBit", "bit"),
    ("SBP_STATUS_ITTAGE_SWEEP", "StatusIttageBit", "bit"),
    ("SBP_STATUS_VP_SWEEP", "StatusVpBit", "bit"),
    ("SBP_STATUS_SWEEP_MASK", STATUS_SWEEP_BITS, "mask"),
    ("SBP_STATUS_IDLE", "StatusIdleBit", "bit"),
    ("SBP_STATUS_CLK_PIPE", "StatusClockPipeBit", "bit"),
    ("SBP_STATUS_CLK_TABLE", "StatusClockTableBit", "bit"),
    ("SBP_STATUS_CLK_UPD", "StatusClockUpdBit", "bit"),
    ("SBP_STATUS_CLK_VP", "StatusClockVpBit", "bit"),
    ("SBP_STATUS_CLK_VPV", "StatusClockVpvBit", "bit"),
    ("SBP_STATUS_CLK_MASK", STATUS_CLOCK_BITS, "mask"),
    ("SBP_CMD", "AddrCmd", "value"),
    ("SBP_CMD_SWEEP", "CmdSweepBit", "bit"),
    ("SBP_CMD_CLEAR", "CmdClearBit", "bit"),
    ("SBP_COUNTER_BASE", "AddrCounterBase", "value"),
    ("SBP_NUM_COUNTERS", "NumCounters", "value"),
]


def sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
    return int(text, 0)


def c_number(text):
    text = text.strip()
    match = re.fullmatch(r"\(1u << (\d+)\)", text)
    if match:
        return 1 << int(match.group(1))
    return int(text.rstrip("uU"), 0)


def main():
    package = PACKAGE.read_text()
    header = HEADER.read_text()

    params = {m.group(1): sv_number(m.group(2)) for m in re.finditer(
        r"localparam\s+\w+(?:\s+unsigned)?\s+(\w+)\s*=\s*([^;]+);", package)}
    enums = {m.group(1): sv_number(m.group(2)) for m in re.finditer(
        r"\b(CNT_\w+)\s*=\s*([^,\n]+)", package)}
    defines = {m.group(1): m.group(2) for m in re.finditer(
        r"#define\s+(SBP_\w+)\s+(\S.*?)\s*$", header, re.M)}
    c_enums = {m.group(1): int(m.group(2)) for m in re.finditer(
        r"\b(SBP_CNT_\w+|SBP_NUM_COUNTERS)\s*=\s*(\d+)", header)}
    defines.update({name: str(value) for name, value in c_enums.items()})

    errors = 0
    checked = 0
    for c_name, sv_name, kind in PAIRS:
        sv_names = sv_name if kind == "mask" else (sv_name,)
        sv_text = " | ".join(sv_names)
        if c_name not in defines or any(name not in params for name in sv_names):
            print(f"missing: {c_name} or {sv_text}")
            errors += 1
            continue
        if kind == "value":
            expected = params[sv_name]
        else:
            expected = 0
            for name in sv_names:
                expected |= 1 << params[name]
        actual = c_number(defines[c_name])
        checked += 1
        if actual != expected:
            print(f"mismatch: {c_name} = {actual:#x}, {sv_text} gives {expected:#x}")
            errors += 1
        elif kind == "mask":
            print(f"mask: {c_name} = {actual:#x} matches {sv_text}")

    # Every counter of the package has the same index in the header
    if not enums:
        print("no counters found in the package")
        errors += 1
    for sv_name, index in enums.items():
        c_name = "SBP_" + sv_name
        checked += 1
        if c_enums.get(c_name) != index:
            print(f"mismatch: {c_name} = {c_enums.get(c_name)}, {sv_name} = {index}")
            errors += 1
    if len(c_enums) - 1 != len(enums):
        print(f"header has {len(c_enums) - 1} counters, package has {len(enums)}")
        errors += 1

    print(f"check_regs: {checked} constants compared, {errors} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Compares the software register header with the RTL definitions it mirrors."""
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def verilog_defines(path):
    values = {}
    for line in open(os.path.join(ROOT, path)):
        match = re.match(r"`define\s+(AGC_\w+)\s+(\d+)'h([0-9A-Fa-f_]+)", line)
        if match:
            values[match.group(1)] = int(match.group(3).replace("_", ""), 16)
            continue
        match = re.match(r"`define\s+(AGC_\w+)\s+(\d+)\s", line + " ")
        if match:
            values[match.group(1)] = int(match.group(2))
    return values


def c_defines(path):
    values = {}
    for line in open(os.path.join(ROOT, path)):
        match = re.match(r"#define\s+(AGC_\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\)?\s*$", line.strip())
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


def check_fold_reset():
    """The header's reset fold-ratio words against the RTL's reset table."""
    text = open(os.path.join(ROOT, "rtl/agc_fold_ratio.vh")).read()
    match = re.search(r"`define\s+AGC_DEF_FOLD_TABLE\s+(\d+)'h([0-9A-Fa-f_]+)", text)
    if not match:
        print("FAIL AGC_DEF_FOLD_TABLE not found in rtl/agc_fold_ratio.vh")
        return 1
    table = int(match.group(2).replace("_", ""), 16)
    words = [(table >> (32 * index)) & 0xFFFFFFFF for index in range(int(match.group(1)) // 32)]
    header = open(os.path.join(ROOT, "sw/agc_regs.h")).read()
    found = re.search(r"#define\s+AGC_FOLD_RESET_WORDS\s*\{(.*?)\}", header.replace("\\\n", " "),
                      re.S)
    if not found:
        print("FAIL AGC_FOLD_RESET_WORDS missing from the header")
        return 1
    listed = [int(item.strip().rstrip("uU"), 0) for item in found.group(1).split(",") if item.strip()]
    if listed != words:
        print(f"FAIL AGC_FOLD_RESET_WORDS differs from the RTL's reset table ({len(listed)} words)")
        return 1
    return 0


def main():
    rtl = verilog_defines("rtl/agc_cfg_defaults.vh")
    rtl.update(verilog_defines("rtl/agc_defs.vh"))
    header = c_defines("sw/agc_regs.h")
    failures = 0
    checked = 0
    for name, value in sorted(rtl.items()):
        if not (name.startswith(("AGC_DEF_", "AGC_REG_", "AGC_CW_", "AGC_CNT_", "AGC_ERR_",
                                 "AGC_FOLD_"))):
            continue
        if name not in header:
            continue
        checked += 1
        if header[name] != value:
            failures += 1
            print(f"FAIL {name}: header {header[name]:#x}, RTL {value:#x}")
    missing = [name for name in rtl if name.startswith("AGC_DEF_") and name not in header]
    for name in missing:
        failures += 1
        print(f"FAIL {name} missing from the header")
    failures += check_fold_reset()
    compile_check = subprocess.run(["gcc", "-fsyntax-only", "-Wall", "-Werror", "-x", "c",
                                    os.path.join(ROOT, "sw/agc_regs.h")], capture_output=True,
                                   text=True)
    if compile_check.returncode != 0:
        failures += 1
        print("FAIL header does not compile:", compile_check.stderr.strip().splitlines()[0])
    if checked < 40:
        failures += 1
        print(f"FAIL only {checked} names compared")
    print(f"{'PASS' if failures == 0 else 'FAIL'} sw_header: {checked} names compared")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

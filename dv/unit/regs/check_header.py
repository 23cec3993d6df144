#!/usr/bin/env python3
"""Check the hand-written C register header against the register block and the package."""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "include" / "pdl_regs.h"
REGS = ROOT / "rtl" / "pdl_regs.sv"
PACKAGE = ROOT / "rtl" / "pdl_pkg.sv"


def header_values():
    values = {}
    for match in re.finditer(r"#define\s+(PDL_\w+)\s+0x([0-9A-Fa-f]+)u", HEADER.read_text()):
        values[match.group(1)] = int(match.group(2), 16)
    for match in re.finditer(r"#define\s+(PDL_\w+)\s+(\d+)u\b", HEADER.read_text()):
        values[match.group(1)] = int(match.group(2))
    return values


def main():
    header = header_values()
    failures = 0
    checks = 0

    # Register offsets: ADDR_X in the register block is the word address of PDL_REG_X
    for match in re.finditer(r"localparam logic \[9:0\] ADDR_(\w+) = 10'h([0-9A-Fa-f]+);",
                             REGS.read_text()):
        name, word = match.group(1), int(match.group(2), 16)
        if name in ("TIMER_FIRST", "TIMER_LAST"):
            name = {"TIMER_FIRST": "TIMER_BARRIER", "TIMER_LAST": "TIMER_QUIESCE"}[name]
        key = "PDL_REG_" + name
        checks += 1
        if header.get(key) != 4 * word:
            failures += 1
            print(f"{key}: header {header.get(key)}, register block {4 * word:#x}")

    # Error source numbers
    for match in re.finditer(r"ERR_(\w+)\s*=\s*5'd(\d+)", PACKAGE.read_text()):
        name, number = match.group(1), int(match.group(2))
        if name == "NONE":
            continue
        key = "PDL_ERR_" + name
        checks += 1
        if header.get(key) != number:
            failures += 1
            print(f"{key}: header {header.get(key)}, package {number}")

    # Group and join states
    for prefix, header_prefix in (("GROUP", "PDL_GROUP_"), ("JOIN", "PDL_JOIN_")):
        for match in re.finditer(r"\b" + prefix + r"_(\w+)\s*=\s*\d'd(\d+)", PACKAGE.read_text()):
            key = header_prefix + match.group(1)
            checks += 1
            if header.get(key) != int(match.group(2)):
                failures += 1
                print(f"{key}: header {header.get(key)}, package {match.group(2)}")

    # The header compiles on its own and its availability mask matches the package
    source = '#include "pdl_regs.h"\n#include <stdio.h>\n' \
        'int main(void) { printf("%u\\n", (unsigned)PDL_ERR_AVAILABILITY_MASK); return 0; }\n'
    with tempfile.TemporaryDirectory() as folder:
        program = Path(folder) / "header"
        (Path(folder) / "main.c").write_text(source)
        build = subprocess.run(["cc", "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
                                "-I", str(HEADER.parent), "-o", str(program),
                                str(Path(folder) / "main.c")], capture_output=True, text=True)
        checks += 1
        if build.returncode != 0:
            failures += 1
            print(build.stderr)
        else:
            mask = int(subprocess.run([str(program)], capture_output=True, text=True).stdout)
            names = re.search(r"ERR_AVAILABILITY_MASK = NUM_ERR_SRC'\((.*?)\);",
                              PACKAGE.read_text(), re.S).group(1)
            numbers = {m.group(1): int(m.group(2))
                       for m in re.finditer(r"(ERR_\w+)\s*=\s*5'd(\d+)", PACKAGE.read_text())}
            expected = sum(1 << numbers[name] for name in re.findall(r"ERR_\w+", names))
            checks += 1
            if mask != expected:
                failures += 1
                print(f"availability mask: header {mask:#x}, package {expected:#x}")

    print(f"check_header: {checks - failures} passed, {failures} failed")
    return 1 if failures or checks < 50 else 0


if __name__ == "__main__":
    sys.exit(main())

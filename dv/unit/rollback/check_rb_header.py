#!/usr/bin/env python3
"""Check the rollback unit's C register header against its package."""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "include" / "pdl_rb_regs.h"
PACKAGE = ROOT / "rtl" / "pdl_rb_pkg.sv"


def header_values():
    values = {}
    text = HEADER.read_text()
    for match in re.finditer(r"#define\s+(PDL_RB_\w+)\s+0x([0-9A-Fa-f]+)u", text):
        values[match.group(1)] = int(match.group(2), 16)
    for match in re.finditer(r"#define\s+(PDL_RB_\w+)\s+(\d+)u\b", text):
        values[match.group(1)] = int(match.group(2))
    return values


def package_pairs():
    text = PACKAGE.read_text()
    pairs = []
    # Register offsets
    for match in re.finditer(r"RB_REG_(\w+) = 12'h([0-9A-Fa-f]+);", text):
        pairs.append(("PDL_RB_REG_" + match.group(1), int(match.group(2), 16)))
    # Own error sources and epoch states
    for match in re.finditer(r"\bRB_ERR_(\w+)\s*=\s*4'd(\d+)", text):
        if match.group(1) != "NONE":
            pairs.append(("PDL_RB_ERR_" + match.group(1), int(match.group(2))))
    for match in re.finditer(r"\bRB_EPOCH_(\w+)\s*=\s*3'd(\d+)", text):
        pairs.append(("PDL_RB_EPOCH_" + match.group(1), int(match.group(2))))
    # Window offsets
    for match in re.finditer(r"RB_WIN_OFS_(\w+) = 12'h([0-9A-Fa-f]+);", text):
        pairs.append(("PDL_RB_WIN_" + match.group(1), int(match.group(2), 16)))
    # Fixed and reset values
    for name, key in (("RB_ID_VALUE", "PDL_RB_ID_VALUE"),
                      ("RB_VERSION_VALUE", "PDL_RB_VERSION_VALUE")):
        value = re.search(name + r" = 32'h([0-9A-Fa-f_]+);", text).group(1)
        pairs.append((key, int(value.replace("_", ""), 16)))
    base = re.search(r"RB_WIN_BASE_RESET = granule_t'\(28'h([0-9A-Fa-f_]+)\)", text).group(1)
    pairs.append(("PDL_RB_WIN_BASE_RESET", int(base.replace("_", ""), 16)))
    limit = re.search(r"RB_LIMIT_RESET = RB_COUNT_W'\((\d+)\)", text).group(1)
    pairs.append(("PDL_RB_ROLLBACK_LIMIT_RESET", int(limit)))
    prot = re.search(r"RB_DRAIN_PROT_RESET = 3'b([01]+);", text).group(1)
    pairs.append(("PDL_RB_CTRL_RESET", int(prot, 2) << 4))
    count = int(re.search(r"RB_NUM_ERR_SRC = (\d+);", text).group(1))
    pairs.append(("PDL_RB_ERR_STATUS_MASK", ((1 << count) - 1) & ~1))
    for match in re.finditer(r"RB_IRQ_(\w+) = (\d+);", text):
        pairs.append((f"PDL_RB_IRQ_{match.group(1)}_MASK", 1 << int(match.group(2))))
    return pairs


def main():
    header = header_values()
    failures = 0
    checks = 0
    for key, expected in package_pairs():
        checks += 1
        if header.get(key) != expected:
            failures += 1
            print(f"{key}: header {header.get(key)}, package {expected}")

    # The header compiles on its own
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "main.c"
        source.write_text('#include "pdl_rb_regs.h"\nint main(void) { return (int)PDL_RB_REG_ID; }\n')
        build = subprocess.run(["cc", "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror",
                                "-I", str(HEADER.parent), "-o", str(Path(folder) / "header"),
                                str(source)], capture_output=True, text=True)
        checks += 1
        if build.returncode != 0:
            failures += 1
            print(build.stderr)

    print(f"check_rb_header: {checks - failures} passed, {failures} failed")
    return 1 if failures or checks < 40 else 0


if __name__ == "__main__":
    sys.exit(main())

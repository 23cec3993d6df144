#!/usr/bin/env python3
"""Lint every unit testbench of dv/unit/units.list with Verilator -Wall and the testbench waivers."""

import argparse
import concurrent.futures
import shutil
import subprocess
import sys
from pathlib import Path

from run_units import UNIT_LIST, read_units

ROOT = Path(__file__).resolve().parent.parent
WAIVERS = ["rtl/lint.vlt", "dv/lint_tb.vlt"]


def read_builds():
    # One lint run per distinct set of files, top and parameters. Plusargs only steer the
    # simulation, and a row with a preparation script (@SCRIPT) lints a generated copy of a
    # testbench that another row already names.
    builds = {}
    for name, _, words in read_units():
        if any(word.startswith("@") for word in words):
            continue
        command = []
        top = None
        index = 0
        while index < len(words):
            word = words[index]
            if word == "-f" and index + 1 < len(words):
                command += ["-f", words[index + 1]]
                index += 2
            elif word == "--top" and index + 1 < len(words):
                top = words[index + 1]
                index += 2
            elif word.startswith("-G") or word.endswith((".sv", ".svh", ".v")):
                command.append(word)
                index += 1
            elif word.startswith("+"):
                index += 1
            else:
                sys.exit(f"{UNIT_LIST}: {name}: cannot lint with the word {word}")
        if top is None:
            sys.exit(f"{UNIT_LIST}: {name}: no --top")
        key = (top, tuple(command))
        builds.setdefault(key, name)
    return [(name, top, list(command)) for (top, command), name in builds.items()]


def lint(name, top, command):
    words = ["verilator", "--lint-only", "-Wall", "--timing", "--timescale", "1ns/1ps",
             "-Wno-MULTITOP", "--top-module", top, *WAIVERS, *command]
    result = subprocess.run(words, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    return name, result.returncode, result.stdout


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    if shutil.which("verilator") is None:
        sys.exit("ERROR: verilator not found")
    builds = read_builds()
    if not builds:
        sys.exit(f"ERROR: no unit testbench in {UNIT_LIST}")
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for name, code, output in pool.map(lambda build: lint(*build), builds):
            if code != 0:
                failed += 1
                print(output, end="")
            print(f"{'PASS' if code == 0 else 'FAIL'}  lint {name}")
    print(f"{len(builds) - failed} clean, {failed} with findings")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

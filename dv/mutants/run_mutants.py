#!/usr/bin/env python3
"""Apply each drawn fault to a copy of the RTL and run the test that should catch it.

A mutant is killed only when its test fails on the mutated copy (a failed check or the
testbench's cycle watchdog). A copy that does not build, a wall-clock time-out or a line that
is no longer in the RTL is never a kill, and makes this script exit non-zero.
"""

import argparse
import concurrent.futures
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
WALL_SECONDS = 900



def read_rows():
    with (HERE / "mutants.tsv").open() as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def read_list(name):
    path = HERE / name
    if not path.exists():
        return {}
    entries = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            entries[key] = reason.strip()
    return entries


def run_one(row, sim, build):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(ROOT / folder, work / folder, ignore=shutil.ignore_patterns("__pycache__"))

    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved with edits above it; it is found again only if unique
        moved = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
        if len(moved) != 1:
            return row, "LINE-GONE", ""
        index = moved[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    build_check = subprocess.run(
        ["slang", "-q", "--top", "pdl_frame", "-f", "rtl/pdl_frame.f"],
        cwd=work, capture_output=True, text=True,
    )
    if build_check.returncode != 0:
        return row, "NO-BUILD", (build_check.stdout + build_check.stderr)[-400:]

    if row["test"].startswith("unit_"):
        command = [sys.executable, "dv/run_units.py", "--sim", sim, "--build", str(work / "build"),
                   "--filter", f"^{row['test']}$", "--jobs", "1"]
    else:
        command = [sys.executable, "dv/run_tests.py", "--sim", sim, "--build", str(work / "build"),
                   "--filter", f"^{row['test']}$", "--jobs", "1", "--no-known"]
    try:
        test = subprocess.run(command, cwd=work, capture_output=True, text=True, timeout=WALL_SECONDS)
    except subprocess.TimeoutExpired:
        return row, "TIME-OUT", ""
    summary = [line for line in test.stdout.splitlines() if line.strip()][-1:]
    if summary == ["0 passed, 0 failed"]:
        return row, "NO-TEST", test.stdout[-400:]
    return row, ("KILLED" if test.returncode != 0 else "SURVIVED"), test.stdout[-400:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--all", action="store_true", help="run every row, not only enabled units")
    parser.add_argument("--only", nargs="*", default=[], help="run only these mutant ids")
    args = parser.parse_args()

    sim = str(Path(args.sim).resolve())
    build = Path(args.build).resolve()
    enabled = read_list("enabled_units.txt")
    waived = read_list("waivers.txt")
    equivalent = read_list("equivalent.txt")
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")

    rows = [row for row in read_rows() if args.all or row["unit"] in enabled]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, detail in pool.map(lambda row: run_one(row, sim, build), rows):
            note = ""
            if verdict != "KILLED":
                if verdict == "SURVIVED" and row["id"] in equivalent:
                    note = f" (proved equivalent: {equivalent[row['id']]})"
                elif verdict == "SURVIVED" and row["id"] in waived:
                    note = f" (waived: {waived[row['id']]})"
                else:
                    failures += 1
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']} {verdict}{note}")
            if verdict not in ("KILLED", "SURVIVED"):
                print(detail)
    killed = len(rows) - failures
    print(f"{killed} killed, proved equivalent or waived, {failures} not killed, of {len(rows)} mutants")
    sys.exit(1 if failures or not rows else 0)


if __name__ == "__main__":
    main()

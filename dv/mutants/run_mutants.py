#!/usr/bin/env python3
"""Apply each drawn fault to a copy of the RTL and run the test that should catch it.

A row's test is a frame test (dv/tests/tests.list), a frame unit test (dv/unit/units.list,
names starting unit_) or a test of the rollback unit's own testbench (dv/rollback/tests.list),
and the row is built and run against that test's design. A mutant is killed only when its test
fails on the mutated copy through a failed check, a failed assertion or the testbench's cycle
watchdog, and only if the same test passes on the RTL without the fault. A copy that does not
build, a run that ends with no result, a wall-clock time-out or a line that is no longer in the
RTL is never a kill, and makes this script exit non-zero.
"""

import argparse
import concurrent.futures
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
ROLLBACK_TESTS = ROOT / "dv" / "rollback" / "tests.list"

# The test runners keep their own time-out per run, so this only stops a runner that hangs
WALL_SECONDS = 3600

FAIL_LINE = re.compile(r"^FAIL\s+(\S+) seed=(\d+): (.*)$")

# Failures of a run, as the runners word them, that say nothing about the design, so they are
# never a kill
NOT_A_KILL = [
    (re.compile(r"^(wall-clock )?time-out( after \d+ s)?$"), "TIME-OUT"),
    (re.compile(r"^no result line \(exit code -?\d+\)$"), "NO-RESULT"),
    (re.compile(r"^result line names \S+$"), "NO-RESULT"),
    (re.compile(r"^no summary line$"), "NO-RESULT"),
    (re.compile(r"^could not start the simulator"), "NO-RESULT"),
    (re.compile(r"^random initial state asked for"), "NO-RESULT"),
    (re.compile(r"^\S+\.sh failed$"), "NO-RESULT"),
]


class Design:
    """The top, file lists and test runner of one design under test."""

    def __init__(self, name, top, file_lists):
        self.name = name
        self.top = top
        self.file_lists = file_lists

    def sources(self, tree):
        found = set()
        for file_list in self.file_lists:
            found |= read_file_list(tree, file_list)
        return found

    def build_command(self):
        command = ["slang", "-q", "--top", self.top]
        for file_list in self.file_lists:
            command += ["-f", file_list]
        return command


FRAME = Design("frame", "pdl_frame", ["rtl/pdl_frame.f"])
ROLLBACK = Design("rollback", "pdl_rollback", ["rtl/pdl_rollback.f", "dv/macros/macros.f"])


def read_file_list(tree, file_list):
    found = set()
    for line in (tree / file_list).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#") or line.startswith("//") or line.startswith("+"):
            continue
        if line.startswith("-f "):
            found |= read_file_list(tree, line[3:].strip())
        else:
            found.add(line)
    return found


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


def rollback_test_names():
    names = set()
    for line in ROLLBACK_TESTS.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line.split()[0])
    return names


def design_of(test, rollback_names):
    return ROLLBACK if test in rollback_names else FRAME


def test_command(test, design, sim, build, args):
    if design is ROLLBACK:
        return [sys.executable, "dv/rollback/run_tests.py", "--sim", sim, "--build", str(build),
                "--filter", f"^{test}$", "--jobs", "1", "--no-known",
                "--random-init", args.rollback_random_init]
    if test.startswith("unit_"):
        return [sys.executable, "dv/run_units.py", "--sim", sim, "--build", str(build),
                "--filter", f"^{test}$", "--jobs", "1"]
    return [sys.executable, "dv/run_tests.py", "--sim", sim, "--build", str(build),
            "--filter", f"^{test}$", "--jobs", "1", "--no-known"]


def run_test(test, design, tree, sim, build, args):
    """Run one named test in a tree and judge it: PASSED, KILLED or a verdict that is no kill."""
    try:
        result = subprocess.run(test_command(test, design, sim, build, args), cwd=tree,
                                capture_output=True, text=True, timeout=WALL_SECONDS)
    except subprocess.TimeoutExpired:
        return "TIME-OUT", f"runner still busy after {WALL_SECONDS} s"
    lines = [line for line in result.stdout.splitlines() if line.strip()]
    if lines[-1:] == ["0 passed, 0 failed"]:
        return "NO-TEST", "the runner found no run of this test"

    kills = []
    others = []
    for line in lines:
        match = FAIL_LINE.match(line.strip())
        if not match:
            continue
        reason = match.group(3)
        label = f"seed {match.group(2)}: {reason}"
        verdict = next((verdict for pattern, verdict in NOT_A_KILL if pattern.search(reason)), None)
        if verdict is None:
            kills.append(label)
        else:
            others.append((verdict, label))
    if kills:
        return "KILLED", kills[0]
    if others:
        return others[0]
    if result.returncode != 0:
        return "NO-RESULT", (result.stdout + result.stderr)[-400:]
    return "PASSED", ""


def apply_fault(row, work):
    """Write the row's new text over its old line in the copy; False if the line is gone."""
    target = work / row["file"]
    if not target.exists():
        return False
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved with edits above it; it is found again only if unique
        moved = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
        if len(moved) != 1:
            return False
        index = moved[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def run_one(row, design, reference, sim, build, args):
    if reference[row["test"]][0] != "PASSED":
        verdict, detail = reference[row["test"]]
        return row, "TEST-FAILS", f"{row['test']} fails without the fault ({verdict}: {detail})"

    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(ROOT / folder, work / folder, ignore=shutil.ignore_patterns("__pycache__"))

    if row["file"] not in design.sources(work):
        return row, "NOT-IN-DESIGN", f"{row['file']} is not in the {design.name}'s file lists"
    if not apply_fault(row, work):
        return row, "LINE-GONE", ""

    build_check = subprocess.run(design.build_command(), cwd=work, capture_output=True, text=True)
    if build_check.returncode != 0:
        return row, "NO-BUILD", (build_check.stdout + build_check.stderr)[-400:]

    verdict, detail = run_test(row["test"], design, work, sim, work / "build", args)
    if verdict == "PASSED":
        return row, "SURVIVED", ""
    return row, verdict, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--all", action="store_true", help="run every row, not only enabled units")
    parser.add_argument("--only", nargs="*", default=[], help="run only these mutant ids")
    parser.add_argument("--rollback-random-init", default="",
                        help="simulator words for the rollback unit's random initial state, "
                             "{seed} is replaced")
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
        missing = sorted(set(args.only) - {row["id"] for row in rows})
        if missing:
            sys.exit(f"no such mutant (or its unit is not enabled, see --all): {' '.join(missing)}")
    rollback_names = rollback_test_names()
    designs = {row["id"]: design_of(row["test"], rollback_names) for row in rows}

    # Each named test first runs on the RTL without a fault, so a test that already fails
    # never counts as a kill
    tests = sorted({(row["test"], designs[row["id"]].name) for row in rows})
    by_name = {FRAME.name: FRAME, ROLLBACK.name: ROLLBACK}
    reference = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = pool.map(
            lambda item: run_test(item[0], by_name[item[1]], ROOT, sim,
                                  build / "reference" / item[0], args), tests)
        for (test, _), result in zip(tests, results):
            reference[test] = result
            if result[0] != "PASSED":
                print(f"reference {test} {result[0]}: {result[1]}")

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, detail in pool.map(
                lambda row: run_one(row, designs[row["id"]], reference, sim, build, args), rows):
            note = f": {detail}" if verdict == "KILLED" else ""
            if verdict != "KILLED":
                if verdict == "SURVIVED" and row["id"] in equivalent:
                    note = f" (proved equivalent: {equivalent[row['id']]})"
                elif verdict == "SURVIVED" and row["id"] in waived:
                    note = f" (waived: {waived[row['id']]})"
                else:
                    failures += 1
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']} {verdict}{note}",
                  flush=True)
            if verdict not in ("KILLED", "SURVIVED"):
                print(detail)
    killed = len(rows) - failures
    print(f"{killed} killed, proved equivalent or waived, {failures} not killed, of {len(rows)} mutants")
    sys.exit(1 if failures or not rows else 0)


if __name__ == "__main__":
    main()

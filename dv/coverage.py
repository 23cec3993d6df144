#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points, measured with Verilator:
the frame over the top-level tests, or the rollback unit over its own tests."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_PLAN = ROOT / "doc" / "testplan.rst"
LIMIT = 90.0


class Unit:
    def __init__(self, name, lists, top, runner, folder, cover_file, group):
        self.name = name
        self.lists = lists
        self.top = top
        self.runner = runner
        self.exclusions = ROOT / folder / "coverage_exclusions.txt"
        self.holes = ROOT / folder / "coverage_holes.txt"
        self.cover_file = cover_file
        self.plan_point = re.compile(r"``(" + group + r"\.[a-z0-9_]+)``")
        self.hole = re.compile(r"^(" + group + r"\.[a-z0-9_]+\.\S+)\s+(\S.*)$")


# The rollback unit's tests bring its RTL through their own file list
UNITS = {
    "frame": Unit("frame", ["{rtl}", "dv/tb.f"], "pdl_frame_tb", "dv/run_tests.py", "dv",
                  "dv/tb/pdl_cover.sv", r"cg_[a-z0-9_]+"),
    "rollback": Unit("rollback", ["dv/rollback/rollback_tb.f"], "pdl_rb_tb",
                     "dv/rollback/run_tests.py", "dv/rollback", "dv/rollback/tb/pdl_rb_cover.svh",
                     r"rb_[a-z0-9_]+_cover"),
}
UNIT = UNITS["frame"]
VERDICT = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+) seed=(\d+)(.*)$")
POINT = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(\S+):(\d+)\s+(\S+)\s+(\S.*)$")


class Failure(Exception):
    pass


class Point:
    def __init__(self, fields, count):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.column = fields.get("n", "")
        self.kind = fields["t"]
        self.comment = fields.get("o", "")
        self.span = fields.get("S", fields["l"])
        self.name = fields.get("h", "")
        self.count = count
        self.excluded = None

    @property
    def key(self):
        if self.kind == "covergroup":
            return (self.file, self.name)
        return (self.file, self.line, self.column, self.kind, self.comment)


def need_tool(name):
    if shutil.which(name) is None:
        raise Failure(f"{name} is not on the PATH")


def read_exclusions():
    exclusions = []
    if not UNIT.exclusions.exists():
        raise Failure(f"{UNIT.exclusions.relative_to(ROOT)} is missing")
    for number, line in enumerate(UNIT.exclusions.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            raise Failure(f"{UNIT.exclusions.name}:{number}: expected 'FILE:LINE KIND REASON'")
        file, line_number, kind, reason = match.groups()
        exclusions.append({"file": file, "line": int(line_number), "kind": kind,
                           "reason": reason, "where": f"{UNIT.exclusions.name}:{number}", "used": 0})
    return exclusions


def read_plan():
    if not TEST_PLAN.exists():
        raise Failure(f"{TEST_PLAN.relative_to(ROOT)} is missing")
    points = set(UNIT.plan_point.findall(TEST_PLAN.read_text()))
    if not points:
        raise Failure(f"{TEST_PLAN.relative_to(ROOT)} names no cover point")
    return points


def read_holes():
    holes = {}
    if not UNIT.holes.exists():
        raise Failure(f"{UNIT.holes.relative_to(ROOT)} is missing")
    for number, line in enumerate(UNIT.holes.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = UNIT.hole.match(line)
        if not match:
            raise Failure(f"{UNIT.holes.name}:{number}: expected 'GROUP.POINT.BIN REASON'")
        holes[match.group(1)] = {"reason": match.group(2), "where": f"{UNIT.holes.name}:{number}"}
    return holes


def build(args, environment):
    # An empty run of the wrapper builds the binary and stops
    command = [args.sim]
    for file_list in UNIT.lists:
        command += ["-f", file_list.replace("{rtl}", args.rtl)]
    command += ["--top", UNIT.top]
    start = time.monotonic()
    result = subprocess.run(command, cwd=ROOT, env=dict(environment, VERILATOR_SIM_BUILD_ONLY="1"),
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    seconds = time.monotonic() - start
    if result.returncode != 0:
        sys.stdout.write(result.stdout)
        raise Failure(f"the Verilator build failed (exit code {result.returncode})")
    match = re.search(r"^VERILATOR_SIM_KEY=(\S+)$", result.stdout, re.MULTILINE)
    if not match:
        raise Failure("the Verilator wrapper did not name its build")

    # Every run uses this build, even if a source file changes meanwhile
    environment["VERILATOR_SIM_KEY"] = match.group(1)
    return seconds


def run_tests(args, environment, data):
    command = [sys.executable, str(ROOT / UNIT.runner), "--sim", args.sim,
               "--build", str(Path(args.build) / "runs"), "--jobs", str(args.jobs),
               "--filter", args.filter]
    if UNIT.name == "frame":
        command += ["--rtl", args.rtl]
    if args.random_init:
        command += ["--random-init", args.random_init]
    start = time.monotonic()
    process = subprocess.Popen(command, cwd=ROOT, env=environment, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True)
    runs = []
    for line in process.stdout:
        sys.stdout.write(line)
        match = VERDICT.match(line.strip())
        if match:
            verdict, name, seed, rest = match.groups()
            runs.append((verdict, name, int(seed), rest.lstrip(": ").strip()))
    process.wait()
    seconds = time.monotonic() - start
    if not runs:
        raise Failure(f"the test runner reported no run (exit code {process.returncode})")
    for verdict, name, seed, rest in runs:
        if verdict != "PASS" and not rest:
            raise Failure(f"{name} seed={seed} gave no reason for its failure")
    return runs, seconds


def merge(files, merged):
    need_tool("verilator_coverage")
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not merged.exists():
        sys.stdout.write(result.stdout)
        raise Failure(f"verilator_coverage could not merge the data (exit code {result.returncode})")


def read_points(merged):
    # Instances of one module share their source points, so counts are summed
    # and a point is covered when any instance reached it.
    points = {}
    for number, line in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.match(line)
        if not match:
            raise Failure(f"{merged.name}:{number}: line not understood")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                name, _, value = item.partition("\x02")
                fields[name] = value
        if not {"f", "l", "t"} <= fields.keys():
            raise Failure(f"{merged.name}:{number}: point without file, line or type")
        point = Point(fields, int(match.group(2)))
        if point.key in points:
            points[point.key].count += point.count
        else:
            points[point.key] = point
    return list(points.values())


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(points, exclusions, build_folder):
    rtl = [p for p in points if p.file.startswith("rtl/") and p.kind != "user"]
    if not rtl:
        raise Failure("the coverage data holds no point in rtl/")
    unknown = sorted({p.kind for p in rtl} - {"line", "branch"})
    if unknown:
        raise Failure(f"coverage points of unexpected type: {', '.join(unknown)}")

    # Exclusions
    for exclusion in exclusions:
        for point in rtl:
            if (point.file == exclusion["file"] and point.line == exclusion["line"]
                    and exclusion["kind"] in (point.comment, "*")):
                point.excluded = exclusion
                exclusion["used"] += 1
    stale = [e for e in exclusions if not e["used"]]
    for exclusion in stale:
        print(f"ERROR: {exclusion['where']} matches no coverage point "
              f"({exclusion['file']}:{exclusion['line']} {exclusion['kind']})")
    hit_excluded = [p for p in rtl if p.excluded and p.count]
    for point in hit_excluded:
        print(f"ERROR: excluded point was reached: {point.file}:{point.line} {point.comment} "
              f"({point.excluded['where']})")

    # Per-file table. Verilator files case items under its line points, and we
    # count them as branches too, next to the two outcomes of every if and ?:.
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for point in rtl:
        if point.excluded:
            continue
        kinds = [point.kind]
        if point.kind == "line" and point.comment == "case":
            kinds.append("branch")
        for kind in kinds:
            counts = table[point.file][kind]
            counts[1] += 1
            counts[0] += 1 if point.count else 0
    print()
    print(f"{'file':34} {'lines':>16} {'branches':>16}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for file in sorted(table):
        cells = []
        for kind in ("line", "branch"):
            hit, total = table[file][kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:4}/{total:<4} {percent(hit, total):5.1f}%")
        print(f"{file:34} {cells[0]:>16} {cells[1]:>16}")
    cells = [f"{h:4}/{t:<4} {percent(h, t):5.1f}%" for h, t in totals.values()]
    print(f"{'total':34} {cells[0]:>16} {cells[1]:>16}")
    excluded = sum(1 for p in rtl if p.excluded)
    print(f"{excluded} points excluded by {UNIT.exclusions.relative_to(ROOT)}")

    # Uncovered points, for writing tests
    missed = sorted((p for p in rtl if not p.excluded and not p.count),
                    key=lambda p: (p.file, p.line, p.column))
    listing = Path(build_folder) / "uncovered.txt"
    with open(listing, "w") as output:
        for point in missed:
            output.write(f"{point.file}:{point.line} {point.kind} {point.comment} "
                         f"lines {point.span}\n")
    print(f"{len(missed)} uncovered points listed in {listing}")

    lines = percent(*totals["line"])
    branches = percent(*totals["branch"])
    broken = bool(stale or hit_excluded)
    return lines, branches, broken


def report_plan(points, plan, holes, build_folder, per_test):
    bins = [p for p in points if p.kind == "covergroup" and p.file == UNIT.cover_file]
    if not bins:
        raise Failure(f"the coverage data holds no covergroup bin of {UNIT.cover_file}")
    by_point = defaultdict(list)
    for point in bins:
        group, _, rest = point.name.partition(".")
        name, _, bin_name = rest.partition(".")
        if not group or not name or not bin_name:
            raise Failure(f"covergroup bin without a group, point and bin name: {point.name}")
        by_point[f"{group}.{name}"].append(point)

    broken = False
    for name in sorted(plan - by_point.keys()):
        print(f"ERROR: cover point {name} of the test plan has no data")
        broken = True
    for name in sorted(by_point.keys() - plan):
        print(f"ERROR: cover point {name} is not in the test plan")
        broken = True
    names = {p.name for p in bins}
    for hole in sorted(holes.keys() - names):
        print(f"ERROR: {holes[hole]['where']} names no cover point bin ({hole})")
        broken = True

    # Per cover point table, then every bin that was not hit
    print()
    print(f"{'cover point':34} {'bins hit':>16}")
    hit_total = bin_total = 0
    for name in sorted(by_point):
        group = by_point[name]
        hit = sum(1 for p in group if p.count)
        hit_total += hit
        bin_total += len(group)
        print(f"{name:34} {hit:4}/{len(group):<4} {percent(hit, len(group)):5.1f}%")
    print(f"{'total':34} {hit_total:4}/{bin_total:<4} {percent(hit_total, bin_total):5.1f}%")

    unlisted = []
    for point in sorted(bins, key=lambda p: p.name):
        if point.count:
            if point.name in holes:
                print(f"NOTE: {point.name} is hit but listed in {holes[point.name]['where']}; "
                      f"the line can go")
            continue
        if point.name in holes:
            print(f"UNHIT {point.name} (known: {holes[point.name]['reason']})")
        else:
            print(f"UNHIT {point.name} (not listed in {UNIT.holes.relative_to(ROOT)})")
            unlisted.append(point.name)

    # Which passing runs hit each bin, for keeping the test plan's test column current
    listing = Path(build_folder) / "cover_points.txt"
    with open(listing, "w") as output:
        for point in sorted(bins, key=lambda p: p.name):
            tests = sorted(per_test.get(point.name, ()))
            output.write(f"{point.name} {point.count} {' '.join(tests)}\n")
    print(f"cover points and the runs that hit them listed in {listing}")
    return hit_total, bin_total, unlisted, broken


def hits_per_test(files):
    # Each run's own file names the bins it hit
    hits = defaultdict(set)
    for dat in files:
        test = dat.stem.rsplit("_s", 1)[0]
        for line in dat.read_text(errors="replace").splitlines():
            if "covergroup" not in line:
                continue
            match = POINT.match(line)
            if not match or match.group(2) == "0":
                continue
            fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01") if item)
            if fields.get("t") == "covergroup" and fields.get("f") == UNIT.cover_file:
                hits[fields.get("h", "")].add(test)
    return hits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default=str(ROOT / "tools" / "verilator_sim.sh"),
                        help="Verilator wrapper taking the simulator's words")
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--rtl", default="rtl/pdl_frame.f")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--unit", default="frame", choices=sorted(UNITS))
    parser.add_argument("--random-init", default="",
                        help="simulator words for a random initial state, {seed} is replaced")
    args = parser.parse_args()
    args.build = str(Path(args.build).resolve())
    global UNIT
    UNIT = UNITS[args.unit]

    data = Path(args.build) / "data"
    environment = dict(os.environ, VERILATOR_SIM_BUILD=str(Path(args.build) / "verilator"),
                       VERILATOR_SIM_COVERAGE=str(data))
    try:
        need_tool("verilator")
        need_tool("verilator_coverage")
        exclusions = read_exclusions()
        plan = read_plan()
        holes = read_holes()
        shutil.rmtree(data, ignore_errors=True)
        data.mkdir(parents=True)

        build_seconds = build(args, environment)
        print(f"build {build_seconds:.0f} s")
        runs, run_seconds = run_tests(args, environment, data)
        print(f"runs {run_seconds:.0f} s")

        # Only passing runs count
        files = []
        for verdict, name, seed, rest in runs:
            dat = data / f"{name}_s{seed}.dat"
            if verdict == "PASS":
                if not dat.exists():
                    raise Failure(f"{name} seed={seed} passed but wrote no coverage data")
                files.append(dat)
        not_counted = [f"{name} seed={seed}" for verdict, name, seed, _ in runs if verdict != "PASS"]
        print(f"{len(files)} passing runs counted, {len(not_counted)} failing runs left out")
        if not files:
            raise Failure("no passing run, so no coverage data")

        merged = Path(args.build) / "merged.dat"
        merge(files, merged)
        points = read_points(merged)
        lines, branches, broken = report(points, exclusions, args.build)
        hit, total, unlisted, plan_broken = report_plan(points, plan, holes, args.build,
                                                         hits_per_test(files))
    except Failure as error:
        print(f"ERROR: {error}")
        print(f"COVERAGE lines=0.0% branches=0.0% limit={LIMIT:.0f}% FAIL")
        print("COVER POINTS hit=0 of 0 FAIL")
        return 1

    passed = lines >= LIMIT and branches >= LIMIT and not broken
    print(f"COVERAGE lines={lines:.1f}% branches={branches:.1f}% limit={LIMIT:.0f}% "
          f"{'PASS' if passed else 'FAIL'}")
    plan_passed = not unlisted and not plan_broken
    print(f"COVER POINTS hit={hit} of {total}, {total - hit - len(unlisted)} known holes, "
          f"{len(unlisted)} unlisted {'PASS' if plan_passed else 'FAIL'}")
    return 0 if passed and plan_passed else 1


if __name__ == "__main__":
    sys.exit(main())

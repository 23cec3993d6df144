#!/usr/bin/env python3
"""Run the rollback unit's tests through the simulator wrapper and summarize them."""

import argparse
import concurrent.futures
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "rollback"
TEST_LIST = HERE / "tests.list"
KNOWN_LIST = HERE / "known_issues.txt"
FILE_LIST = "dv/rollback/rollback_tb.f"
TOP = "pdl_rb_tb"
RESULT = re.compile(r"^TEST (PASSED|FAILED) (\S+)(?:: (.*))?$")
TARGET = re.compile(r"^TARGET (\S+) cycles=(\S+) limit=(\S+) (PASS|FAIL)$")
COVER = re.compile(r"^COVER (\S+) (\S+)$")


class Run:
    def __init__(self, name, seed, plusargs, random_init, timeout):
        self.name = name
        self.seed = seed
        self.plusargs = plusargs
        self.random_init = random_init
        self.timeout = timeout
        self.verdict = "FAIL"
        self.reason = ""
        self.seconds = 0.0
        self.targets = []
        self.cover = []

    @property
    def label(self):
        return f"{self.name} seed={self.seed}"


def read_tests():
    runs = []
    for number, line in enumerate(TEST_LIST.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        name, seeds, plusargs, random_init, timeout = words[0], [1], [], False, 900
        for word in words[1:]:
            if word.startswith("seeds="):
                seeds = [int(value) for value in word[6:].split(",")]
            elif word.startswith("+"):
                plusargs.append(word)
            elif word == "randinit":
                random_init = True
            elif word.startswith("timeout="):
                timeout = int(word[8:])
            else:
                sys.exit(f"{TEST_LIST}:{number}: unknown word '{word}'")
        for seed in seeds:
            runs.append(Run(name, seed, plusargs, random_init, timeout))
    return runs


def read_known():
    known = {}
    if KNOWN_LIST.exists():
        for line in KNOWN_LIST.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_one(run, args):
    folder = Path(args.build).resolve() / f"{run.name}_s{run.seed}"
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "sim.log"
    command = [args.sim, "-f", FILE_LIST, "--top", TOP, "--seed", str(run.seed),
               f"+TEST={run.name}", f"+SEED={run.seed}"] + run.plusargs
    if run.random_init:
        if not args.random_init:
            run.reason = "random initial state asked for, but no simulator words were given"
            return run
        command += shlex.split(args.random_init.replace("{seed}", str(run.seed)))
    start = time.monotonic()
    try:
        with open(log, "w") as output:
            result = subprocess.run(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=run.timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        run.seconds = time.monotonic() - start
        run.reason = f"wall-clock time-out after {run.timeout} s"
        return run
    except OSError as error:
        run.reason = f"could not start the simulator: {error}"
        return run
    run.seconds = time.monotonic() - start

    final = None
    for line in log.read_text(errors="replace").splitlines():
        line = line.strip()
        if RESULT.match(line):
            final = RESULT.match(line)
        if TARGET.match(line):
            run.targets.append(line)
        if COVER.match(line):
            run.cover.append(line)
    if final is None:
        run.reason = f"no result line (exit code {code})"
    elif final.group(2) != run.name:
        run.reason = f"result line names {final.group(2)}"
    elif final.group(1) == "FAILED":
        run.reason = final.group(3) or "failed"
    elif code != 0:
        run.reason = f"exit code {code} after a passing result line"
    else:
        run.verdict = "PASS"
    return run


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default=str(ROOT / "tools" / "sim.sh"),
                        help="simulator wrapper taking the simulator's own words")
    parser.add_argument("--build", default=str(ROOT / "build" / "rollback"),
                        help="folder for the logs of every run")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--list", action="store_true", help="list the runs and stop")
    parser.add_argument("--no-known", action="store_true",
                        help="count failures of known issues as failures")
    parser.add_argument("--random-init", default="",
                        help="simulator words for a random initial state, {seed} is replaced")
    args = parser.parse_args()
    args.sim = str(Path(args.sim).resolve())

    runs = [run for run in read_tests() if re.search(args.filter, run.name)]
    if args.list:
        for run in runs:
            print(run.label)
        return 0
    known = {} if args.no_known else read_known()
    unknown_known = sorted(set(known) - {run.name for run in read_tests()})
    for name in unknown_known:
        print(f"FAIL  known issue {name} names no test in the list")

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for run in pool.map(lambda item: run_one(item, args), runs):
            if run.verdict == "PASS":
                passed += 1
                note = " (listed as a known issue)" if run.name in known else ""
                print(f"PASS  {run.label} {run.seconds:.1f} s{note}", flush=True)
            elif run.name in known:
                expected += 1
                print(f"KNOWN {run.label}: {run.reason} [{known[run.name]}]", flush=True)
            else:
                failed += 1
                print(f"FAIL  {run.label}: {run.reason}", flush=True)
            for line in run.targets + run.cover:
                print(f"      {line}", flush=True)
    failed += len(unknown_known)

    if expected:
        print(f"{expected} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not runs else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Run the unit testbenches through the simulator wrapper and summarize them."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNIT_LIST = ROOT / "dv" / "unit" / "units.list"
SUMMARY = re.compile(r"(\d+) passed, (\d+) failed\s*$")


def read_units():
    runs = []
    for number, line in enumerate(UNIT_LIST.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        name, seeds, *words = line.split()
        if not seeds.startswith("seeds="):
            sys.exit(f"{UNIT_LIST}:{number}: seeds= expected after the name")
        for seed in seeds[6:].split(","):
            runs.append((name, int(seed), words))
    return runs


def run_one(name, seed, words, args):
    build = Path(args.build).resolve() / f"{name}_s{seed}"
    build.mkdir(parents=True, exist_ok=True)
    log = build / "sim.log"
    words = [word.replace("$BUILD", str(build)).replace("$SEED", str(seed)) for word in words]
    scripts = [word[1:] for word in words if word.startswith("@")]
    words = [word for word in words if not word.startswith("@")]
    with log.open("w") as handle:
        for script in scripts:
            if subprocess.run([str(ROOT / script), str(build)], cwd=ROOT, stdout=handle,
                              stderr=subprocess.STDOUT).returncode != 0:
                return name, seed, False, f"{script} failed"
        try:
            code = subprocess.run([args.sim, *words, "--seed", str(seed)], cwd=ROOT, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            return name, seed, False, "wall-clock time-out"
    lines = [line for line in log.read_text(errors="replace").splitlines() if line.strip()]
    match = SUMMARY.search(lines[-1]) if lines else None
    if code != 0:
        return name, seed, False, f"exit code {code}"
    if not match:
        return name, seed, False, "no summary line"
    if int(match.group(1)) == 0 or int(match.group(2)) != 0:
        return name, seed, False, lines[-1]
    return name, seed, True, lines[-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default=str(ROOT / "tools" / "sim.sh"))
    parser.add_argument("--build", default=str(ROOT / "build" / "unit"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--filter", default="")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    args.sim = str(Path(args.sim).resolve())

    runs = [run for run in read_units() if re.search(args.filter, run[0])]
    if args.list:
        for name, seed, _ in runs:
            print(f"{name} seed={seed}")
        return
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, name, seed, words, args) for name, seed, words in runs]
        for future in futures:
            name, seed, ok, detail = future.result()
            print(f"{'PASS' if ok else 'FAIL'} {name} seed={seed}: {detail}")
            passed += ok
            failed += not ok
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed or not runs else 0)


if __name__ == "__main__":
    main()

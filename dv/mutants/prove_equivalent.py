#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the RTL, module by module.

The module that holds the mutated line is compared, before and after the fault, with every
other file of its design (the frame, or the rollback unit with its macro model) read
alongside. A module without registers is proved whole by SAT on a flat miter of the two
versions, because eqy's partitions of a large next-state function cut it at internal
variables whose two sides it cannot match. Other modules go through eqy. A pass is recorded
in equivalent.txt by hand, with the reasoning; this script only runs the proof.
"""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"


def frame_sources(file_list):
    sources = []
    for line in (ROOT / file_list).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#") or line.startswith("//"):
            continue
        if line.startswith("-f "):
            sources += frame_sources(line[3:].strip())
        else:
            sources.append(line)
    return sources


def prove_combinational(row, module, sources, work):
    """SAT on a flat miter of the two versions; every output must agree for every input."""
    steps = []
    for side in ("gold", "gate"):
        files = " ".join(f"{side}/{Path(source).name}" for source in sources)
        steps += [f"read_slang {files} --top {module}", f"prep -top {module}",
                  f"rename {module} {side}", f"design -stash {side}"]
    steps += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter",
              "hierarchy -top miter", "flatten", "opt -fast",
              "sat -verify -prove-asserts miter"]
    (work / "proof.ys").write_text("\n".join(steps) + "\n")
    result = subprocess.run(["yosys", "-q", "-s", "proof.ys"], cwd=work, capture_output=True,
                            text=True)
    print(result.stdout[-600:] + result.stderr[-600:])
    verdict = "proved equivalent" if result.returncode == 0 else "not proved"
    print(f"{row['id']} {module}: {verdict} (flat miter)")
    return result.returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--build", default=str(ROOT / "build" / "equivalence"))
    args = parser.parse_args()

    with (HERE / "mutants.tsv").open() as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    row = next((row for row in rows if row["id"] == args.mutant), None)
    if row is None:
        sys.exit(f"no mutant {args.mutant}")

    work = Path(args.build).resolve() / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    (work / "gold").mkdir(parents=True)
    (work / "gate").mkdir(parents=True)
    sources = frame_sources("rtl/pdl_frame.f")
    if row["file"] not in sources:
        sources = frame_sources("rtl/pdl_rollback.f") + frame_sources("dv/macros/macros.f")
    if row["file"] not in sources:
        sys.exit(f"{row['id']}: {row['file']} is in no design's file list")
    for source in sources:
        shutil.copy(ROOT / source, work / "gold")
        shutil.copy(ROOT / source, work / "gate")

    target = work / "gate" / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    found = [int(row["line"]) - 1]
    if found[0] >= len(lines) or lines[found[0]].strip() != row["old"]:
        found = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
    if len(found) != 1:
        sys.exit(f"{row['id']}: line not found once in {row['file']}")
    line = lines[found[0]]
    lines[found[0]] = line[: len(line) - len(line.lstrip())] + row["new"] + "\n"
    target.write_text("".join(lines))

    module = re.search(r"^module\s+(\w+)", target.read_text(), re.MULTILINE).group(1)
    if not re.search(r"\balways_ff\b", target.read_text()):
        sys.exit(prove_combinational(row, module, sources, work))
    (work / "proof.eqy").write_text(
        f"[gold]\nread_slang {' '.join('gold/' + Path(s).name for s in sources)} --top {module}\n"
        f"prep -top {module}\n\n"
        f"[gate]\nread_slang {' '.join('gate/' + Path(s).name for s in sources)} --top {module}\n"
        f"prep -top {module}\n\n"
        "[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n"
    )
    result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=work, capture_output=True, text=True)
    print(result.stdout[-600:])
    verdict = "proved equivalent" if result.returncode == 0 else "not proved"
    print(f"{row['id']} {module}: {verdict}")
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Read the layout reports of every unit, print one results row each and fail on any miss."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
UNITS = ROOT / "syn" / "pnr" / "units.txt"
CORNERS = ("WC", "BC")
SUMMARY_KEYS = ["design", "cells", "area", "nets", "routed_nets"] + [
    f"{check}_{corner}" for corner in CORNERS for check in ("setup", "tns", "hold")]
VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)


class Missing(Exception):
    pass


def read_units():
    units = []
    for line in UNITS.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            words = line.split()
            units.append((words[0], words[1]))
    return units


def need(path):
    if not path.is_file():
        raise Missing(f"missing {path.relative_to(ROOT) if path.is_relative_to(ROOT) else path}")
    return path.read_text(errors="replace")


def read_summary(path):
    values = {}
    ended = False
    for number, line in enumerate(need(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words == ["end"]:
            ended = True
            continue
        if len(words) != 2 or words[0] not in SUMMARY_KEYS or words[0] in values:
            raise Missing(f"{path.name}:{number}: unparsed line '{line}'")
        values[words[0]] = words[1]
    if not ended:
        raise Missing(f"{path.name}: cut off before its end line")
    absent = [key for key in SUMMARY_KEYS if key not in values]
    if absent:
        raise Missing(f"{path.name}: no {', '.join(absent)}")
    return values


def read_drc(log, report):
    counts = VIOLATIONS.findall(need(log))
    if not counts:
        raise Missing(f"{log.name}: no count of router violations")
    count = int(counts[-1])
    text = need(report)
    entries = sum(1 for line in text.splitlines() if DRC_ENTRY.match(line))
    if text.strip() and entries == 0:
        raise Missing(f"{report.name}: violations in a form that is not read")
    if entries and entries != count:
        raise Missing(f"{report.name}: {entries} entries against {count} in the router log")
    return count


def read_words(path):
    values = {}
    for number, line in enumerate(need(path).splitlines(), 1):
        words = line.split()
        if len(words) != 2 or not re.fullmatch(r"-?\d+", words[1]):
            raise Missing(f"{path.name}:{number}: unparsed line '{line}'")
        values[words[0]] = int(words[1])
    return values


def unit_row(build, unit, top):
    base = build / unit
    reports = base / "flow" / "reports" / "asap7" / top / "base"
    logs = base / "flow" / "logs" / "asap7" / top / "base"
    summary = read_summary(reports / "6_unit_summary.rpt")
    if summary["design"] != top:
        raise Missing(f"summary names {summary['design']}, not {top}")
    drc = read_drc(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    equiv = read_words(base / "equiv" / "result.txt")
    if "equiv_exit" not in equiv or "equiv_seconds" not in equiv:
        raise Missing("equivalence result without its exit code or time")
    seconds = read_words(base / "synth" / "time.txt").get("synth_seconds", 0)
    seconds += read_words(base / "flow" / "time.txt").get("layout_seconds", 0)
    seconds += equiv["equiv_seconds"]

    slacks = {key: float(summary[key]) for key in SUMMARY_KEYS if key[:5] in ("setup", "hold_")}
    nets, routed = int(summary["nets"]), int(summary["routed_nets"])
    misses = [f"{key} {value:.1f} ps" for key, value in slacks.items() if value < 0]
    if drc:
        misses.append(f"{drc} router violations")
    if routed != nets:
        misses.append(f"{nets - routed} nets unrouted")
    if equiv["equiv_exit"] != 0:
        misses.append(f"equivalence exit {equiv['equiv_exit']}")
    row = [unit, summary["cells"], summary["area"]]
    row += [f"{float(summary[f'{check}_{corner}']):.1f}" for corner in CORNERS
            for check in ("setup", "tns", "hold")]
    row += [str(drc), f"{routed}/{nets}",
            "equal" if equiv["equiv_exit"] == 0 else f"exit {equiv['equiv_exit']}",
            f"{seconds / 60:.1f}"]
    return row, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "pnr"))
    args = parser.parse_args()
    build = Path(args.build).resolve()

    header = ["unit", "cells", "area_um2", "setup_WC", "tns_WC", "hold_WC", "setup_BC",
              "tns_BC", "hold_BC",
              "drc", "routed", "equivalence", "minutes"]
    print("  ".join(f"{word:>11}" for word in header))
    failed = 0
    for unit, top in read_units():
        try:
            row, misses = unit_row(build, unit, top)
        except Missing as error:
            print(f"{unit:>11}  not measured: {error}")
            failed += 1
            continue
        print("  ".join(f"{word:>11}" for word in row))
        if misses:
            print(f"{'':>11}  miss: {', '.join(misses)}")
            failed += 1
    print(f"{failed} of {len(read_units())} units missed or were not measured" if failed
          else "every unit met")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

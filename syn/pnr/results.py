#!/usr/bin/env python3
"""Read the reports of the frame layout, print its figures and fail on any miss."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DESIGN = "pdl_frame"
CORNERS = ("WC", "BC")
SUMMARY_KEYS = ["design", "cells", "area", "core_area", "utilisation", "nets", "routed_nets"] + [
    f"{check}_{corner}" for corner in CORNERS for check in ("setup", "tns", "hold")]
VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)
TIMES = {"synth": "synth_seconds", "flow": "layout_seconds"}


class Missing(Exception):
    pass


def need(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    return path.read_text(errors="replace")


def read_summary(path):
    values = {}
    ended = False
    for number, line in enumerate(need(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words == ["end"] and not ended:
            ended = True
            continue
        if ended or len(words) != 2 or words[0] not in SUMMARY_KEYS or words[0] in values:
            raise Missing(f"{path.name}:{number}: unparsed line '{line}'")
        values[words[0]] = words[1]
    if not ended:
        raise Missing(f"{path.name}: cut off before its end line")
    absent = [key for key in SUMMARY_KEYS if key not in values]
    if absent:
        raise Missing(f"{path.name}: no {', '.join(absent)}")
    if values["design"] != DESIGN:
        raise Missing(f"{path.name} names {values['design']}, not {DESIGN}")
    for key in SUMMARY_KEYS[1:]:
        try:
            float(values[key])
        except ValueError:
            raise Missing(f"{path.name}: {key} is not a number: {values[key]}") from None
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
        if len(words) != 2 or not re.fullmatch(r"-?\d+", words[1]) or words[0] in values:
            raise Missing(f"{path.name}:{number}: unparsed line '{line}'")
        values[words[0]] = int(words[1])
    return values


def read_worst_path(report):
    """Start, end and slack of the path with the least slack in a report_checks report."""
    paths = need(report).split("Startpoint: ")[1:]
    if not paths:
        raise Missing(f"{report.name}: no paths")
    found = []
    for text in paths:
        end = re.search(r"^Endpoint: (\S+)", text, re.MULTILINE)
        slack = re.search(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((?:MET|VIOLATED)\)", text, re.MULTILINE)
        if not (end and slack):
            raise Missing(f"{report.name}: a path without its end or slack")
        found.append((float(slack.group(1)), text.split()[0], end.group(1)))
    slack, start, end = min(found)
    return start, end, slack


def read_port_clock(sdc):
    """Count the port delays of the final constraints, which must all use the reference pin."""
    delays = [line for line in need(sdc).splitlines()
              if line.startswith(("set_input_delay", "set_output_delay"))]
    if not delays:
        raise Missing(f"{sdc.name}: no port delays")
    stray = [line for line in delays if "-reference_pin" not in line]
    if stray:
        raise Missing(f"{sdc.name}: {len(stray)} port delays without the reference pin, "
                      f"first '{stray[0]}'")
    return len(delays)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "pnr"))
    args = parser.parse_args()
    build = Path(args.build).resolve()
    reports = build / "flow" / "reports" / "asap7" / DESIGN / "base"
    logs = build / "flow" / "logs" / "asap7" / DESIGN / "base"
    results = build / "flow" / "results" / "asap7" / DESIGN / "base"

    try:
        summary = read_summary(reports / "6_layout_summary.rpt")
        port_delays = read_port_clock(results / "6_final.sdc")
        drc = read_drc(logs / "5_2_route.log", reports / "5_route_drc.rpt")
        minutes = {}
        for step, key in TIMES.items():
            values = read_words(build / step / "time.txt")
            if key not in values:
                raise Missing(f"{step}/time.txt: no {key}")
            minutes[step] = values[key] / 60
        equiv = read_words(build / "equiv" / "result.txt")
        if "equiv_exit" not in equiv or "equiv_seconds" not in equiv:
            raise Missing("equivalence result without its exit code or time")
        minutes["equiv"] = equiv["equiv_seconds"] / 60
        worst = {}
        for corner in CORNERS:
            for check in ("setup", "hold"):
                worst[check, corner] = read_worst_path(reports / f"6_layout_{check}_{corner}.rpt")
    except Missing as error:
        print(f"layout not measured: {error}", file=sys.stderr)
        return 1

    nets, routed = int(summary["nets"]), int(summary["routed_nets"])
    rows = [
        ("cells", f"{int(summary['cells']):,}"),
        ("area (um2)", f"{float(summary['area']):,.1f}"),
        ("utilisation (%)", f"{float(summary['utilisation']):.1f}"),
    ]
    for corner in CORNERS:
        rows += [
            (f"setup slack {corner} (ps)", f"{float(summary[f'setup_{corner}']):.1f}"),
            (f"setup TNS {corner} (ps)", f"{float(summary[f'tns_{corner}']):.1f}"),
            (f"hold slack {corner} (ps)", f"{float(summary[f'hold_{corner}']):.1f}"),
        ]
    rows += [
        ("port delays on the tree", f"{port_delays:,}"),
        ("router DRC violations", str(drc)),
        ("routed nets", f"{routed:,} of {nets:,}"),
        ("equivalence", "proved" if equiv["equiv_exit"] == 0 else f"exit {equiv['equiv_exit']}"),
        ("synthesis (min)", f"{minutes['synth']:.1f}"),
        ("layout (min)", f"{minutes['flow']:.1f}"),
        ("equivalence (min)", f"{minutes['equiv']:.1f}"),
    ]
    for name, value in rows:
        print(f"{name:<24}{value:>20}")
    for (check, corner), (start, end, slack) in worst.items():
        print(f"worst {check} {corner}: {slack:.1f} ps from {start} to {end}")

    misses = [f"{key} {float(summary[key]):.1f} ps" for key in SUMMARY_KEYS
              if key.split("_")[0] in ("setup", "hold") and float(summary[key]) < 0]
    if drc:
        misses.append(f"{drc} router violations")
    if routed != nets:
        misses.append(f"{nets - routed} nets unrouted")
    if equiv["equiv_exit"] != 0:
        misses.append(f"equivalence exit {equiv['equiv_exit']}")
    if misses:
        print(f"layout missed: {', '.join(misses)}", file=sys.stderr)
        return 1
    print("layout met at both corners")
    return 0


if __name__ == "__main__":
    sys.exit(main())

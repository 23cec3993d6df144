#!/usr/bin/env python3
"""Fail make synth on negative setup slack, or when a timing summary is missing or unreadable.

Hold is reported, not checked: before the clock tree and hold repair of the layout the
ideal-clock hold figures are expected to be negative.
"""
import argparse
import math
import pathlib
import sys

REQUIRED = ("setup_worst_slack_ps", "setup_total_negative_slack_ps")
HOLD = ("hold_worst_slack_ps", "hold_total_negative_slack_ps")


def read_summary(path):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split()
        if len(words) != 2:
            raise ValueError(f"{path}:{number}: unparsed line: {line}")
        values[words[0]] = words[1]
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("summary", type=pathlib.Path, help="timing_summary.txt of the synthesis run")
    parser.add_argument("--report", type=pathlib.Path, action="append", default=[],
                        help="report that must exist and be non-empty")
    parser.add_argument("--hold", type=pathlib.Path, help="hold_summary.txt, read and printed")
    args = parser.parse_args()

    failures = []
    for report in args.report:
        if not report.is_file() or report.stat().st_size == 0:
            failures.append(f"missing or empty report {report}")
    if not args.summary.is_file():
        failures.append(f"missing timing summary {args.summary}")
        values = {}
    else:
        try:
            values = read_summary(args.summary)
        except ValueError as error:
            failures.append(str(error))
            values = {}

    for key in REQUIRED:
        if key not in values:
            failures.append(f"{args.summary}: no {key}")
            continue
        try:
            value = float(values[key])
        except ValueError:
            failures.append(f"{args.summary}: {key} is not a number: {values[key]}")
            continue
        if math.isnan(value):
            failures.append(f"{args.summary}: {key} is not a number")
        elif value < 0:
            failures.append(f"negative setup slack: {key} {value:.1f} ps")

    hold = {}
    if args.hold:
        try:
            hold = read_summary(args.hold)
            for key in HOLD:
                float(hold[key])
        except (OSError, ValueError, KeyError) as error:
            failures.append(f"hold summary {args.hold} unreadable: {error}")

    if failures:
        for failure in failures:
            print(f"timing check FAILED: {failure}", file=sys.stderr)
        return 1
    print(f"timing check passed: setup worst slack {float(values[REQUIRED[0]]):.1f} ps, "
          f"total negative slack {float(values[REQUIRED[1]]):.1f} ps")
    if hold:
        print(f"hold, reported only: worst slack {float(hold[HOLD[0]]):.1f} ps, "
              f"total negative slack {float(hold[HOLD[1]]):.1f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())

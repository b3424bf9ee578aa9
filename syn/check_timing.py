#!/usr/bin/env python3
"""Synthesis timing summary check."""

import argparse
import pathlib
import re
import sys

TITLE = re.compile(r"Synthesis timing, corner (\w+), clk (\d+) ps$")
TOTALS = re.compile(r"Endpoints (\d+), worst slack (-?\d+) ps, total negative slack (-?\d+) ps$")
HEADER = re.compile(r"unit\s+failing\s+slack_ps\s+worst path$")
UNTIMED = re.compile(r"(\w+)\s+-\s+-$")
TIMED = re.compile(r"(\w+)\s+(\d+)\s+(-?\d+)\s+(\S.* -> \S.*)$")


def check(path, clock_ps):
    """Return the problems found in one summary, an empty list when it passes."""
    if not path.is_file():
        return [f"{path}: summary missing"]
    lines = path.read_text().splitlines()
    if len(lines) < 5:
        return [f"{path}: {len(lines)} lines, too short for a summary"]
    problems = []

    # Title and totals
    title = TITLE.match(lines[0])
    totals = TOTALS.match(lines[1])
    if not title:
        problems.append(f"{path}:1: cannot parse: {lines[0]}")
    elif int(title.group(2)) != clock_ps:
        problems.append(f"{path}:1: clk period {title.group(2)} ps, expected {clock_ps} ps")
    if not totals:
        problems.append(f"{path}:2: cannot parse: {lines[1]}")
    else:
        endpoints, worst, total = (int(value) for value in totals.groups())
        print(f"check-timing: {path.parts[-3]}: {endpoints} endpoints, worst slack {worst} ps, "
              f"total negative slack {total} ps", flush=True)
        if endpoints == 0:
            problems.append(f"{path}:2: no endpoint timed")
        if worst < 0 or total < 0:
            problems.append(f"{path}:2: negative slack")
    if lines[2].strip():
        problems.append(f"{path}:3: expected a blank line: {lines[2]}")
    if not HEADER.match(lines[3]):
        problems.append(f"{path}:4: cannot parse: {lines[3]}")

    # One row per unit
    timed_units = 0
    for number, line in enumerate(lines[4:], start=5):
        if UNTIMED.match(line):
            continue
        row = TIMED.match(line)
        if not row:
            problems.append(f"{path}:{number}: cannot parse: {line}")
            continue
        unit, failing, slack = row.group(1), int(row.group(2)), int(row.group(3))
        timed_units += 1
        print(f"check-timing:   {unit}: {failing} failing endpoints, worst slack {slack} ps",
              flush=True)
        if failing > 0 or slack < 0:
            problems.append(f"{path}:{number}: {unit} fails timing, {failing} endpoints, "
                            f"worst slack {slack} ps")
    if timed_units == 0:
        problems.append(f"{path}: no timed unit")
    return problems


def main():
    parser = argparse.ArgumentParser(description="Fail on a missing, unreadable or failing "
                                     "synthesis timing summary")
    parser.add_argument("--clock-ps", type=int, required=True, help="expected clk period")
    parser.add_argument("summaries", nargs="+", type=pathlib.Path)
    args = parser.parse_args()

    problems = []
    for summary in args.summaries:
        problems += check(summary, args.clock_ps)
    for problem in problems:
        print(f"check-timing: {problem}", flush=True)
    if problems:
        sys.exit(1)
    print(f"check-timing: pass, {len(args.summaries)} of {len(args.summaries)} summaries", flush=True)


if __name__ == "__main__":
    main()

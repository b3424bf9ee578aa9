#!/usr/bin/env python3
"""Layout report check."""

import argparse
import json
import pathlib
import re
import sys

TITLE = re.compile(r"Final timing by corner, clk (\d+(?:\.\d+)?) ps$")
ROW = re.compile(r"corner (\w+) (setup|hold) endpoints (\d+) failing (\d+) worst (-?\d+\.\d+|-)$")
CROSSINGS_NONE = "Clock crossings none"
CROSSINGS_TITLE = re.compile(r"Clock crossings, bound (\d+) ps$")
CROSSING = re.compile(r"crossing (\w+) to (\w+) corner (\w+) (setup|hold) endpoints (\d+) "
                      r"failing (\d+) worst (-?\d+\.\d+|-)$")
SYNCHRONIZER = re.compile(r"synchronizer (\w+) cells (\d+) timed (\d+)$")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
DIRECTIONS = (("clk", "pclk"), ("pclk", "clk"))
SYNCHRONIZERS = ("acknowledge", "running", "core_reset", "request")

# Designs with both clocks, whose report must bound the crossings
TWO_CLOCK_DESIGNS = ("afa_csr_", "afa_top_")


def read_json(path, problems):
    """Return the metrics of one flow step, or None with a problem noted."""
    if not path.is_file():
        problems.append(f"{path}: missing")
        return None
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        problems.append(f"{path}: cannot parse: {error}")
        return None


def metric(metrics, key, path, problems):
    """Return one metric, or None with a problem noted."""
    if metrics is None:
        return None
    if key not in metrics:
        problems.append(f"{path}: no {key}")
        return None
    return metrics[key]


def check(work, design, clock_ps):
    """Return the problems of one design's layout, an empty list when it passes."""
    logs = work / "logs" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"
    problems = []

    # Routing and router DRC
    route_path = logs / "5_2_route.json"
    route = read_json(route_path, problems)
    drc = metric(route, "detailedroute__route__drc_errors", route_path, problems)
    if drc is not None and drc != 0:
        problems.append(f"{design}: {drc} router DRC violations")
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        problems.append(f"{route_log}: missing")
    elif "Design has unrouted nets" in route_log.read_text(errors="replace"):
        problems.append(f"{design}: unrouted nets")

    # Size
    final_path = logs / "6_report.json"
    final = read_json(final_path, problems)
    cells = metric(final, "finish__design__instance__count", final_path, problems)
    area = metric(final, "finish__design__instance__area", final_path, problems)

    # Slack of each corner
    corners_path = reports / "6_corners.rpt"
    seen = {}
    crossings = {}
    synchronizers = {}
    if not corners_path.is_file():
        problems.append(f"{corners_path}: missing")
    else:
        lines = corners_path.read_text().splitlines()
        title = TITLE.match(lines[0]) if lines else None
        if not title:
            problems.append(f"{corners_path}:1: cannot parse")
        elif round(float(title.group(1))) != clock_ps:
            problems.append(f"{corners_path}:1: clk period {title.group(1)} ps, "
                            f"expected {clock_ps} ps")
        crossings_title = None
        for number, line in enumerate(lines[1:], start=2):
            row = ROW.match(line)
            crossing = CROSSING.match(line)
            synchronizer = SYNCHRONIZER.match(line)
            if line == CROSSINGS_NONE or CROSSINGS_TITLE.match(line):
                crossings_title = line
            elif row and crossings_title is None:
                corner, kind, endpoints, failing, worst = row.groups()
                seen[(corner, kind)] = (int(endpoints), int(failing), worst)
            elif crossing and crossings_title is not None:
                source, target, corner, kind, endpoints, failing, worst = crossing.groups()
                crossings[(source, target, corner, kind)] = (int(endpoints), int(failing), worst)
            elif synchronizer and crossings_title is not None:
                name, count, timed = synchronizer.groups()
                synchronizers[name] = (int(count), int(timed))
            else:
                problems.append(f"{corners_path}:{number}: cannot parse: {line}")
        for corner in CORNERS:
            for kind in CHECKS:
                if (corner, kind) not in seen:
                    problems.append(f"{corners_path}: no {corner} {kind} row")
                    continue
                endpoints, failing, worst = seen[(corner, kind)]
                if endpoints == 0 or worst == "-":
                    problems.append(f"{design}: no {corner} {kind} endpoint timed")
                elif failing or float(worst) < 0:
                    problems.append(f"{design}: {corner} {kind} worst {worst} ps, "
                                    f"{failing} failing endpoints")
        problems += check_crossings(design, corners_path, clock_ps, crossings_title, crossings,
                                    synchronizers)

    slack = ", ".join(f"{corner} {kind} {seen[(corner, kind)][2]} ps"
                      for corner in CORNERS for kind in ("setup", "hold")
                      if (corner, kind) in seen)
    print(f"check-pnr: {design}: cells {cells}, area {area} um2, router DRC {drc}, {slack}",
          flush=True)
    for (source, target, corner, kind), (endpoints, failing, worst) in crossings.items():
        print(f"check-pnr: {design}: crossing {source} to {target} {corner} {kind}, "
              f"{endpoints} endpoints, worst {worst} ps", flush=True)
    for name, (count, timed) in synchronizers.items():
        print(f"check-pnr: {design}: synchronizer {name} input untimed on {count - timed} of "
              f"{count} cells", flush=True)
    return problems


def check_crossings(design, path, clock_ps, title, crossings, synchronizers):
    """Return the problems of the clock crossing section of one corner report."""
    if title is None:
        return [f"{path}: no clock crossing section"]
    if not design.startswith(TWO_CLOCK_DESIGNS):
        if title != CROSSINGS_NONE or crossings or synchronizers:
            return [f"{path}: clock crossings reported for a design with one clock"]
        return []
    if title == CROSSINGS_NONE:
        return [f"{path}: no clock crossing bound for a design with two clocks"]

    # Bound of one clk period, met in both directions at both corners
    problems = []
    bound = int(CROSSINGS_TITLE.match(title).group(1))
    if bound != clock_ps:
        problems.append(f"{path}: crossing bound {bound} ps, expected {clock_ps} ps")
    for source, target in DIRECTIONS:
        for corner in CORNERS:
            for kind in CHECKS:
                key = (source, target, corner, kind)
                if key not in crossings:
                    problems.append(f"{path}: no crossing {source} to {target} {corner} {kind} row")
                    continue
                endpoints, failing, worst = crossings[key]
                if endpoints == 0 or worst == "-":
                    problems.append(f"{design}: no crossing {source} to {target} endpoint timed "
                                    f"at {corner} {kind}")
                elif failing or float(worst) < 0:
                    problems.append(f"{design}: crossing {source} to {target} {corner} {kind} "
                                    f"worst {worst} ps, {failing} failing endpoints")

    # Synchronizer inputs found and left untimed
    for name in SYNCHRONIZERS:
        if name not in synchronizers:
            problems.append(f"{path}: no synchronizer {name} row")
            continue
        count, timed = synchronizers[name]
        if count == 0:
            problems.append(f"{design}: no synchronizer {name} cell found")
        elif timed:
            problems.append(f"{design}: synchronizer {name} input timed on {timed} cells")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=pathlib.Path, required=True, help="flow WORK_HOME")
    parser.add_argument("--clock-ps", type=int, default=2353)
    parser.add_argument("designs", nargs="+", help="design names, such as afa_csr_small")
    args = parser.parse_args()
    problems = []
    for design in args.designs:
        problems += check(args.work, design, args.clock_ps)
    for problem in problems:
        print(f"check-pnr: FAIL {problem}", flush=True)
    if problems:
        sys.exit(1)
    print(f"check-pnr: {len(args.designs)} layouts pass", flush=True)


if __name__ == "__main__":
    main()

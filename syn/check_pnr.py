#!/usr/bin/env python3
"""Layout report check."""

import argparse
import json
import pathlib
import re
import sys

TITLE = re.compile(r"Final timing by corner, clk (\d+(?:\.\d+)?) ps$")
ROW = re.compile(r"corner (\w+) (setup|hold) endpoints (\d+) failing (\d+) worst (-?\d+\.\d+|-)$")
CORNERS = ("WC", "BC")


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
        for number, line in enumerate(lines[1:], start=2):
            row = ROW.match(line)
            if not row:
                problems.append(f"{corners_path}:{number}: cannot parse: {line}")
                continue
            corner, kind, endpoints, failing, worst = row.groups()
            seen[(corner, kind)] = (int(endpoints), int(failing), worst)
        for corner in CORNERS:
            for kind in ("setup", "hold"):
                if (corner, kind) not in seen:
                    problems.append(f"{corners_path}: no {corner} {kind} row")
                    continue
                endpoints, failing, worst = seen[(corner, kind)]
                if endpoints == 0 or worst == "-":
                    problems.append(f"{design}: no {corner} {kind} endpoint timed")
                elif failing or float(worst) < 0:
                    problems.append(f"{design}: {corner} {kind} worst {worst} ps, "
                                    f"{failing} failing endpoints")

    slack = ", ".join(f"{corner} {kind} {seen[(corner, kind)][2]} ps"
                      for corner in CORNERS for kind in ("setup", "hold")
                      if (corner, kind) in seen)
    print(f"check-pnr: {design}: cells {cells}, area {area} um2, router DRC {drc}, {slack}",
          flush=True)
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

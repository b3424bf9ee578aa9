#!/usr/bin/env python3
"""Merge coverage of the test run and check lines, branches and cover points."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent


def parse_key(key):
    """Split a Verilator coverage key into its fields."""
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        yield parse_key(key), int(count)


def source_path(name):
    """Return the path of a source below the repository, or None outside rtl/."""
    parts = pathlib.PurePath(name).parts
    if "rtl" not in parts or "mutants" in parts:
        return None
    index = len(parts) - 1 - parts[::-1].index("rtl")
    return "/".join(parts[index:])


def line_set(text, first):
    """Expand a Verilator line set such as 12-14,17 into line numbers."""
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def function_lines(path, name):
    """Return the lines of function name in a source, from its header to its endfunction."""
    header = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    text = (ROOT / path).read_text().splitlines()
    for first, line in enumerate(text, 1):
        if header.match(line):
            for last in range(first, len(text) + 1):
                if re.match(r"^\s*endfunction\b", text[last - 1]):
                    return set(range(first, last + 1))
    return set()


def read_exclusions(path):
    """Return {(file, line): row} from the exclusion file and the reason of every row.

    A row names a line, a range of lines or a function by name (function crc16_table), so that it
    follows the function when lines move."""
    exclusions = {}
    reasons = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            sys.exit(f"coverage: {path.name}:{number} needs file, line and reason")
        place = fields[1].split()
        if place[0] == "function":
            lines = function_lines(fields[0], place[1])
            if not lines:
                sys.exit(f"coverage: {path.name}:{number} names no function {place[1]} "
                         f"in {fields[0]}")
        else:
            lines = line_set(fields[1], fields[1])
        for line in lines:
            exclusions[(fields[0], line)] = number
        reasons[number] = f"{fields[0]} {fields[1]}: {fields[2]}"
    return exclusions, reasons


def declared_covers(check_dir):
    """Return {(file, label)} of every cover property of the checkers, each of which needs a label."""
    labelled = re.compile(r"^\s*(c_\w+)\s*:\s*\n\s*cover property", re.M)
    declared = set()
    for path in sorted(check_dir.glob("*.sv")):
        text = path.read_text()
        labels = labelled.findall(text)
        if len(labels) != text.count("cover property"):
            sys.exit(f"coverage: {path.name} has a cover property without a c_ label")
        name = str(path.relative_to(ROOT))
        declared.update((name, label) for label in labels)
    return declared


def merge(data_dir, merged):
    """Merge every data file of the run with verilator_coverage."""
    files = sorted(path for path in data_dir.glob("*.dat") if path != merged)
    if not files:
        sys.exit(f"coverage: no coverage data in {data_dir}")
    print(f"coverage: merging {len(files)} data files into {merged}", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)
    return files


def collect(merged, exclusions):
    """Sum lines, branches and cover points of the RTL by source location."""
    blocks = collections.Counter()
    lines = collections.defaultdict(lambda: True)
    branches = {}
    covers = {}
    labels = set()
    used = set()
    for fields, count in read_points(merged):
        path = source_path(fields.get("f", ""))
        if path is None:
            continue
        kind = fields.get("page", "").split("/")[0]
        number = int(fields.get("l", 0))
        if path.startswith("rtl/check/"):
            if kind == "v_user":
                scopes = fields.get("h", "").split(".")
                checker = max(i for i, scope in enumerate(scopes) if scope.endswith("_check"))
                name = ".".join(scopes[checker:]).replace("__BRA__", "[").replace("__KET__", "]")
                place = (path, number, fields.get("n"), name.replace("__DOT__", "."))
                covers[place] = covers.get(place, 0) + count
                labels.add((path, fields.get("o")))
            continue
        if (path, number) in exclusions:
            used.add((path, number))
            continue
        place = (path, number, fields.get("n"), fields.get("o"))
        if kind == "v_line":
            blocks[place + (fields.get("S"),)] += count
        elif kind == "v_branch":
            branches[place] = branches.get(place, 0) + count

    # A line is hit when every block that holds it ran in some simulation
    for (path, number, _, _, spans), count in blocks.items():
        for line in line_set(spans, number):
            if (path, line) in exclusions:
                used.add((path, line))
            else:
                lines[(path, line)] = lines[(path, line)] and count > 0
    return dict(lines), branches, covers, labels, used


def unit_of(path):
    """Return the unit a source belongs to: afa_ebuf_read.sv is ebuf, afa_pkt_in_crc.sv is pkt_in,
    rtl/lib/ and rtl/if/ are units of their own."""
    parts = path.split("/")
    if len(parts) > 2:
        return parts[1]
    name = parts[-1].removesuffix(".sv").removeprefix("afa_")
    return "pkt_in" if name.startswith("pkt_in") else name.split("_")[0]


def report_units(lines, branches):
    """Print the line and branch figure of every unit."""
    hit = collections.Counter()
    total = collections.Counter()
    branch_hit = collections.Counter()
    branch_total = collections.Counter()
    for (path, _), covered in lines.items():
        total[unit_of(path)] += 1
        hit[unit_of(path)] += covered
    for (path, *_), count in branches.items():
        branch_total[unit_of(path)] += 1
        branch_hit[unit_of(path)] += count > 0
    print(f"{'unit':12} {'lines':>7} {'hit':>7} {'percent':>8} {'branches':>9} {'hit':>7} "
          f"{'percent':>8}")
    for unit in sorted(set(total) | set(branch_total)):
        line_percent = 100.0 * hit[unit] / total[unit] if total[unit] else 100.0
        branch_percent = (100.0 * branch_hit[unit] / branch_total[unit]
                          if branch_total[unit] else 100.0)
        print(f"{unit:12} {total[unit]:7} {hit[unit]:7} {line_percent:8.1f} "
              f"{branch_total[unit]:9} {branch_hit[unit]:7} {branch_percent:8.1f}")


def report_files(lines, branches, limit):
    """Print the files with the most missed lines and branches."""
    missed = collections.Counter()
    totals = collections.Counter()
    for (path, _), hit in lines.items():
        totals[path] += 1
        missed[path] += not hit
    missed_branches = collections.Counter()
    for (path, *_), count in branches.items():
        missed_branches[path] += count == 0
    print(f"{'file':44} {'lines':>7} {'missed':>7} {'branches missed':>16}")
    for path in sorted(totals, key=lambda p: -(missed[p] + missed_branches[p]))[:limit]:
        print(f"{path:44} {totals[path]:7} {missed[path]:7} {missed_branches[path]:16}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default=str(ROOT / "build" / "coverage"),
                        help="folder of the data files, one per simulation")
    parser.add_argument("--minimum", type=float, default=90.0,
                        help="percent of RTL lines and of branches that must be hit")
    parser.add_argument("--exclusions", default=str(HERE / "exclusions.tsv"))
    parser.add_argument("--files", type=int, default=25, help="files listed by missed points")
    parser.add_argument("--built-only", action="store_true",
                        help="check only the cover points of checkers that a simulation built, "
                             "for a run of a few entries")
    args = parser.parse_args()

    # Merge the runs and annotate the sources
    data_dir = pathlib.Path(args.data)
    merged = data_dir / "merged" / "coverage.dat"
    merged.parent.mkdir(parents=True, exist_ok=True)
    merge(data_dir, merged)
    annotated = merged.parent / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    print(f"coverage: annotated sources in {annotated}", flush=True)

    # Count lines, branches and cover points
    exclusions, reasons = read_exclusions(pathlib.Path(args.exclusions))
    lines, branches, covers, labels, used = collect(merged, exclusions)
    stale = sorted(set(reasons) - {exclusions[place] for place in used})
    if not lines or not branches or not covers:
        sys.exit("coverage: the data holds no RTL lines, branches or cover points")
    line_percent = 100.0 * sum(lines.values()) / len(lines)
    branch_percent = 100.0 * sum(count > 0 for count in branches.values()) / len(branches)
    report_units(lines, branches)
    report_files(lines, branches, args.files)
    print(f"coverage: lines {sum(lines.values())} of {len(lines)} ({line_percent:.1f}%), "
          f"branches {sum(c > 0 for c in branches.values())} of {len(branches)} "
          f"({branch_percent:.1f}%), {len(used)} lines excluded")

    # List every cover point that was never hit
    missed = sorted(place for place, count in covers.items() if count == 0)
    for path, number, _, name in missed:
        print(f"coverage: cover point not hit: {path}:{number} {name}")
    print(f"coverage: cover points hit {len(covers) - len(missed)} of {len(covers)}")

    # List every cover point of the checkers that no simulation built
    absent = sorted(declared_covers(ROOT / "rtl" / "check") - labels)
    if args.built_only:
        built = {path for path, _ in labels}
        absent = [(path, label) for path, label in absent if path in built]
    for path, label in absent:
        print(f"coverage: cover point absent from the data: {path} {label}")

    # List every exclusion that matched no point, which a moved line leaves behind
    for number in stale:
        print(f"coverage: exclusion row {number} matches no point: {reasons[number]}")

    failures = []
    if line_percent < args.minimum:
        failures.append(f"lines {line_percent:.1f}% below {args.minimum}%")
    if branch_percent < args.minimum:
        failures.append(f"branches {branch_percent:.1f}% below {args.minimum}%")
    if missed:
        failures.append(f"{len(missed)} cover points not hit")
    if absent:
        failures.append(f"{len(absent)} cover points absent from the data")
    if stale and not args.built_only:
        failures.append(f"{len(stale)} exclusions match no point")
    if failures:
        sys.exit("coverage: " + ", ".join(failures))
    print("coverage: passed")


if __name__ == "__main__":
    main()

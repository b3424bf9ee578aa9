"""Pytest settings of the testbenches"""

import contextlib
import fcntl
import os
import pathlib

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[1]
CPU_RECORD = ROOT / "build" / "cpu_seconds.tsv"
CONTROLLER = True

# Entries that wait for one shared build, by path prefix. The first prefix that matches counts.
SHARED_BUILDS = (
    ("dv/perf/", "top_full"),
    ("dv/top/test_mesh.py", "top_mesh"),
    ("dv/top/test_grant_checker.py", None),
    ("dv/top/test_top_layout.py", "top_pair_layout"),
    ("dv/top/", "top_pair"),
)

# Rough CPU minutes of an entry, by path prefix, used only to order the entries
WEIGHTS = (
    ("dv/syn/", 8),
    ("dv/perf/test_fault_full.py", 6),
    ("dv/perf/", 4),
    ("dv/top/test_grant_checker.py", 0),
    ("dv/top/", 4),
    ("dv/unit/", 2),
    ("dv/mutants/", 1),
    ("dv/unit/lib/", 1),
)


def prefix_value(table, path, default):
    for prefix, value in table:
        if path.startswith(prefix):
            return value
    return default


def pytest_configure(config):
    # Hand out one entry at a time, so that a long entry never queues behind another
    if hasattr(config.option, "maxschedchunk") and config.option.maxschedchunk is None:
        config.option.maxschedchunk = 1

    # Start the running record of CPU time afresh in the outermost controlling process, the one that
    # writes it. The mutant and synthesis entries run pytest again below it, and those runs leave it.
    global CONTROLLER
    CONTROLLER = not hasattr(config, "workerinput") and "AFA_CPU_RECORD" not in os.environ
    if CONTROLLER:
        os.environ["AFA_CPU_RECORD"] = str(CPU_RECORD)
        CPU_RECORD.unlink(missing_ok=True)


def pytest_collection_modifyitems(session, config, items):
    """Start the entry that makes each shared build first, then the rest longest first.

    A worker holds one entry behind the one it runs, so the quick entries are placed between
    the long ones, where they fill that place instead of holding up a long entry."""
    paths = {item: item.nodeid.split("::")[0] for item in items}
    weight = {item: prefix_value(WEIGHTS, paths[item], 0) for item in items}

    # Pick the first entry of every shared build
    starters = {}
    for item in items:
        build = prefix_value(SHARED_BUILDS, paths[item], None)
        if build is not None and build not in starters:
            starters[build] = item
    first = sorted(starters.values(), key=lambda item: -weight[item])

    # Sort the rest and place a quick entry after each long one
    rest = sorted((item for item in items if item not in first), key=lambda item: -weight[item])
    long_entries = first + [item for item in rest if weight[item] > 0]

    # Spread the full-size entries evenly when they take turns, so that no worker waits for one
    if os.environ.get("AFA_PERF_SERIAL") == "1":
        full_size = [item for item in long_entries[1:] if paths[item].startswith("dv/perf/")]
        others = [item for item in long_entries if item not in full_size]
        step = max(1, len(others) // (len(full_size) + 1))
        long_entries = []
        for index, item in enumerate(others):
            long_entries.append(item)
            if index % step == step - 1 and full_size:
                long_entries.append(full_size.pop(0))
        long_entries += full_size

    quick_entries = [item for item in rest if weight[item] == 0]
    ordered = []
    for entry in long_entries:
        ordered.append(entry)
        if quick_entries:
            ordered.append(quick_entries.pop(0))
    items[:] = ordered + quick_entries


@contextlib.contextmanager
def full_size_turn(item):
    """Hold a lock while a full-size entry runs, when AFA_PERF_SERIAL=1 asks for one at a time."""
    if os.environ.get("AFA_PERF_SERIAL") != "1" or not item.nodeid.startswith("dv/perf/"):
        yield
        return
    lock_path = ROOT / "build" / "perf_serial.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    with open(lock_path, "w") as lock:
        print(f"waiting for the full-size turn: {item.nodeid}", flush=True)
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(lock, fcntl.LOCK_UN)


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_call(item):
    # Count the CPU time of the entry and of every simulator and compiler it waited for
    with full_size_turn(item):
        before = os.times()
        yield
        after = os.times()
    used = sum(getattr(after, field) - getattr(before, field)
               for field in ("user", "system", "children_user", "children_system"))
    item.user_properties.append(("cpu_seconds", used))


CPU_SECONDS = {}


def pytest_runtest_logreport(report):
    # Keep a running record as well, which still holds the finished entries of a stopped run
    if report.when == "call":
        for name, value in report.user_properties:
            if name == "cpu_seconds":
                CPU_SECONDS[report.nodeid] = value
                if not CONTROLLER:
                    continue
                CPU_RECORD.parent.mkdir(parents=True, exist_ok=True)
                with open(CPU_RECORD, "a") as stream:
                    stream.write(f"{report.nodeid}\t{value:.1f}\t{report.outcome}\n")


def pytest_terminal_summary(terminalreporter):
    if not CPU_SECONDS:
        return
    total = sum(CPU_SECONDS.values())
    terminalreporter.section("CPU time")
    for nodeid, seconds in sorted(CPU_SECONDS.items(), key=lambda entry: -entry[1]):
        if seconds >= 10:
            terminalreporter.write_line(f"{seconds:9.1f} s  {nodeid}")
    terminalreporter.write_line(f"{total / 60:9.1f} CPU minutes in {len(CPU_SECONDS)} entries, "
                                f"those of 10 s or more listed")

"""Top-level test entries"""

import fcntl
import os
import pathlib
import sys

import pytest
from cocotb_tools.runner import get_results

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

NAME = "top_pair"

# Build folder and SIZE_SET value of each size set the pair testbench runs at
SIZES = {"small": (NAME, 0), "layout": (NAME + "_layout", 1)}

TEST_DIR = ROOT / "dv" / "top"
TOPLEVEL = "afa_tb_pair"
FILE_LISTS = ("rtl/afa_top.f", "rtl/afa_check.f")
WRAPPER = TEST_DIR / "afa_tb_pair.sv"

# Cocotb tests of pair_tests, split so that xdist can run the groups side by side
GROUPS = {
    "basic": ["reset_values", "single_packets", "packing", "admission_drops"],
    "output": ["multicast", "m_axis_backpressure", "latency", "fabric_xoff"],
    "resets": ["core_reset_alone", "apb_reset_alone", "peer_reset_under_load"],
    "faults": ["link_fail_mid_packet", "double_bit_error", "gap_across_sequence_wrap",
               "destination_removed"],
    "random": ["random_uniform", "random_permutation", "random_sixteen"],
    "stress": ["random_hotspot", "random_lossy"],
}


def sources():
    files = []
    for file_list in FILE_LISTS:
        files += runner.read_file_list(file_list)
    return files + [WRAPPER]


def build_dir(size="small"):
    return ROOT / "build" / (SIZES[size][0] + runner.COVERAGE_SUFFIX)


BUILD_DIR = build_dir()


def build_once(size="small"):
    """Build the pair testbench at one size once for every group, under a lock."""
    folder = build_dir(size)
    folder.parent.mkdir(parents=True, exist_ok=True)
    with open(folder.parent / f"{SIZES[size][0]}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = folder / "build.stamp"
        newest = max(path.stat().st_mtime for path in sources())
        if stamp.exists() and stamp.stat().st_mtime >= newest:
            return
        print(f"building {TOPLEVEL} at size {size} into {folder}")

        # Same options as runner.run so that the two builds behave alike
        runner.TopLevelVerilator().build(
            sources=sources(),
            hdl_toplevel=TOPLEVEL,
            build_dir=folder,
            parameters={"SIZE_SET": SIZES[size][1]},
            build_args=runner.verilator_args(),
            timescale=("1ns", "1ps"),
            waves=False,
        )
        stamp.touch()


def run_group(test_module, tag, group, tests, size="small"):
    """Run one group of cocotb tests of test_module on the shared pair build of one size and
    check them."""
    build_once(size)
    folder = build_dir(size)
    results = folder / f"results{tag}_{group}.xml"
    results.unlink(missing_ok=True)
    print(f"running {', '.join(tests)}")

    # The runner exits when a test fails; the results file still says which
    try:
        runner.TopLevelVerilator().test(
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            test_module=test_module,
            testcase=tests,
            build_dir=folder,
            test_dir=folder / f"run{tag}_{group}",
            results_xml=str(results),
            plusargs=runner.plusargs(f"{folder.name}{tag}_{group}"),
            test_args=runner.test_args(),
            extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "common"),
                                                      str(TEST_DIR),
                                                      str(ROOT / "dv" / "model")])},
            timescale=("1ns", "1ps"),
        )
    except SystemExit as error:
        print(f"simulation of group {group} exited with {error.code}")
    assert results.exists(), f"group {group} wrote no results"
    total, failed = get_results(results)
    assert total == len(tests), f"{total} of {len(tests)} tests ran"
    assert failed == 0, f"{failed} of {total} tests failed in group {group}"


# Groups that fail today, with the reason
KNOWN_FAILURES = {}


def group_params():
    for group in sorted(GROUPS):
        marks = []
        if group in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILURES[group], strict=True))
        yield pytest.param(group, marks=marks, id=group)


@pytest.mark.parametrize("group", group_params())
def test_top(group):
    run_group("pair_tests", "", group, GROUPS[group])

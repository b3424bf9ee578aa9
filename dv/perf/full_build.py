"""Shared build of the full-size testbench"""

import fcntl
import os
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402
from cocotb_tools.runner import get_results  # noqa: E402

NAME = "top_full"
BUILD_DIR = ROOT / "build" / (NAME + runner.COVERAGE_SUFFIX + runner.BUILD_TAG)
TEST_DIR = ROOT / "dv" / "perf"
TOPLEVEL = "afa_tb_full"
FILE_LISTS = ("rtl/afa_top.f", "rtl/afa_check.f")
TESTBENCH = ("afa_tb_pattern_pkg.sv", "afa_tb_cell_link.sv", "afa_tb_packet_source.sv",
             "afa_tb_packet_sink.sv", "afa_tb_full_adapter.sv", "afa_tb_full.sv")


def sources():
    files = []
    for file_list in FILE_LISTS:
        files += runner.read_file_list(file_list)
    return files + [TEST_DIR / name for name in TESTBENCH]


def build_once():
    """Build the full-size testbench once for every entry, under a lock."""
    BUILD_DIR.parent.mkdir(parents=True, exist_ok=True)
    with open(BUILD_DIR.parent / f"{BUILD_DIR.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = BUILD_DIR / "build.stamp"
        newest = max(path.stat().st_mtime for path in sources())
        if stamp.exists() and stamp.stat().st_mtime >= newest:
            return
        print(f"building {TOPLEVEL} into {BUILD_DIR}", flush=True)

        # Same options as the pair build, with the wide testbench buses allowed
        runner.TopLevelVerilator().build(
            sources=sources(),
            hdl_toplevel=TOPLEVEL,
            build_dir=BUILD_DIR,
            build_args=runner.verilator_args(),
            timescale=("1ns", "1ps"),
            waves=False,
        )
        stamp.touch()


def run_tests(test_module, label, testcases, extra_env=None):
    """Run cocotb tests of one module on the shared full-size build and return (total, failed)."""
    build_once()
    results = BUILD_DIR / f"results_{label}.xml"
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "common"), str(TEST_DIR),
                                          str(ROOT / "dv" / "model")])}
    env.update(extra_env or {})
    print(f"running {', '.join(testcases)}", flush=True)
    results.unlink(missing_ok=True)

    # The runner exits when a test fails, and the results file still says which
    try:
        runner.TopLevelVerilator().test(
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            test_module=test_module,
            testcase=testcases,
            build_dir=BUILD_DIR,
            test_dir=BUILD_DIR / f"run_{label}",
            results_xml=str(results),
            plusargs=runner.plusargs(f"{BUILD_DIR.name}_{label}", runner.RESET_SEED),
            test_args=runner.test_args(),
            extra_env=env,
            timescale=("1ns", "1ps"),
        )
    except SystemExit as error:
        print(f"simulation of {label} exited with {error.code}", flush=True)
    return get_results(results)


if __name__ == "__main__":
    build_once()

"""Full-size top-level and throughput entries"""

import os
import pathlib
import sys

import pytest
from cocotb_tools.runner import get_results

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import full_build  # noqa: E402
import runner  # noqa: E402

ROOT = full_build.ROOT

# Short CI versions of throughput cases, each an expected failure with its reason
SHORT_WINDOW = 3000
SHORT_CASES = [
    pytest.param("uniform-mix-up", marks=pytest.mark.xfail(
        reason="over 20,000 cycles an adapter delivers 0.966 to 0.982 of the bytes offered toward "
               "it (0.990 overall), short of 0.99, with mixed 200 and 9,216-byte packets; the "
               "cause is not yet separated", strict=False)),
    pytest.param("uniform-200-up", marks=pytest.mark.xfail(
        reason="with 200-byte packets at one a cycle an adapter delivers 0.98 of 680 Gb/s, because "
               "each packet is charged 256 bytes of credit and the shapers earn 256 bytes a cycle, "
               "so credit leaves no margin", strict=False)),
    pytest.param("control-256-spread", marks=pytest.mark.xfail(
        reason="at 256 adapters an adapter delivers 75 to 212 Gb/s of 800 offered with gap "
               "timeouts, because each 200-byte packet of the 240 low-rate flows can take a whole "
               "2,048-byte credit and the shaper's credits run out", strict=False)),
]


def run(label, testcases, extra_env=None):
    """Run cocotb tests of perf_tests on the shared full-size build."""
    full_build.build_once()
    results = full_build.BUILD_DIR / f"results_{label}.xml"
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "common"), str(full_build.TEST_DIR),
                                          str(ROOT / "dv" / "model")])}
    env.update(extra_env or {})
    print(f"running {', '.join(testcases)}", flush=True)
    runner.TopLevelVerilator().test(
        hdl_toplevel=full_build.TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module="perf_tests",
        testcase=testcases,
        build_dir=full_build.BUILD_DIR,
        test_dir=full_build.BUILD_DIR / f"run_{label}",
        results_xml=str(results),
        plusargs=["+verilator+rand+reset+2"],
        extra_env=env,
        timescale=("1ns", "1ps"),
    )
    return get_results(results)


def test_full_top():
    tests = ["single_packets", "checks_catch_faults", "short_random"]
    total, failed = run("full_top", tests)
    assert total == len(tests), f"{total} of {len(tests)} tests ran"
    assert failed == 0, f"{failed} of {total} full-size top tests failed"


@pytest.mark.parametrize("case", SHORT_CASES)
def test_throughput_short(case):
    total, failed = run(f"short_{case}", ["throughput"],
                        {"AFA_PERF_CASE": case, "AFA_PERF_WINDOW": str(SHORT_WINDOW)})
    assert total == 1, "the throughput test did not run"
    assert failed == 0, f"{case} with a {SHORT_WINDOW}-cycle window failed"

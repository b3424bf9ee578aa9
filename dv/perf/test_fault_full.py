"""Full-size link-fault entry"""

import json
import os
import pathlib
import sys

import pytest
from cocotb_tools.runner import get_results

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import full_build  # noqa: E402
import runner  # noqa: E402

ROOT = full_build.ROOT
CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "fault_full_cases.json").read_text())


def run(label, testcases, extra_env=None):
    """Run cocotb tests of fault_full_tests on the shared full-size build."""
    full_build.build_once()
    results = full_build.BUILD_DIR / f"results_{label}.xml"
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "common"), str(full_build.TEST_DIR),
                                          str(ROOT / "dv" / "model")])}
    env.update(extra_env or {})
    print(f"running {', '.join(testcases)}", flush=True)
    runner.TopLevelVerilator().test(
        hdl_toplevel=full_build.TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module="fault_full_tests",
        testcase=testcases,
        build_dir=full_build.BUILD_DIR,
        test_dir=full_build.BUILD_DIR / f"run_{label}",
        results_xml=str(results),
        plusargs=["+verilator+rand+reset+2"],
        extra_env=env,
        timescale=("1ns", "1ps"),
    )
    return get_results(results)


# A case that fails today runs as an expected failure, with its reason
KNOWN_FAILURES = {}


def case_params():
    for case in CASES["ci"]:
        marks = []
        if case in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILURES[case], strict=False))
        yield pytest.param(case, marks=marks, id=case)


@pytest.mark.parametrize("case", case_params())
def test_link_fault_full(case):
    total, failed = run(f"fault_{case}", ["link_fault_case"], {"AFA_FAULT_CASE": case})
    assert total == 1, "the link-fault test did not run"
    assert failed == 0, f"link-fault case {case} failed at full size"

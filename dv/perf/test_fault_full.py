"""Full-size link-fault entry"""

import json
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import full_build  # noqa: E402

ROOT = full_build.ROOT
CASES = json.loads((ROOT / "dv" / "tests" / "cases" / "fault_full_cases.json").read_text())


def run(label, testcases, extra_env=None):
    return full_build.run_tests("fault_full_tests", label, testcases, extra_env)


# A case that fails today runs as an expected failure, with its reason
KNOWN_FAILURES = {}


def case_params():
    for case in CASES["ci"]:
        marks = []
        if case in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILURES[case], strict=True))
        yield pytest.param(case, marks=marks, id=case)


@pytest.mark.parametrize("case", case_params())
def test_link_fault_full(case):
    total, failed = run(f"fault_{case}", ["link_fault_case"], {"AFA_FAULT_CASE": case})
    assert total == 1, "the link-fault test did not run"
    assert failed == 0, f"link-fault case {case} failed at full size"

"""Full-size core and APB reset and poisoned cell entries"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import full_build  # noqa: E402


def run(label, testcases):
    return full_build.run_tests("recovery_full_tests", label, testcases)


def test_traffic_from_first_ready():
    tests = ["first_ready_quiet_100", "first_ready_quiet_reset_value"]
    total, failed = run("first_ready", tests)
    assert total == len(tests), f"{total} of {len(tests)} tests ran"
    assert failed == 0, f"{failed} of {total} runs lost packets or counted drops after the reset"


def test_first_access_after_reset():
    total, failed = run("first_access", ["first_access_after_reset"])
    assert total == 1, "the first-access test did not run"
    assert failed == 0, "a first access after a core reset was not served normally"


def test_poisoned_cell():
    total, failed = run("poisoned_cell", ["poisoned_cell_full"])
    assert total == 1, "the poisoned cell test did not run"
    assert failed == 0, "the poisoned cell was not sent or discarded as specified"


def test_apb_reset_in_unit_access():
    total, failed = run("apb_reset", ["apb_reset_in_unit_access_full"])
    assert total == 1, "the APB reset test did not run"
    assert failed == 0, "a register, SESSION or the traffic was wrong after an APB reset"

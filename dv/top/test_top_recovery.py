"""Core reset and poisoned cell entries of the pair"""

import pytest

from test_top import run_group

# Cocotb tests of recovery_tests, one entry per group
GROUPS = {
    "first_access": ["first_access_after_reset"],
    "poisoned_cell": ["poisoned_cell_crc"],
}

# Groups that fail today, with the reason
KNOWN_FAILURES = {}


def group_params():
    for group in sorted(GROUPS):
        marks = []
        if group in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILURES[group], strict=True))
        yield pytest.param(group, marks=marks, id=group)


@pytest.mark.parametrize("group", group_params())
def test_top_recovery(group):
    run_group("recovery_tests", "_recovery", group, GROUPS[group])

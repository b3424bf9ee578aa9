"""Top-level control load test entries"""

import pytest

from test_top import run_group

# Cocotb tests of control_tests, one entry per group so that xdist can run them side by side
GROUPS = {
    "status_load": ["data_behind_status_load"],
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
def test_top_control(group):
    run_group("control_tests", "_control", group, GROUPS[group])

"""Top-level entries of the egress credit scheduling tests"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import test_top  # noqa: E402

# Cocotb tests of credit_tests, one group per pytest entry so that xdist runs them side by side
GROUPS = {
    "many": ["credit_many_flows"],
    "churn": ["credit_flow_churn"],
    "forfeit": ["credit_churn_forfeit"],
    "refill": ["credit_drain_and_refill"],
    "disable": ["credit_flow_disabled"],
    "line_small": ["credit_small_packet_line_rate"],
    "line_low_flows": ["credit_low_flows_beside_heavy"],
    "line_idle_start": ["credit_idle_start_under_load"],
    "destination_reset": ["destination_reset_under_load"],
}


# Groups that fail on the RTL of this branch, with the measured figure and the reason
PENDING = {}


def entry(group):
    marks = []
    if group in PENDING:
        marks.append(pytest.mark.xfail(reason=PENDING[group], strict=True))
    return pytest.param(group, marks=marks)


@pytest.mark.parametrize("group", [entry(group) for group in sorted(GROUPS)])
def test_top_credit(group):
    test_top.run_group("credit_tests", "_credit", group, GROUPS[group])

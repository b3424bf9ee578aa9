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
}


@pytest.mark.parametrize("group", sorted(GROUPS))
def test_top_credit(group):
    test_top.run_group("credit_tests", "_credit", group, GROUPS[group])

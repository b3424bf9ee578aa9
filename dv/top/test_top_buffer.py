"""Top-level entries of the egress buffer and peer reset tests"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import test_top  # noqa: E402

# Cocotb tests of buffer_tests, one group per pytest entry so that xdist runs them side by side
GROUPS = {
    "full_level": ["idle_credit_at_full_level"],
    "full_level_small": ["idle_credit_at_full_level_small_packets"],
    "ignores_credit": ["source_ignores_credit_toward_a"],
    "reset_burst": ["peer_resets_in_one_walk"],
    "control_flood": ["control_flood_beside_data"],
}


# Groups that fail on this RTL, with the measured figure and the reason
PENDING = {}


def entry(group):
    marks = []
    if group in PENDING:
        marks.append(pytest.mark.xfail(reason=PENDING[group], strict=True))
    return pytest.param(group, marks=marks)


@pytest.mark.parametrize("group", [entry(group) for group in sorted(GROUPS)])
def test_top_buffer(group):
    test_top.run_group("buffer_tests", "_buffer", group, GROUPS[group])

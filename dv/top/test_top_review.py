"""Top-level entries of the shaper charge review tests"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import test_top  # noqa: E402

# Cocotb tests of review_tests, one group per pytest entry so that xdist runs them side by side
GROUPS = {
    "odd_one": ["odd_packets_one_port"],
    "odd_shared": ["odd_packets_shared_output"],
    "odd_cold": ["odd_packets_from_reset"],
    "stale": ["stale_grants_after_core_reset"],
    "rogue": ["source_ignores_credit_at_egress"],
}


@pytest.mark.parametrize("group", sorted(GROUPS))
def test_top_review(group):
    test_top.run_group("review_tests", "_review", group, GROUPS[group])

"""Top-level entries of the specification rule tests"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import test_top  # noqa: E402

# Cocotb tests of spec_tests, one group per pytest entry so that xdist runs them side by side
GROUPS = {
    "aged": ["aged_destination_dropped"],
    "bring_up": ["sized_reset_values", "age_out_slow_bring_up"],
    "enable": ["enable_cleared_in_packet", "class_count_refused"],
    "links": ["plane_count_three", "active_links_receive"],
}


@pytest.mark.parametrize("group", sorted(GROUPS))
def test_top_spec(group):
    test_top.run_group("spec_tests", "_spec", group, GROUPS[group])

"""Top-level entries of the layout-size pair"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import test_top  # noqa: E402

# Cocotb tests of pair_tests that hold at two links and two ports
SMOKE = {"basic": ["reset_values", "single_packets", "packing"]}


@pytest.mark.parametrize("group", sorted(SMOKE))
def test_top_layout_smoke(group):
    test_top.run_group("pair_tests", "_smoke", group, SMOKE[group], size="layout")

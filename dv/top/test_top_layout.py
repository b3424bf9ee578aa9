"""Top-level entries of the layout-size pair"""

import json
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import test_top  # noqa: E402

CASES = json.loads((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
                    / "layout_cases.json").read_text())

# Cocotb tests of pair_tests that hold at two links and two ports
SMOKE = {"basic": ["reset_values", "single_packets", "packing"],
         "apb_reset": ["apb_reset_in_unit_access"]}

# Cocotb tests of layout_tests, one per entry, because a checker that fires ends the simulation
GROUPS = {case["name"]: [case["name"]]
          for case in CASES["held_run"] + CASES["held_apart"] + CASES["held_after_run"]
          + CASES["held_places"] + CASES["reserve_margins"] + CASES["mc_relink"]["runs"]}
GROUPS["egress_latency_own_jumbo"] = ["egress_latency_own_jumbo"]

# Groups that fail on this RTL, with the reason
KNOWN_FAILURES = {}


def group_params():
    for group in sorted(GROUPS):
        marks = []
        if group in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILURES[group], strict=True))
        yield pytest.param(group, marks=marks, id=group)


@pytest.mark.parametrize("group", sorted(SMOKE))
def test_top_layout_smoke(group):
    test_top.run_group("pair_tests", "_smoke", group, SMOKE[group], size="layout")


@pytest.mark.parametrize("group", group_params())
def test_top_layout(group):
    test_top.run_group("layout_tests", "_layout", group, GROUPS[group], size="layout")

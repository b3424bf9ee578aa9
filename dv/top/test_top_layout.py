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
SMOKE = {"basic": ["reset_values", "single_packets", "packing"]}

# Cocotb tests of layout_tests, one per entry, because a checker that fires ends the simulation
GROUPS = {case["name"]: [case["name"]]
          for case in CASES["held_run"] + CASES["held_apart"] + CASES["held_after_run"]
          + CASES["reserve_margins"]}

# Groups that fail today, with the reason
HELD_APART = ("afa_reorder_slice_check stops the run on a_held_progress (buffer 4 held for 2,652 "
              "cycles, limit 2,651) while the gap fills one cell every 3 cycles, where both gaps "
              "are skipped 1,700 cycles after the oldest arrival")
HELD_AFTER_FAST = ("S + 4,096 leaves 12,106 cycles after its arrival against a limit of 1,763, "
                   "and 3,451 fill cells that arrive after the skip are delivered")
HELD_AFTER_SLOW = ("S + 4,096 leaves 4,931 cycles after its arrival against a limit of 1,763, "
                   "and 794 fill cells that arrive after the skip are delivered")
RESERVE = ("the 9,216-byte packet admitted at {} free ingress buffers stops the run on the "
           "afa_pkt_in_check assertion that an enqueue cell was offered while the buffer was "
           "not ready")
KNOWN_FAILURES = {
    "gap_apart_near_1001": HELD_APART,
    "gap_apart_near_2048": HELD_APART,
    "gap_apart_near_3001": HELD_APART,
    "gap_after_run_3": HELD_AFTER_FAST,
    "gap_after_run_17": HELD_AFTER_SLOW,
    "gap_after_run_41": HELD_AFTER_FAST,
    "reserve_plus_1": RESERVE.format(41),
    "reserve_exact": RESERVE.format(40),
    "reserve_behind_packet": RESERVE.format("41 (77 before the lead packet)"),
    "reserve_short_behind_packet": ("the 9,216-byte packet that the reference model refuses at 39 "
                                    "free buffers behind a 36-cell lead packet is admitted and "
                                    "stops the run on the afa_pkt_in_check enqueue-ready "
                                    "assertion"),
}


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

"""Pytest entry for the reorder and reachability unit testbenches."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import pytest  # noqa: E402
import runner  # noqa: E402

EDGE_PAIR_LATE = ("the skip past a timed-out gap waits for the walk, which in-order arrivals "
                  "move one position at a time: SIZE_SMALL stops on a_held_progress at 2,652 cycles held "
                  "against 2,651, SIZE_FULL releases the pair 12,284 cycles after the oldest "
                  "arrived against 1,843")


def test_reorder():
    runner.run(
        name="reorder_unit",
        file_lists=["dv/unit/reorder/afa_reorder_tb.f"],
        toplevel="afa_reorder_tb",
        test_module="reorder_tests",
        test_dir=HERE,
    )


def test_reorder_full_size():
    runner.run(
        name="reorder_unit_full",
        file_lists=["dv/unit/reorder/afa_reorder_tb.f"],
        toplevel="afa_reorder_tb",
        test_module="reorder_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
        testcase=["random_skew", "four_wide_drain", "gap_skip_several", "gap_timer_during_fill",
                  "peer_reset_overtake", "peer_reset_burst", "hot_context", "line_rate_skew",
                  "sustained_rate_spread"],
    )



@pytest.mark.xfail(strict=True, reason=EDGE_PAIR_LATE)
def test_reorder_gap_timer_edge_pair():
    runner.run(
        name="reorder_unit_edge_pair",
        build="reorder_unit",
        file_lists=["dv/unit/reorder/afa_reorder_tb.f"],
        toplevel="afa_reorder_tb",
        test_module="reorder_tests",
        test_dir=HERE,
        testcase=["gap_timer_edge_pair"],
    )


@pytest.mark.xfail(strict=True, reason=EDGE_PAIR_LATE)
def test_reorder_gap_timer_edge_pair_full_size():
    runner.run(
        name="reorder_unit_edge_pair_full",
        build="reorder_unit_full",
        file_lists=["dv/unit/reorder/afa_reorder_tb.f"],
        toplevel="afa_reorder_tb",
        test_module="reorder_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
        testcase=["gap_timer_edge_pair"],
    )

def test_reorder_single_context_rate():
    runner.run(
        name="reorder_unit_rate",
        build="reorder_unit",
        file_lists=["dv/unit/reorder/afa_reorder_tb.f"],
        toplevel="afa_reorder_tb",
        test_module="reorder_rate_tests",
        test_dir=HERE,
    )


def test_reorder_single_context_rate_full_size():
    runner.run(
        name="reorder_unit_rate_full",
        build="reorder_unit_full",
        file_lists=["dv/unit/reorder/afa_reorder_tb.f"],
        toplevel="afa_reorder_tb",
        test_module="reorder_rate_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
    )


def test_reach():
    runner.run(
        name="reach_unit",
        file_lists=["dv/unit/reorder/afa_reach_tb.f"],
        toplevel="afa_reach_tb",
        test_module="reach_tests",
        test_dir=HERE,
    )

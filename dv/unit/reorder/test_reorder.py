"""Pytest entry for the reorder and reachability unit testbenches."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402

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
                  "gap_timer_edge_pair", "gap_skip_below_edge", "gap_skip_below_edge_far",
                  "gap_skip_after_drain", "gap_skip_after_drain_late", "gap_skip_scattered",
                  "gap_skip_scattered_far", "gap_skip_four_places", "gap_skip_many_places",
                  "gap_timer_oldest_untracked", "gap_timer_oldest_untracked_far",
                  "gap_timer_oldest_in_middle",
                  "gap_skip_far_after_drain", "peer_reset_overtake", "peer_reset_burst",
                  "hot_context", "line_rate_skew", "sustained_rate_spread"],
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

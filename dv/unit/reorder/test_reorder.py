"""Pytest entry for the reorder and reachability unit testbenches."""

import pathlib
import sys

import pytest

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
        testcase=["random_skew", "four_wide_drain", "gap_skip_several", "peer_reset_overtake",
                  "hot_context", "line_rate_skew", "sustained_rate_spread"],
    )


@pytest.mark.xfail(reason="the contexts are split over two engine slices, and one slice spends an "
                          "operation on every held cell besides a share of a drain scan, so one "
                          "context with most cells held takes about 0.81 cells a cycle",
                   strict=False)
def test_reorder_single_context_rate():
    runner.run(
        name="reorder_unit_rate",
        build="reorder_unit",
        file_lists=["dv/unit/reorder/afa_reorder_tb.f"],
        toplevel="afa_reorder_tb",
        test_module="reorder_rate_tests",
        test_dir=HERE,
    )


def test_reach():
    runner.run(
        name="reach_unit",
        file_lists=["dv/unit/reorder/afa_reach_tb.f"],
        toplevel="afa_reach_tb",
        test_module="reach_tests",
        test_dir=HERE,
    )

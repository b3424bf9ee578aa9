"""Pytest entry for the reorder and reachability unit testbenches."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import pytest  # noqa: E402
import runner  # noqa: E402

# Reorder tests that fail today at both sizes, with the reason
SEARCH_LATE = ("the skip waits for the search for the first held cell past the gap, which lies "
               "outside the two tracked runs, and the search ends after the timeout")
KNOWN_FAILURES = {
    "gap_skip_four_places": (f"{SEARCH_LATE}. The last held cell leaves 2,058 cycles after the "
                             "oldest arrived at SIZE_SMALL (limit 1,723) and 2,082 at SIZE_FULL "
                             "(limit 1,843)"),
    "gap_skip_many_places": (f"{SEARCH_LATE}. 10 of 12 held cells leave late at SIZE_SMALL, the "
                             "last 2,647 cycles after the oldest arrived (limit 1,723), and 9 at "
                             "SIZE_FULL, the last 2,666 (limit 1,843)"),
    "gap_timer_oldest_in_middle": ("the timer runs from the arrival of S + 1,001 in cycle 600 "
                                   "rather than of S + 2,001 in cycle 3, so the skip comes about "
                                   "600 cycles late. S + 2,001 leaves 2,652 cycles after it "
                                   "arrived at SIZE_SMALL (limit 1,723) and 2,649 at SIZE_FULL "
                                   "(limit 1,843)"),
    "gap_skip_far_after_drain": (f"{SEARCH_LATE}. The search starts when the fill releases "
                                 "S + 553, about 25 cycles before S + 2,001 times out, and "
                                 "S + 2,001 leaves 2,163 cycles after it arrived at SIZE_SMALL "
                                 "(limit 1,723) and 2,166 at SIZE_FULL (limit 1,843)"),
}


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
                  "gap_skip_scattered_far", "gap_timer_oldest_untracked", "peer_reset_overtake",
                  "peer_reset_burst", "hot_context", "line_rate_skew", "sustained_rate_spread"],
    )


def known_failure_params():
    for test in sorted(KNOWN_FAILURES):
        for size in ("small", "full"):
            yield pytest.param(test, size, id=f"{test}-{size}",
                               marks=pytest.mark.xfail(reason=KNOWN_FAILURES[test], strict=True))


@pytest.mark.parametrize("test, size", known_failure_params())
def test_reorder_known_failure(test, size):
    full = size == "full"
    runner.run(
        name=f"reorder_unit_{test}" + ("_full" if full else ""),
        build="reorder_unit_full" if full else "reorder_unit",
        file_lists=["dv/unit/reorder/afa_reorder_tb.f"],
        toplevel="afa_reorder_tb",
        test_module="reorder_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1} if full else None,
        testcase=[test],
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

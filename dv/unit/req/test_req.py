"""Pytest entry for the status request unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_req():
    runner.run(
        name="req_unit",
        file_lists=["dv/unit/req/afa_req_tb.f"],
        toplevel="afa_req_tb",
        test_module="req_tests",
        test_dir=HERE,
    )


# Cases whose VOQs all lie within the 64 VOQs of SIZE_LAYOUT. Left out: forfeit_random and
# early_status_random use groups up to 14, early_status_leaves_room uses VOQ 100.
LAYOUT_SIZE_CASES = ["status_content", "refresh_under_load", "priority_queue",
                     "unreachable_and_stopped", "reset_in_traffic", "dormancy_boundary",
                     "dormancy_consecutive_visits",
                     "forfeit_races", "forfeit_status_repeated", "no_forfeit_while_open",
                     "early_status_step"]


def test_req_layout_size():
    runner.run(
        name="req_unit_layout",
        file_lists=["dv/unit/req/afa_req_tb.f"],
        toplevel="afa_req_tb",
        test_module="req_tests",
        test_dir=HERE,
        parameters={"LAYOUT_SIZE": 1},
        testcase=LAYOUT_SIZE_CASES,
    )

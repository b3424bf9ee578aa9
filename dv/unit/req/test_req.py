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

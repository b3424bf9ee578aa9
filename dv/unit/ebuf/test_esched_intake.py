"""Pytest entry for the status intake tests of the egress credit scheduler."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_esched_intake():
    runner.run(
        name="esched_intake",
        build="esched_unit",
        file_lists=["dv/unit/ebuf/afa_esched_tb.f"],
        toplevel="afa_esched_tb",
        test_module="esched_intake_tests",
        test_dir=HERE,
    )


def test_esched_intake_layout_size():
    print("running esched_intake_tests at SIZE_LAYOUT")
    runner.run(
        name="esched_intake_layout",
        build="esched_unit_layout",
        file_lists=["dv/unit/ebuf/afa_esched_tb.f"],
        toplevel="afa_esched_tb",
        test_module="esched_intake_tests",
        test_dir=HERE,
        parameters={"LAYOUT_SIZE": 1},
    )

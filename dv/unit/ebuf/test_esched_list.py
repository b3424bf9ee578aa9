"""Pytest entry for the backlogged flow list testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_esched_list():
    runner.run(
        name="esched_list_unit",
        file_lists=["dv/unit/ebuf/afa_esched_list_tb.f"],
        toplevel="afa_esched_list_tb",
        test_module="esched_list_tests",
        test_dir=HERE,
    )


def test_esched_list_full_size():
    runner.run(
        name="esched_list_unit_full",
        file_lists=["dv/unit/ebuf/afa_esched_list_tb.f"],
        toplevel="afa_esched_list_tb",
        test_module="esched_list_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
    )

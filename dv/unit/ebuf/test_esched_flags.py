"""Pytest entry for the egress credit scheduler flag tests."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_esched_flags():
    runner.run(
        name="esched_flags",
        build="esched_unit",
        file_lists=["dv/unit/ebuf/afa_esched_tb.f"],
        toplevel="afa_esched_tb",
        test_module="esched_flag_tests",
        test_dir=HERE,
    )

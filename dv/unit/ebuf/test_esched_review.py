"""Pytest entry for the shaper charge review cases of the egress credit scheduler."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_esched_review():
    runner.run(
        name="esched_review",
        build="esched_unit",
        file_lists=["dv/unit/ebuf/afa_esched_tb.f"],
        toplevel="afa_esched_tb",
        test_module="esched_review_tests",
        test_dir=HERE,
    )

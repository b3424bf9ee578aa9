"""Pytest entry for the shaper charge tests of the egress credit scheduler."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_esched_charge():
    runner.run(
        name="esched_charge",
        build="esched_unit",
        file_lists=["dv/unit/ebuf/afa_esched_tb.f"],
        toplevel="afa_esched_tb",
        test_module="esched_charge_tests",
        test_dir=HERE,
    )

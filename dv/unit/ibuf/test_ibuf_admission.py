"""Pytest entry for the ingress buffer admission case."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_ibuf_admission():
    runner.run(
        name="ibuf_unit_admission",
        build="ibuf_unit",
        file_lists=["dv/unit/ibuf/afa_ibuf_tb.f"],
        toplevel="afa_ibuf_tb",
        test_module="ibuf_admission_tests",
        test_dir=HERE,
    )

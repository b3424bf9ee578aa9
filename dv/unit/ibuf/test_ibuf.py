"""Pytest entry for the ingress buffer unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_ibuf():
    runner.run(
        name="ibuf_unit",
        file_lists=["dv/unit/ibuf/afa_ibuf_tb.f"],
        toplevel="afa_ibuf_tb",
        test_module="ibuf_tests",
        test_dir=HERE,
    )

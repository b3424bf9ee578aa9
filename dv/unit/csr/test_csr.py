"""Pytest entry for the register block unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_csr():
    runner.run(
        name="csr_unit",
        file_lists=["dv/unit/csr/afa_csr_tb.f"],
        toplevel="afa_csr_tb",
        test_module="csr_tests",
        test_dir=HERE,
    )

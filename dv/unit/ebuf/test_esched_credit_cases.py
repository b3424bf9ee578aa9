"""Pytest entry for the credit counterexamples on the egress credit scheduler."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_esched_credit_cases():
    runner.run(
        name="esched_credit_cases",
        build="esched_unit",
        file_lists=["dv/unit/ebuf/afa_esched_tb.f"],
        toplevel="afa_esched_tb",
        test_module="esched_credit_case_tests",
        test_dir=HERE,
    )

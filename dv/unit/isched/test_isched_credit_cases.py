"""Pytest entry for the credit counterexamples on the ingress scheduler."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_isched_credit_cases():
    runner.run(
        name="isched_credit_cases",
        file_lists=["dv/unit/isched/afa_isched_tb.f"],
        toplevel="afa_isched_tb",
        test_module="credit_case_tests",
        test_dir=HERE,
        parameters={"COUNT_HEADS": 1},
    )

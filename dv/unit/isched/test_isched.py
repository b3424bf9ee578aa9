"""Pytest entry for the ingress scheduler unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_isched():
    runner.run(
        name="isched_unit",
        file_lists=["dv/unit/isched/afa_isched_tb.f"],
        toplevel="afa_isched_tb",
        test_module="isched_tests",
        test_dir=HERE,
    )


def test_isched_multicast_rate_full_size():
    runner.run(
        name="isched_unit_full",
        file_lists=["dv/unit/isched/afa_isched_tb.f"],
        toplevel="afa_isched_tb",
        test_module="isched_mcast_rate_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
    )

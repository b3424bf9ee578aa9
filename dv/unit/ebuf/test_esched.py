"""Pytest entry for the egress credit scheduler unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_esched():
    runner.run(
        name="esched_unit",
        file_lists=["dv/unit/ebuf/afa_esched_tb.f"],
        toplevel="afa_esched_tb",
        test_module="esched_tests",
        test_dir=HERE,
    )


def test_esched_layout_size():
    for module in ("esched_tests", "esched_flag_tests", "esched_credit_case_tests"):
        print(f"running {module} at SIZE_LAYOUT")
        runner.run(
            name=f"{module}_layout",
            build="esched_unit_layout",
            file_lists=["dv/unit/ebuf/afa_esched_tb.f"],
            toplevel="afa_esched_tb",
            test_module=module,
            test_dir=HERE,
            parameters={"LAYOUT_SIZE": 1},
        )

"""Pytest entry for the packet ingress unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_pkt_in():
    runner.run(
        name="pkt_in_unit",
        file_lists=["dv/unit/pkt_in/afa_pkt_in_tb.f"],
        toplevel="afa_pkt_in_tb",
        test_module="pkt_in_tests",
        test_dir=HERE,
    )

"""Fabric link unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = [
    "rtl/afa_pkg.sv",
    "rtl/lib/afa_ram_1r1w.sv",
    "rtl/check/afa_ram_1r1w_check.sv",
    "rtl/afa_link_tx.sv",
    "rtl/afa_link_rx.sv",
    "rtl/afa_link_asm.sv",
    "rtl/afa_link.sv",
    "rtl/check/afa_link_check.sv",
]


def test_link():
    runner.run(
        name="link",
        file_lists=[],
        toplevel="afa_link_tb",
        test_module="test_link_cases",
        test_dir=HERE,
        extra_sources=[runner.RTL_ROOT / path for path in SOURCES] + [HERE / "afa_link_tb.sv"],
    )

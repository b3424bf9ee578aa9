"""Spray unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = [
    "rtl/afa_pkg.sv",
    "rtl/if/afa_pick_if.sv",
    "rtl/if/afa_icell_if.sv",
    "rtl/if/afa_ctl_if.sv",
    "rtl/if/afa_ltx_if.sv",
    "rtl/if/afa_txcell_if.sv",
    "rtl/if/afa_route_if.sv",
    "rtl/if/afa_rxcell_if.sv",
    "rtl/if/afa_reg_if.sv",
    "rtl/lib/afa_ram_1r1w.sv",
    "rtl/check/afa_ram_1r1w_check.sv",
    "rtl/afa_spray_data.sv",
    "rtl/afa_spray_ctrl.sv",
    "rtl/afa_spray_loop.sv",
    "rtl/afa_spray.sv",
    "rtl/check/afa_spray_check.sv",
    "rtl/check/afa_spray_data_check.sv",
]


def test_spray():
    runner.run(
        name="spray",
        file_lists=[],
        toplevel="afa_spray_tb",
        test_module="test_spray_cases",
        test_dir=HERE,
        extra_sources=[runner.RTL_ROOT / path for path in SOURCES] + [HERE / "afa_spray_tb.sv"],
    )

"""Receive arbiter unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

SOURCES = [
    "rtl/afa_pkg.sv",
    "rtl/if/afa_lrx_if.sv",
    "rtl/if/afa_rxcell_if.sv",
    "rtl/if/afa_ctl_if.sv",
    "rtl/if/afa_peer_if.sv",
    "rtl/if/afa_reg_if.sv",
    "rtl/afa_rxarb_skid.sv",
    "rtl/afa_rxarb_queue.sv",
    "rtl/check/afa_rxarb_queue_check.sv",
    "rtl/check/afa_rxarb_check.sv",
    "rtl/afa_rxarb.sv",
]


def test_rxarb():
    runner.run(
        name="rxarb",
        file_lists=[],
        toplevel="afa_rxarb_tb",
        test_module="test_rxarb_cases",
        test_dir=HERE,
        extra_sources=[runner.RTL_ROOT / path for path in SOURCES] + [HERE / "afa_rxarb_tb.sv"],
    )


def test_rxarb_layout_size():
    runner.run(
        name="rxarb_layout",
        file_lists=[],
        toplevel="afa_rxarb_tb",
        test_module="test_rxarb_cases",
        test_dir=HERE,
        extra_sources=[runner.RTL_ROOT / path for path in SOURCES] + [HERE / "afa_rxarb_tb.sv"],
        parameters={"LAYOUT_SIZE": 1},
    )

"""Mesh integration test entry"""

import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "common"))

import runner  # noqa: E402

TEST_DIR = ROOT / "dv" / "top"


def test_mesh():
    runner.run(
        name="top_mesh",
        file_lists=("rtl/afa_top.f", "rtl/afa_check.f"),
        toplevel="afa_tb_mesh",
        test_module="mesh_tests",
        test_dir=TEST_DIR,
        extra_sources=(TEST_DIR / "afa_tb_mesh.sv",),
    )


def test_mesh_initial_ones():
    # Start every flop and RAM at ones, so that any valid bit that reset misses is set
    runner.run(
        name="top_mesh_initial_ones",
        build="top_mesh",
        file_lists=("rtl/afa_top.f", "rtl/afa_check.f"),
        toplevel="afa_tb_mesh",
        test_module="mesh_tests",
        test_dir=TEST_DIR,
        extra_sources=(TEST_DIR / "afa_tb_mesh.sv",),
        testcase="single_packets",
        initial="ones",
    )

"""Pytest entry for the egress buffer unit testbench."""

import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))

import runner  # noqa: E402


def test_ebuf():
    runner.run(
        name="ebuf_unit",
        file_lists=["dv/unit/ebuf/afa_ebuf_tb.f"],
        toplevel="afa_ebuf_tb",
        test_module="ebuf_tests",
        test_dir=HERE,
        public_depth=2,
    )


def test_ebuf_police_latency():
    runner.run(
        name="ebuf_police_latency",
        file_lists=["dv/unit/ebuf/afa_ebuf_tb.f"],
        toplevel="afa_ebuf_tb",
        test_module="ebuf_latency_tests",
        test_dir=HERE,
        public_depth=2,
        build="ebuf_unit",
    )


def test_ebuf_full_size():
    runner.run(
        name="ebuf_unit_full",
        file_lists=["dv/unit/ebuf/afa_ebuf_tb.f"],
        toplevel="afa_ebuf_tb",
        test_module="ebuf_onset_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
        public_depth=2,
    )


def test_ebuf_queue():
    runner.run(
        name="ebuf_queue_unit",
        file_lists=["dv/unit/ebuf/afa_ebuf_queue_tb.f"],
        toplevel="afa_ebuf_queue_tb",
        test_module="ebuf_queue_tests",
        test_dir=HERE,
    )


def test_ebuf_queue_full_size():
    runner.run(
        name="ebuf_queue_unit_full",
        file_lists=["dv/unit/ebuf/afa_ebuf_queue_tb.f"],
        toplevel="afa_ebuf_queue_tb",
        test_module="ebuf_queue_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
    )


def test_ebuf_start():
    runner.run(
        name="ebuf_start",
        build="ebuf_unit",
        file_lists=["dv/unit/ebuf/afa_ebuf_tb.f"],
        toplevel="afa_ebuf_tb",
        test_module="ebuf_start_tests",
        test_dir=HERE,
        public_depth=2,
    )


def test_ebuf_start_full_size():
    runner.run(
        name="ebuf_start_full",
        build="ebuf_unit_full",
        file_lists=["dv/unit/ebuf/afa_ebuf_tb.f"],
        toplevel="afa_ebuf_tb",
        test_module="ebuf_start_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
        public_depth=2,
    )

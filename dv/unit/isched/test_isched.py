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
        testcase=["multicast_rate_all_links", "multicast_rate_one_class"],
    )


def test_isched_multicast_rate_mixed_full_size():
    runner.run(
        name="isched_unit_full_mixed",
        build="isched_unit_full",
        file_lists=["dv/unit/isched/afa_isched_tb.f"],
        toplevel="afa_isched_tb",
        test_module="isched_mcast_rate_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
        testcase=["multicast_rate_mixed_sizes"],
    )


# Unicast cases whose start eligibility and age-out marks are refreshed 16 groups a cycle at full
# size, against every group each cycle at the reduced size
FULL_SIZE_UNICAST = ["start_rule_complete", "stream_lock", "shared_stream_turns",
                     "abandon_and_flush", "age_out_waits_for_running", "random_traffic",
                     "one_voq_line_rate", "one_destination_200_bytes",
                     "one_destination_mixed_sizes"]


def test_isched_unicast_full_size():
    runner.run(
        name="isched_unit_full_unicast",
        build="isched_unit_full",
        file_lists=["dv/unit/isched/afa_isched_tb.f"],
        toplevel="afa_isched_tb",
        test_module="isched_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
        testcase=FULL_SIZE_UNICAST,
    )


def test_isched_multicast_relink_full_size():
    runner.run(
        name="isched_unit_full_relink",
        build="isched_unit_full",
        file_lists=["dv/unit/isched/afa_isched_tb.f"],
        toplevel="afa_isched_tb",
        test_module="isched_tests",
        test_dir=HERE,
        parameters={"FULL_SIZE": 1},
        testcase=["multicast_relink_behind_locked_packet", "multicast_relink_second_loss"],
    )


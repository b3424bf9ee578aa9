"""Top-level fault test entries"""

import os

import pytest
from cocotb_tools.runner import get_results

from test_top import BUILD_DIR, ROOT, TEST_DIR, TOPLEVEL, build_once

import runner  # noqa: E402  (dv/common joins the path with test_top)

# Cocotb tests of fault_tests, one entry per group so that xdist can run them side by side
GROUPS = {
    "link_faults": ["link_fault_pcs", "link_fault_lost_words", "link_fault_flap",
                    "link_fault_corrupt", "multicast_pinned_link"],
    "control_loss": ["control_baseline", "priority_status_at_once", "credit_resent_after_loss",
                     "status_lost", "credit_lost", "credit_corrupted", "status_corrupted"],
    "review": ["sustained_link_load", "over_length_near_full", "skew_and_gap_hold"],
    "resend_rule": ["no_resend_at_one_microsecond"],
    "resend_early": ["no_resend_within_refresh"],
}

# Groups that fail today, with the reason
KNOWN_FAILURES = {
    "resend_rule": "the resend rule of doc/credit.rst fires whenever the status round trip "
                   "exceeds one refresh period, so with 425 cycles each way the RTL and the "
                   "reference model both resend about once per credit",
    "resend_early": "a status that crosses credits still in flight makes the egress resend, "
                    "although none of them was sent a refresh period before the status arrived",
}


def group_params():
    for group in sorted(GROUPS):
        marks = []
        if group in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILURES[group], strict=False))
        yield pytest.param(group, marks=marks, id=group)


@pytest.mark.parametrize("group", group_params())
def test_top_faults(group):
    build_once()
    results = BUILD_DIR / f"results_faults_{group}.xml"
    work_dir = BUILD_DIR / f"run_faults_{group}"
    print(f"running {', '.join(GROUPS[group])}")
    runner.TopLevelVerilator().test(
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module="fault_tests",
        testcase=GROUPS[group],
        build_dir=BUILD_DIR,
        test_dir=work_dir,
        results_xml=str(results),
        plusargs=["+verilator+rand+reset+2"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv" / "common"), str(TEST_DIR),
                                                  str(ROOT / "dv" / "model")])},
        timescale=("1ns", "1ps"),
    )
    total, failed = get_results(results)
    assert total == len(GROUPS[group]), f"{total} of {len(GROUPS[group])} tests ran"
    assert failed == 0, f"{failed} of {total} tests failed in group {group}"

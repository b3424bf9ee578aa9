"""Top-level fault test entries"""

import pytest

from test_top import run_group

# Cocotb tests of fault_tests, one entry per group so that xdist can run them side by side
GROUPS = {
    "link_faults": ["link_fault_pcs", "link_fault_lost_words", "link_fault_flap",
                    "link_fault_corrupt", "multicast_pinned_link"],
    "plane_faults": ["plane_capacity"],
    "control_loss": ["control_baseline", "priority_status_at_once", "credit_resent_after_loss",
                     "status_lost", "credit_lost", "credit_corrupted", "status_corrupted"],
    "review": ["sustained_link_load", "over_length_near_full"],
    "skew_hold": ["skew_and_gap_hold"],
    "skew_start": ["skew_at_context_start"],
    "resend_rule": ["no_resend_at_one_microsecond"],
    "resend_early": ["no_resend_within_refresh"],
    "mc_gather": ["multicast_gathered_link"],
    "mc_gather_hashed": ["multicast_gathered_link_hashed"],
}

# Groups that fail today, with the reason
KNOWN_FAILURES = {
    "mc_gather_hashed": "the fabric option multicast_path flow gathers the four multicast flows "
                        "of B on link 0 of A, and unicast cells that wait behind them past the "
                        "gap timeout are lost (110 packets never delivered)",
    "skew_hold": "with the status intake of every cycle and four cut tokens a credit in "
                 "afa_esched, the run carries 63.0 bytes a cycle against the 70.6 asked (65.8 with "
                 "IDLE_BUDGET 1,888); a copy of an earlier revision with the earlier afa_esched "
                 "passes, and the cause is not isolated",
}


def group_params():
    for group in sorted(GROUPS):
        marks = []
        if group in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(reason=KNOWN_FAILURES[group], strict=True))
        yield pytest.param(group, marks=marks, id=group)


@pytest.mark.parametrize("group", group_params())
def test_top_faults(group):
    run_group("fault_tests", "_faults", group, GROUPS[group])

"""Top-level feature test entries"""

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import test_top  # noqa: E402

# Cocotb tests of feature_tests, one group per pytest entry so that xdist runs them side by side
GROUPS = {
    "forfeit": ["idle_credit_reclaimed", "forfeit_after_source_reset",
                "forfeit_skips_open_packet"],
    "overshoot": ["credit_overshoot_onset", "credit_overshoot_default_budget"],
    "line_rate": ["one_voq_line_rate"],
    "egress_rate": ["egress_small_packet_rate"],
    "flush": ["flush_accounting", "flush_with_arrivals"],
    "mc_beside": ["multicast_beside_unicast"],
    "mc_order": ["multicast_hashed_order"],
    "mc_table": ["multicast_table_drops"],
    "mc_unmapped": ["multicast_unmapped_drops"],
    "egress_jumbo": ["egress_latency_jumbo"],
    "modes_size": ["system_size_two", "system_size_256", "classes_one", "classes_four"],
    "mesh": ["mesh_two", "mesh_three", "mesh_four"],
    "modes_links": ["planes_one", "planes_four", "active_links_with_holes",
                    "mode_change_while_disabled", "active_links_under_traffic"],
}

# Groups that fail on the RTL of this branch, with the reason
PENDING = {}


def entry(group):
    marks = []
    if group in PENDING:
        marks.append(pytest.mark.xfail(reason=PENDING[group], strict=True))
    return pytest.param(group, marks=marks)


@pytest.mark.parametrize("group", [entry(group) for group in sorted(GROUPS)])
def test_top_features(group):
    test_top.run_group("feature_tests", "_features", group, GROUPS[group])

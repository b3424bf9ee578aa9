"""Credit checker of the top tests"""

import logging
import pathlib
import sys
import types

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path[:0] = [str(ROOT / "dv" / "top"), str(ROOT / "dv" / "common"), str(ROOT / "dv" / "model")]

from credit_tests import GrantChecker  # noqa: E402
from cell_codec import (  # noqa: E402
    CELL_CREDIT, CELL_STATUS, control_cell, credit_payload, status_payload,
)
from system_config import VOQS_PER_GROUP, SystemConfig  # noqa: E402

SOURCE = 2
SESSION = 1


def checker():
    fabric = types.SimpleNamespace(rtl_delivery_listeners=[], rtl_cell_listeners=[])
    env = types.SimpleNamespace(config=SystemConfig(system_size=4), fabric=fabric, now=0,
                                log=logging.getLogger("grant_checker"))
    grants = GrantChecker(env, 0, [])
    flow = min(f for f, entry in grants.table.items() if entry.source == SOURCE)
    return env, grants, flow


def status(grants, flow, enqueued, credit, now):
    entry = grants.table[flow]
    index = entry.source_voq % VOQS_PER_GROUP
    pairs = [(0, 0)] * VOQS_PER_GROUP
    pairs[index] = (enqueued, credit)
    payload = status_payload(flow - index, entry.source_voq - index, SESSION, pairs)
    grants.on_delivery(0, 0, control_cell(CELL_STATUS, SOURCE, 0, payload), now)


def credit(env, grants, flow, granted, now):
    env.now = now
    payload = credit_payload(SESSION, [(grants.table[flow].source_voq, granted)])
    grants.on_cell(0, 0, control_cell(CELL_CREDIT, 0, SOURCE, payload))


def test_overtaken_cut_grant():
    env, grants, flow = checker()

    # Cut to R 60 and then to R 84, with the second cell leaving first
    status(grants, flow, 56, 56, 100)
    status(grants, flow, 60, 56, 200)
    status(grants, flow, 84, 56, 207)
    print("G 84 leaves three cycles before G 60")
    credit(env, grants, flow, 84, 231)
    credit(env, grants, flow, 60, 234)
    assert grants.errors == []
    assert (grants.grant_count, grants.cuts, grants.late_count) == (2, 2, 1)


def test_older_grant_without_room():
    env, grants, flow = checker()
    status(grants, flow, 56, 0, 100)
    credit(env, grants, flow, 32, 120)
    credit(env, grants, flow, 56, 300)
    print("G 40 after G 32 and G 56, neither of which left room for it")
    credit(env, grants, flow, 40, 320)
    assert len(grants.errors) == 1 and "sent G 40 behind G 56" in grants.errors[0]

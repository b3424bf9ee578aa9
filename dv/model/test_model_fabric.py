"""Fabric model framing and reachability checks"""

import random

import pytest

from cell_codec import CELL_MCAST, CELL_UNICAST, IDLE_WORDS, Cell
from clos_fabric import ClosFabric
from system_config import SystemConfig

ADAPTER, LINK = 0, 3


def fabric():
    model = ClosFabric(SystemConfig(system_size=4), seed="framing", rtl_adapters=(ADAPTER,))
    model.record_paths()
    return model


def data_words(cell_type=CELL_UNICAST, seq=5):
    payload = bytes(range(200))
    cell = Cell(cell_type=cell_type, source=ADAPTER, dest=1, tclass=2, seq=seq, sop=1, eop=1,
                length=len(payload), payload=payload).seal()
    return cell.words(fc=0)


def send(model, word, ctrl, now):
    """One word on LINK and idle words on every other link."""
    data = 0
    mask = 0
    for link in range(model.links):
        data |= (word if link == LINK else IDLE_WORDS[0]) << (128 * link)
        mask |= (ctrl if link == LINK else 1) << link
    model.rtl_tx(ADAPTER, data, mask, now)


def send_cut(model, words, sent, start=100):
    """Send the header and sent payload words, then idle words."""
    now = start
    for index, word in enumerate(words[:1 + sent]):
        send(model, word, int(index == 0), now)
        now += 1
    model.rtl_idle(ADAPTER, (1 << model.links) - 1, 0, now)
    return now


def cut_paths(model):
    return [path for paths in model.paths.values() for path in paths if path.cut]


def test_idle_inside_cell_on_up_link_fails():
    model = fabric()
    send_cut(model, data_words(), 4)
    print(model.errors)
    assert len(model.errors) == 1 and "idle word inside a cell" in model.errors[0]
    assert cut_paths(model) == []


def test_cut_after_adapter_takes_link_down():
    model = fabric()
    model.adapter_link_down(ADAPTER, LINK, 102, 500)
    words = data_words(CELL_MCAST)
    cut_at = send_cut(model, words, 4)
    print(model.errors, model.stats)
    assert model.errors == []
    [path] = cut_paths(model)
    assert path.lost == [("cut", ADAPTER, LINK, cut_at)]
    assert path.sent == 100 and path.cell.payload == bytes(range(64))


def test_cut_before_the_down_indication_fails():
    model = fabric()
    model.adapter_link_down(ADAPTER, LINK, 200, 500)
    send_cut(model, data_words(), 4)
    print(model.errors)
    assert len(model.errors) == 1 and cut_paths(model) == []


def test_header_inside_cell_fails_while_adapter_link_down():
    model = fabric()
    model.adapter_link_down(ADAPTER, LINK, 0, 500)
    words = data_words()
    for index, word in enumerate(words[:3] + data_words(seq=6)):
        send(model, word, int(index in (0, 3)), 100 + index)
    print(model.errors)
    assert len(model.errors) == 1 and "control word inside a cell" in model.errors[0]


def test_cut_on_failed_link_is_recorded():
    model = fabric()
    words = data_words()
    for index, word in enumerate(words[:3]):
        send(model, word, int(index == 0), 100 + index)
    model.fail_link(ADAPTER, LINK, line="pcs", now=103)
    send(model, words[3], 0, 103)
    model.rtl_idle(ADAPTER, (1 << model.links) - 1, 0, 104)
    print(model.errors, model.stats)
    assert model.errors == []
    [path] = cut_paths(model)
    assert path.lost == [("cut", ADAPTER, LINK, 104)]
    assert path.cell.payload == bytes(range(48))


def working_links(model, adapter, plane):
    return [link for link in range(plane, model.links, model.planes)
            if model.ports[(adapter, link)].up]


@pytest.mark.parametrize("planes, failures", [(2, 2), (4, 4), (1, 3)])
def test_rows_name_each_destination_by_plane_capacity(planes, failures):
    config = SystemConfig(system_size=8, plane_count=planes)
    model = ClosFabric(config, seed=f"rows-{planes}", rtl_adapters=(0,))
    rng = random.Random(f"rows-{planes}-{failures}")
    for adapter in range(config.system_size):
        for link in rng.sample(range(model.links), rng.randrange(failures + 1)):
            model.fail_link(adapter, link)
    rows = model.reach_rows()
    checked = 0
    for plane in range(planes):
        for source in range(config.system_size):
            own = working_links(model, source, plane)
            for dest in range(config.system_size):
                theirs = working_links(model, dest, plane)
                named = [link for link in own if rows[(source, link)] >> dest & 1]
                assert len(named) == min(len(own), len(theirs)), \
                    f"plane {plane}: {dest} named on {named} of {source}'s links {own}, " \
                    f"{dest} has {theirs}"
                checked += 1
    print(f"{checked} (plane, source, destination) triples as the capacity rule gives")
    for (adapter, link), port in model.ports.items():
        assert port.up or not rows[(adapter, link)], f"row on failed link {link} of {adapter}"


def test_rows_follow_failures_and_dead_middles():
    config = SystemConfig(system_size=4, plane_count=2)
    model = ClosFabric(config, seed="rows-follow", rtl_adapters=(0,))
    full = model.reach_rows()
    assert all(row == 0b1111 for row in full.values()), "rows with every link working"
    for link in (0, 2):
        model.fail_link(1, link)
    rows = model.reach_rows()
    named = {source: [link for link in range(0, model.links, 2) if rows[(source, link)] >> 1 & 1]
             for source in (0, 2, 3)}
    print("adapter 1 named on plane-0 links", named)
    assert all(len(links) == 2 for links in named.values())
    model.restore_link(1, 0)
    model.restore_link(1, 2)
    assert model.reach_rows() == full, "rows did not return with the links"
    model.failed_middles = {(1, middle) for middle in range(model.middles)}
    rows = model.reach_rows()
    assert all(rows[(adapter, link)] == 0 for adapter in range(4) for link in range(1, 8, 2))
    assert all(rows[(adapter, link)] == 0b1111 for adapter in range(4) for link in range(0, 8, 2))


def test_multicast_cell_holds_one_backlog_place():
    config = SystemConfig(system_size=4, mc_groups={9: {1: 0, 2: 0, 3: 0}})
    model = ClosFabric(config, seed="mc-backlog", rtl_adapters=())
    payload = bytes(64)
    cell = Cell(cell_type=CELL_MCAST, source=0, dest=9, tclass=1, seq=0, sop=1, eop=1,
                length=len(payload), payload=payload).seal()
    model.inject(0, 0, cell, 0)
    source = model.ports[(0, 0)]
    queued = [port for port in model.ports.values() if port.queue]
    print(f"{len(queued)} copies queued, source backlog {source.backlog}")
    assert len(queued) == 3 and source.backlog == 1

    # Release the place only when the last copy leaves
    for count, port in enumerate(queued, 1):
        assert model.next_for(port, 1000, False) is not None
        assert source.backlog == (0 if count == len(queued) else 1)


def test_multicast_copy_keeps_link_position():
    config = SystemConfig(system_size=4, mc_groups={9: {1: 0, 2: 0}})
    model = ClosFabric(config, seed="mc-position", rtl_adapters=())
    payload = bytes(64)

    # Send one cell of each class of a group on every link of adapter 0
    for link in range(model.links):
        for tclass in range(8):
            cell = Cell(cell_type=CELL_MCAST, source=0, dest=9, tclass=tclass, seq=0, sop=1,
                        eop=1, length=len(payload), payload=payload).seal()
            model.inject(0, link, cell, 0)

    # Expect every copy on the member's link that has the sending link's number
    for (adapter, link), port in sorted(model.ports.items()):
        if adapter in (1, 2):
            print(f"adapter {adapter} link {link}: {len(port.queue)} copies")
            assert len(port.queue) == 8
            assert all(copy.meta["from"] == (0, link) for _, _, copy in port.queue)


def test_member_link_failure_moves_only_its_flows():
    config = SystemConfig(system_size=4, mc_groups={group: {1: 0} for group in range(9, 17)})
    model = ClosFabric(config, seed="mc-failure", rtl_adapters=())
    payload = bytes(64)

    def member_links():
        """Send one cell of each (group, class) flow on every link of adapter 0, and return the
        link of adapter 1 that each copy reached."""
        for port in model.ports.values():
            port.queue.clear()
        for link in range(model.links):
            for group in range(9, 17):
                for tclass in range(8):
                    cell = Cell(cell_type=CELL_MCAST, source=0, dest=group, tclass=tclass, seq=0,
                                sop=1, eop=1, length=len(payload), payload=payload).seal()
                    model.inject(0, link, cell, 0)
        reached = {}
        for (adapter, link), port in model.ports.items():
            if adapter == 1:
                for _, _, copy in port.queue:
                    reached[(copy.meta["from"][1], copy.dest, copy.tclass)] = link
        return reached

    # Fail one link of the member, then send the same flows again
    failed = model.planes + 1
    before = member_links()
    model.fail_link(1, failed)
    after = member_links()
    moved = {flow: after[flow] for flow, link in before.items() if link == failed}
    kept = [flow for flow, link in before.items() if link != failed and after[flow] == link]
    print(f"{len(moved)} flows moved off link {failed} to links {sorted(set(moved.values()))}, "
          f"{len(kept)} of {len(before) - len(moved)} others kept their link")
    assert moved and len(after) == len(before)
    assert len(kept) == len(before) - len(moved)
    assert all(link % model.planes == 1 and link != failed for link in moved.values())
    assert len(set(moved.values())) == model.links // model.planes - 1

    # Keep the moved flows where they are once the link is back
    model.ports[(1, failed)].up = True
    assert member_links() == after

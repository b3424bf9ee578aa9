"""Models joined through the fabric model"""

import pytest

from adapter_model import Packet
from model_system import ModelSystem
from system_config import SystemConfig
from traffic_patterns import TrafficGenerator

WARMUP = 1500


def system(seed, **fabric_args):
    config = SystemConfig(system_size=4, mc_groups={7: {1: 2, 2: 0, 3: 3}})
    return ModelSystem(config, seed=seed, **fabric_args)


@pytest.mark.parametrize("pattern", ["uniform", "permutation", "hotspot"])
def test_admissible_patterns_deliver_everything(pattern):
    models = system(f"{pattern}-fabric")
    models.run(WARMUP)
    traffic = TrafficGenerator(f"{pattern}-traffic", range(4), range(4), models.config.ports_used,
                               pattern=pattern, load=0.5)
    models.run(6000, traffic)
    models.drain()
    print(pattern, models.scoreboard.summary())
    assert models.scoreboard.errors == []
    assert models.scoreboard.lost() == []
    assert models.scoreboard.delivered > 200
    assert models.fabric.stats["cells_unreachable"] == 0


def test_link_failure_loses_only_its_cells():
    models = system("link-fail-fabric", min_delay=30, max_delay=200)
    models.run(WARMUP)
    traffic = TrafficGenerator("link-fail-traffic", range(4), range(4), models.config.ports_used,
                               load=0.5)
    models.run(2000, traffic)
    lost_cells = models.fabric.stats["cells_lost_link_down"]
    models.fabric.fail_link(2, 3)
    print("link 3 of adapter 2 failed")
    models.run(4000, traffic)
    models.drain(40000)
    board = models.scoreboard
    print(board.summary(), "cells lost", models.fabric.stats["cells_lost_link_down"] - lost_cells)
    assert board.errors == []
    assert len(board.lost()) <= models.fabric.stats["cells_lost_link_down"] - lost_cells + 2
    assert all(key[0] == 2 for key, _ in board.lost())


def test_dropped_and_corrupted_cells():
    models = system("drop-fabric")
    dropped = []
    corrupted = []

    def drop(adapter, link, cell):
        if cell.is_data and cell.source == 1 and cell.dest == 3 and cell.seq % 7 == 3 \
                and len(dropped) < 3:
            dropped.append(cell.seq)
            return True
        return False

    def corrupt(adapter, link, cell):
        if cell.is_data and cell.source == 0 and cell.seq == 11 and not corrupted:
            corrupted.append(cell.seq)
            return True
        return False

    models.fabric.drop_hook = drop
    models.fabric.corrupt_hook = corrupt
    models.run(WARMUP)
    traffic = TrafficGenerator("drop-traffic", range(4), range(4), models.config.ports_used,
                               load=0.4)
    models.run(5000, traffic)
    models.drain()
    board = models.scoreboard
    print(board.summary(), "dropped", dropped, "corrupted", corrupted)
    assert board.errors == []
    assert 1 <= len(board.lost()) <= len(dropped) + len(corrupted)
    assert models.adapters[3].counters["gap_timeouts"] >= 1


def test_peer_reset_under_load():
    models = system("reset-fabric")
    models.run(WARMUP)
    traffic = TrafficGenerator("reset-traffic", range(4), range(4), models.config.ports_used,
                               load=0.5)
    models.run(2000, traffic)
    reset_at = models.now
    models.adapters[2].reset(reset_at)
    print("adapter 2 reset")
    models.run(4000, traffic)
    models.drain(40000)
    board = models.scoreboard
    print(board.summary())
    assert board.errors == []
    assert all(key[0] == 2 or key[1] == 2 for key, _ in board.lost())
    assert all(packet.time < reset_at for _, packet in board.lost())


def test_multicast_reaches_every_member():
    models = system("mc-fabric")
    models.run(WARMUP)
    for index in range(6):
        models.offer(Packet(data=bytes([index]) * (100 + 300 * index), mcast=1, mc_group=7,
                            tclass=index % 2, source=0, ident=index))
        models.run(50)
    models.drain()
    board = models.scoreboard
    print(board.summary())
    assert board.errors == [] and board.lost() == []
    assert board.delivered == 18


@pytest.mark.parametrize("forfeit", [0, 4])
def test_quiet_flows_return_idle_credit(forfeit):
    models = system(f"forfeit-{forfeit}-fabric")
    models.config.timers["forfeit"] = forfeit
    refresh = models.config.timers["refresh"]
    models.run(WARMUP)
    dest = models.adapters[1]
    ports = models.config.ports_used
    for source in (0, 2, 3):
        for port in range(ports):
            for tclass in range(8):
                models.offer(Packet(data=bytes([tclass]) * 1000, dest=1, port=port,
                                    tclass=tclass, source=source))
    peak = 0
    for _ in range(200):
        if not models.scoreboard.outstanding():
            break
        models.run(128)
        peak = max(peak, dest.idle_credit())
    print("peak idle credit at the destination during the burst", peak)
    assert peak > models.config.idle_budget - 200

    # Wait past the forfeit bound, then send once more on one VOQ
    models.run((max(forfeit, 1) + 2) * refresh)
    idle = dest.idle_credit()
    models.offer(Packet(data=b"n" * 1000, dest=1, port=1, tclass=5, source=0))
    models.drain()
    models.run(2 * refresh)
    queue = models.adapters[0].voqs[models.config.voq_base(1, 1) + 5]
    held = queue.credit - queue.dequeued
    print(f"forfeit {forfeit}: idle credit {idle} before the packet, VOQ holds {held} after it")
    assert models.scoreboard.errors == [] and models.scoreboard.lost() == []
    if forfeit:
        assert idle == 0 and held > 0
    else:
        assert idle > models.config.idle_budget - 200 and held == 0

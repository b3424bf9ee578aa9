"""Direct mesh links between adapters"""

import heapq

from clos_fabric import ClosFabric
from cell_codec import CELL_MCAST, CELL_REACH

# Links of each adapter pair, so that every adapter uses all eight of its links
PAIR_LINKS = {
    2: {(0, 1): 8},
    3: {(0, 1): 4, (0, 2): 4, (1, 2): 4},
    4: {(0, 1): 3, (2, 3): 3, (0, 2): 3, (1, 3): 3, (0, 3): 2, (1, 2): 2},
}


def mesh_wiring(size):
    """(adapter, link) -> (peer, peer link), links handed out in order."""
    next_link = [0] * size
    wiring = {}
    for (first, second), count in PAIR_LINKS[size].items():
        for _ in range(count):
            near, far = (first, next_link[first]), (second, next_link[second])
            wiring[near] = far
            wiring[far] = near
            next_link[first] += 1
            next_link[second] += 1
    return wiring


class MeshFabric(ClosFabric):
    """Point-to-point links with a fixed delay each, in place of the fabric elements."""

    def __init__(self, config, wiring, seed="mesh", rtl_adapters=(), min_delay=10,
                 max_delay=40, jitter=0):
        super().__init__(config, seed=seed, rtl_adapters=rtl_adapters, min_delay=min_delay,
                         max_delay=max_delay, jitter=jitter)
        self.wiring = wiring
        for key, port in self.ports.items():
            if key not in wiring:
                port.up = False

    def send_reach(self, now):
        """Adapters send their own beacons in mesh mode."""

    def peer_of(self, adapter, link):
        return self.wiring[(adapter, link)][0]

    def inject(self, adapter, link, cell, now):
        source = self.ports[(adapter, link)]
        if not source.up:
            self.stats["cells_in_on_down_link"] += 1
            return
        target = self.ports[self.wiring[(adapter, link)]]
        if not target.up:
            self.stats["cells_lost_link_down"] += 1
            return

        # Pass beacons straight through, ahead of queued cells
        if cell.cell_type == CELL_REACH:
            copy = cell.copy()
            copy.dest = target.adapter
            target.control.append(copy)
            self.stats["beacons"] += 1
            return
        if self.ingress_hook:
            self.ingress_hook(adapter, link, cell, now)
        if self.drop_hook and self.drop_hook(adapter, link, cell):
            self.stats["cells_dropped"] += 1
            return
        if cell.cell_type != CELL_MCAST and cell.dest != target.adapter:
            self.errors.append(f"cycle {now}: adapter {adapter} sent a cell for {cell.dest} on "
                               f"link {link}, which reaches adapter {target.adapter}")
            return
        self.stats["cells_in"] += 1
        path = (adapter, link)
        if path not in self.path_delay:
            self.path_delay[path] = self.rng.randint(self.min_delay, self.max_delay)
        ready = now + self.path_delay[path] + self.rng.randint(0, self.jitter)
        ready = max(ready, self.path_last[path])
        self.path_last[path] = ready
        copy = cell.copy()
        copy.meta["from"] = path
        source.backlog += 1
        self.order += 1
        heapq.heappush(target.queue, (ready, self.order, copy))

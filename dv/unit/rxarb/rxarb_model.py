"""Cycle model of the receive arbiter: the data cell order, and the lanes, queues and drop rule
of the control side."""

CTRL_LANES = 2
STATUS, CREDIT, REACH = range(3)
DEPTHS = {STATUS: 32, CREDIT: 16, REACH: 16}
CELL_STATUS, CELL_CREDIT, CELL_REACH = 3, 4, 5
KIND_OF_TYPE = {CELL_STATUS: STATUS, CELL_CREDIT: CREDIT, CELL_REACH: REACH}


def round_robin(requests, last):
    """Lowest requester above the last grant, else the lowest requester."""
    if not requests:
        return None
    above = [source for source in requests if last is None or source > last]
    return min(above) if above else min(requests)


def oldest_data_cell(requests, since):
    """Source of the data cell taken next: the cell presented first, and among cells presented
    in the same cycle the one of the lowest source."""
    return min(requests, key=lambda source: (since[source], source), default=None)


def oldest_first_takes(due, cycles):
    """Cycle in which each cell is taken when the output is always ready. due[source] lists the
    cycles from which the cells of a source can be presented. A source presents one cell at a
    time, so a cell is presented at its due cycle or in the cycle after its predecessor is taken.
    """
    pending = [list(cycles_due) for cycles_due in due]
    since = [None] * len(due)
    taken = [[] for _ in due]
    for cycle in range(cycles):
        for source, queue in enumerate(pending):
            if since[source] is None and queue and queue[0] <= cycle:
                queue.pop(0)
                since[source] = cycle
        requests = [source for source in range(len(due)) if since[source] is not None]
        source = oldest_data_cell(requests, since)
        if source is not None:
            taken[source].append(cycle)
            since[source] = None
    return taken


class ControlModel:
    """Control cells from the sources to the status, credit and reachability outputs.

    Source s belongs to lane s mod CTRL_LANES. Each lane takes its round-robin choice every cycle
    and registers it. In the next cycle the registered cells are written to their queues in lane
    order while the queue holds fewer than its depth, counting its output register and the cells
    written before them in the same cycle. A cell that finds no room is dropped. The oldest queued
    cell moves to the output register when that register is empty or taken.
    """

    def __init__(self, sources, adapter_id):
        self.sources = sources
        self.adapter_id = adapter_id
        self.last = [None] * CTRL_LANES
        self.stage = [None] * CTRL_LANES
        self.stored = {kind: [] for kind in DEPTHS}
        self.out = {kind: None for kind in DEPTHS}
        self.drops = {kind: 0 for kind in DEPTHS}
        self.peak = {kind: 0 for kind in DEPTHS}

    def kind(self, cell_type, dest, running):
        """Queue of a control cell, or None when it is discarded."""
        if not running or cell_type not in KIND_OF_TYPE:
            return None
        if cell_type == CELL_CREDIT and dest != self.adapter_id:
            return None
        return KIND_OF_TYPE[cell_type]

    def grants(self, presented):
        """Sources whose control cell is taken this cycle, given presented[source] or None."""
        chosen = []
        for lane in range(CTRL_LANES):
            requests = [s for s in range(lane, self.sources, CTRL_LANES) if presented[s]]
            choice = round_robin(requests, self.last[lane])
            if choice is not None:
                chosen.append(choice)
        return chosen

    def outputs(self):
        return dict(self.out)

    def clock(self, presented, ready, running):
        """Advance one edge. presented[source] is (cell_type, dest, entry) or None, ready[kind]
        is the consumer's ready, and the cells leaving the outputs are returned by kind."""
        left = {kind: self.out[kind] for kind in DEPTHS if self.out[kind] is not None and ready[kind]}

        # Queue writes from last cycle's lane registers, then the move to the output
        for kind in DEPTHS:
            level = len(self.stored[kind]) + (self.out[kind] is not None)
            written = []
            for lane in range(CTRL_LANES):
                if self.stage[lane] and self.stage[lane][0] == kind:
                    if level + len(written) < DEPTHS[kind]:
                        written.append(self.stage[lane][1])
                    else:
                        self.drops[kind] += 1
            if self.stored[kind] and (self.out[kind] is None or ready[kind]):
                self.out[kind] = self.stored[kind].pop(0)
            elif ready[kind]:
                self.out[kind] = None
            self.stored[kind] += written
            level = len(self.stored[kind]) + (self.out[kind] is not None)
            self.peak[kind] = max(self.peak[kind], level)

        # Lane choices of this cycle
        self.stage = [None] * CTRL_LANES
        for source in self.grants(presented):
            lane = source % CTRL_LANES
            self.last[lane] = source
            cell_type, dest, entry = presented[source]
            kind = self.kind(cell_type, dest, running)
            self.stage[lane] = (kind, entry) if kind is not None else None
        return left

"""Reference model of egress reordering and multicast reassembly."""

from dataclasses import dataclass, field

SEQ_MOD = 1 << 16
WINDOW = 4096
OUT_OF_WINDOW_RESYNC = 4
CLASSES = 8
MC_ENTRIES = 32


@dataclass
class Cell:
    buffer: int
    source: int
    tclass: int
    seq: int
    sop: bool
    eop: bool
    mcast: bool = False
    mc_group: int = 0
    port: int = 0
    length: int = 256


@dataclass
class Context:
    mode: str = "idle"
    generation: int = None
    expected: int = 0
    held: dict = field(default_factory=dict)
    arrival: dict = field(default_factory=dict)
    open: bool = False
    last_release: int = 0
    gather_start: int = 0
    gather_ref: int = 0
    out_of_window: int = 0


def distance(a, b):
    """Serial distance from b forward to a."""
    return (a - b) % SEQ_MOD


class ReorderModel:
    """Event model of the release stream, timed by the cycle each descriptor was accepted."""

    def __init__(self, gap_timeout, open_timeout, skew_hold):
        self.gap_timeout = gap_timeout
        self.open_timeout = open_timeout
        self.skew_hold = skew_hold
        self.contexts = {}
        self.multicast = {}
        self.releases = []
        self.counts = {"duplicates": 0, "gap_timeouts": 0, "open_timeouts": 0, "resyncs": 0,
                       "mc_table_drops": 0}
        self.now = 0

    # Output helpers
    def emit(self, action, key, cell=None):
        self.releases.append((action, key, None if cell is None else cell.buffer))

    def context(self, key):
        return self.contexts.setdefault(key, Context())

    # In-order release of one cell
    def release(self, key, ctx, cell):
        if cell.sop:
            if ctx.open:
                self.emit("abort", key)
            self.emit("deliver", key, cell)
            ctx.open = not cell.eop
        elif ctx.open:
            self.emit("deliver", key, cell)
            ctx.open = not cell.eop
        else:
            self.emit("drop", key, cell)
        ctx.expected = (ctx.expected + 1) % SEQ_MOD
        ctx.last_release = self.now

    def drain(self, key, ctx):
        while ctx.expected in ctx.held:
            cell = ctx.held.pop(ctx.expected)
            ctx.arrival.pop(cell.seq)
            self.release(key, ctx, cell)

    def first_held(self, ctx):
        return min(ctx.held, key=lambda seq: distance(seq, ctx.expected))

    def drop_held(self, key, ctx):
        for seq in sorted(ctx.held, key=lambda s: distance(s, ctx.expected)):
            self.emit("drop", key, ctx.held[seq])
        ctx.held.clear()
        ctx.arrival.clear()

    # Timers
    def deadline(self, ctx):
        if ctx.mode == "gather":
            return ctx.gather_start + self.skew_hold
        if ctx.mode == "run" and ctx.held:
            return min(ctx.arrival.values()) + self.gap_timeout
        if ctx.mode == "run" and ctx.open:
            return ctx.last_release + self.open_timeout
        return None

    def advance(self, time):
        """Fire every timer due up to time, earliest first."""
        while True:
            due = []
            for key, ctx in self.contexts.items():
                when = self.deadline(ctx)
                if when is not None and when <= time:
                    due.append((when, key))
            for key, entry in self.multicast.items():
                when = entry["last"] + self.gap_timeout
                if when <= time:
                    due.append((when, key))
            if not due:
                break
            when, key = min(due, key=lambda item: item[0])
            self.now = max(self.now, when)
            if key in self.multicast:
                self.multicast.pop(key)
                self.emit("abort", key)
            else:
                self.expire(key, self.contexts[key])
        self.now = max(self.now, time)

    def expire(self, key, ctx):
        if ctx.mode == "gather":
            self.begin(key, ctx)
        elif ctx.held:
            self.skip(key, ctx)
        else:
            self.counts["open_timeouts"] += 1
            self.emit("abort", key)
            ctx.open = False

    def skip(self, key, ctx):
        """Declare the missing cells lost and skip, again while the next held cell is overdue."""
        while True:
            self.counts["gap_timeouts"] += 1
            if ctx.open:
                self.emit("abort", key)
                ctx.open = False
            ctx.expected = self.first_held(ctx)
            self.drain(key, ctx)
            if not ctx.held:
                return
            if ctx.arrival[self.first_held(ctx)] + self.gap_timeout > self.now:
                return

    def begin(self, key, ctx):
        """End of the skew hold, start at the lowest held start of packet."""
        self.counts["resyncs"] += 1
        ctx.mode = "run"
        ctx.open = False
        base = (ctx.gather_ref - WINDOW // 2) % SEQ_MOD
        order = sorted(ctx.held, key=lambda seq: distance(seq, base))
        starts = [seq for seq in order if ctx.held[seq].sop]
        first = starts[0] if starts else order[0]
        for seq in order:
            if seq == first:
                break
            self.emit("drop", key, ctx.held.pop(seq))
            ctx.arrival.pop(seq)
        ctx.expected = first
        self.drain(key, ctx)

    # Arrivals
    def arrive(self, time, cell, generation=0):
        self.advance(time)
        if cell.mcast:
            self.multicast_arrive(cell)
            return
        key = cell.source * CLASSES + cell.tclass
        ctx = self.context(key)

        if ctx.mode == "idle":
            ctx.generation = generation
        elif ctx.generation != generation:
            if ctx.open:
                self.emit("abort", key)
            self.drop_held(key, ctx)
            ctx.mode = "run"
            ctx.generation = generation
            ctx.expected = 0
            ctx.open = False
            ctx.out_of_window = 0
            ctx.last_release = self.now

        if ctx.mode == "run":
            ahead = distance(cell.seq, ctx.expected)
            behind = distance(ctx.expected, cell.seq)
            if ahead == 0:
                ctx.out_of_window = 0
                self.release(key, ctx, cell)
                self.drain(key, ctx)
                return
            if ahead < WINDOW:
                ctx.out_of_window = 0
                if cell.seq in ctx.held:
                    self.counts["duplicates"] += 1
                    self.emit("drop", key, cell)
                else:
                    ctx.held[cell.seq] = cell
                    ctx.arrival[cell.seq] = self.now
                return
            if 1 <= behind <= WINDOW:
                ctx.out_of_window = 0
                self.counts["duplicates"] += 1
                self.emit("drop", key, cell)
                return
            ctx.out_of_window += 1
            if ctx.out_of_window < OUT_OF_WINDOW_RESYNC:
                self.emit("drop", key, cell)
                return
            if ctx.open:
                self.emit("abort", key)
            self.drop_held(key, ctx)
            ctx.mode = "idle"
            ctx.open = False

        if ctx.mode == "idle":
            ctx.mode = "gather"
            ctx.gather_start = self.now
            ctx.gather_ref = cell.seq
            ctx.out_of_window = 0
        offset = distance(cell.seq, ctx.gather_ref)
        if cell.seq in ctx.held:
            self.counts["duplicates"] += 1
            self.emit("drop", key, cell)
        elif WINDOW // 2 <= offset <= SEQ_MOD - WINDOW // 2:
            self.emit("drop", key, cell)
        else:
            ctx.held[cell.seq] = cell
            ctx.arrival[cell.seq] = self.now

    def multicast_arrive(self, cell):
        tag = cell.seq >> 6
        index = cell.seq & 0x3F
        key = ("mc", cell.source, cell.tclass, tag)
        entry = self.multicast.get(key)
        if cell.sop:
            if entry is None and len(self.multicast) >= MC_ENTRIES:
                # A start with no free entry discards the packet, one-cell packets included
                self.emit("drop", key, cell)
                self.counts["mc_table_drops"] += 1
                return
            if entry is not None:
                self.emit("abort", key)
            self.emit("deliver", key, cell)
            if cell.eop:
                self.multicast.pop(key, None)
            else:
                self.multicast[key] = {"next": index + 1, "last": self.now}
        elif entry is not None and entry["next"] == index:
            self.emit("deliver", key, cell)
            if cell.eop:
                self.multicast.pop(key)
            else:
                entry["next"] = index + 1
                entry["last"] = self.now
        elif entry is not None:
            self.emit("abort", key)
            self.emit("drop", key, cell)
            self.multicast.pop(key)
        else:
            self.emit("drop", key, cell)


def packets(releases, cells_by_buffer):
    """Completed packets per stream key, each a tuple of buffers in delivery order."""
    building = {}
    done = {}
    for action, key, buffer in releases:
        if action == "abort":
            building.pop(key, None)
        elif action == "deliver":
            cell = cells_by_buffer[buffer]
            if cell.sop:
                building[key] = []
            building.setdefault(key, []).append(buffer)
            if cell.eop:
                done.setdefault(key, []).append(tuple(building.pop(key)))
    return done

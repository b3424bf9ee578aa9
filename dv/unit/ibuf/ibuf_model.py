"""Reference model of the ingress buffer queues, written from the interface specification."""

from collections import deque
from dataclasses import dataclass, field

VOQS = 128
MC_QUEUES = 8
BUFFERS = 512
COUNT_MASK = (1 << 24) - 1
PACKET_COUNT_MASK = (1 << 16) - 1
# A unicast packet within this many packets of the head is told by its enqueue event, a deeper
# one is announced when it comes within reach; multicast packets are announced at the head
HEAD_LOOKAHEAD = 16

DEQ_SEND = 0
DEQ_FREE = 1
DEQ_FLUSH = 2

# afa_cell_meta_t, most significant field first
META_FIELDS = [
    ("mcast", 1), ("voq", 11), ("dest", 8), ("mc_group", 13), ("port", 5), ("tclass", 3),
    ("sop", 1), ("eop", 1), ("poison", 1), ("length", 9), ("offset2", 8), ("offset3", 8),
    ("crc32", 32), ("pkt_units", 8),
]
META_W = sum(width for _, width in META_FIELDS)


def pack_meta(meta):
    value = 0
    for name, width in META_FIELDS:
        value = (value << width) | (meta.get(name, 0) & ((1 << width) - 1))
    return value


def unpack_meta(value):
    meta = {}
    for name, width in reversed(META_FIELDS):
        meta[name] = value & ((1 << width) - 1)
        value >>= width
    return meta


def cell_units(length):
    return (length + 63) // 64


def queue_of(mcast, voq):
    """Queue key: unicast VOQ, or the multicast queue of a class."""
    return ("mc", voq & 7) if mcast else ("uc", voq)


@dataclass
class Cell:
    data: int
    meta: dict
    poison_expected: bool = False


@dataclass
class Packet:
    units: int = 0
    mc_group: int = 0
    complete: bool = False
    announced: bool = False
    ahead: bool = False
    cells_left: int = 0
    number: int = 0


@dataclass
class QueueState:
    cells: deque = field(default_factory=deque)
    packets: deque = field(default_factory=deque)
    enqueued: int = 0
    completed: int = 0
    done: int = 0
    last_dequeue: tuple = (-1, 0, False)


class IbufModel:
    """Cells per queue in arrival order, cumulative E, and announcements ahead of the head."""

    def __init__(self):
        self.cycle = 0
        self.queues = {}
        self.expected_cells = deque()
        self.expected_events = deque()
        self.expected_heads = {}
        self.queued = 0
        # Multicast cells walked off their queue, first waiting for the buffer report
        self.walk_pending = deque()
        self.walked = {}

    def queue(self, key):
        if key not in self.queues:
            self.queues[key] = QueueState()
            self.expected_heads[key] = deque()
        return self.queues[key]

    def enqueue(self, cell):
        meta = cell.meta
        key = queue_of(meta["mcast"], meta["voq"])
        state = self.queue(key)
        state.cells.append(cell)
        self.queued += 1
        state.enqueued = (state.enqueued + cell_units(meta["length"])) & COUNT_MASK
        self.expected_events.append({
            "mcast": meta["mcast"], "voq": meta["voq"], "sop": meta["sop"], "eop": meta["eop"],
            "cell_units": cell_units(meta["length"]), "enqueued": state.enqueued,
            "pkt_units": meta["pkt_units"] if meta["eop"] else None,
        })
        if not state.packets or state.packets[-1].complete:
            state.packets.append(Packet())
        packet = state.packets[-1]
        packet.cells_left += 1
        if meta["eop"]:
            packet.complete = True
            packet.units = meta["pkt_units"]
            packet.mc_group = meta["mc_group"]
            packet.number = state.completed
            state.completed += 1
            # The enqueue side sees a dequeue of the same cycle only when it is a flush
            cycle, done_before, flush = state.last_dequeue
            done = done_before if cycle == self.cycle and not flush else state.done
            packet.ahead = key[0] == "uc" and packet.number - done < HEAD_LOOKAHEAD
        self.expected_events[-1]["ahead"] = int(meta["eop"] and packet.ahead)
        self._announce(key)

    def walk_reported(self, buffer, eop):
        """Pair a reported buffer with the oldest walked cell."""
        if not self.walk_pending:
            return f"walked buffer {buffer} reported with no walk outstanding"
        if buffer in self.walked:
            return f"buffer {buffer} reported twice by walks"
        cell = self.walk_pending.popleft()
        self.walked[buffer] = cell
        if eop != cell.meta["eop"]:
            return f"walked buffer {buffer} reported with eop {eop}, the cell has {cell.meta['eop']}"
        return None

    def dequeue(self, op, mcast, voq, link, walk=0, by_buffer=0, buffer=0):
        key = queue_of(mcast, voq)
        state = self.queue(key)
        state.last_dequeue = (self.cycle, state.done, op == DEQ_FLUSH)
        if mcast and by_buffer:
            cell = self.walked.pop(buffer)
            if op == DEQ_SEND:
                self.expected_cells.append((cell, link))
            if not walk:
                return
        if mcast and walk:
            cell = state.cells.popleft()
            self.queued -= 1
            self.walk_pending.append(cell)
            packet = state.packets[0]
            packet.cells_left -= 1
            if packet.complete and packet.cells_left == 0:
                state.packets.popleft()
                state.done += 1
            self._announce(key)
            return
        if op == DEQ_FLUSH:
            self.queued -= len(state.cells)
            state.cells.clear()
            state.packets.clear()
            state.done = state.completed
            return
        cell = state.cells.popleft()
        self.queued -= 1
        if op == DEQ_SEND:
            self.expected_cells.append((cell, link))
        packet = state.packets[0]
        packet.cells_left -= 1
        if packet.complete and packet.cells_left == 0:
            state.packets.popleft()
            state.done += 1
        self._announce(key)

    def _announce(self, key):
        state = self.queues[key]
        lookahead = 1 if key[0] == "mc" else HEAD_LOOKAHEAD
        for packet in state.packets:
            if not packet.complete or packet.number - state.done >= lookahead:
                break
            if not packet.announced and not packet.ahead:
                packet.announced = True
                self.expected_heads[key].append(
                    (packet.units, packet.mc_group, packet.number & PACKET_COUNT_MASK))

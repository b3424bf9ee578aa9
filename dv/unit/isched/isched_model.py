"""Reference rules of the ingress credit scheduler, checked against observed events."""

from collections import deque

COUNT_MOD = 1 << 24
HALF = 1 << 23
MAX_PKT_UNITS = 144
HEAD_LOOKAHEAD = 16
FULL_CELL_UNITS = 4
DEQ_SEND, DEQ_FREE, DEQ_FLUSH = 0, 1, 2


def sdiff(a, b):
    """Signed serial difference a - b of 24-bit cumulative counts."""
    d = (a - b) % COUNT_MOD
    return d - COUNT_MOD if d >= HALF else d


def newer(a, b):
    d = (a - b) % COUNT_MOD
    return d != 0 and d < HALF


def cell_units(pkt_units, index):
    """Units of cell index of a packet of pkt_units (every cell but the last is full)."""
    cells = (pkt_units + 3) // 4
    if index < cells - 1:
        return FULL_CELL_UNITS
    return pkt_units - FULL_CELL_UNITS * (cells - 1)


class VoqState:
    def __init__(self):
        self.E = 0
        self.Q = 0
        self.C = 0
        self.cells = deque()       # queued cells: (packet, index, units, sop, eop)
        self.packets = deque()     # packets not fully dequeued
        self.running = None        # packet whose first cell has been dequeued


class Packet:
    def __init__(self, voq, pkt_id, units):
        self.voq = voq
        self.id = pkt_id
        self.units = units
        self.cells = (units + 3) // 4
        self.arrived = 0
        self.sent = 0
        self.announced = False
        self.idle_start = False


class SchedulerModel:
    """Applies enqueues, announcements, credits and dequeues and checks every rule on the way."""

    def __init__(self, voqs, session, log):
        self.voqs = voqs
        self.session = session
        self.log = log
        self.voq = [VoqState() for _ in range(voqs)]
        self.group_dest = {}
        self.expected_cevt = {}
        self.errors = []
        self.stream_owner = {}
        self.accepted = 0
        self.ignored = 0
        self.sent = 0
        self.freed = 0
        self.flushes = 0
        self.starts = {"complete": 0, "arriving": 0, "idle": 0}

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    def stream_of(self, v):
        return (self.group_dest.get(v // 8), v % 8)

    # Stimulus seen at the ports

    def enqueue(self, v, packet):
        state = self.voq[v]
        if packet.arrived == 0:
            packet.idle_start = not state.cells and state.running is None
            state.packets.append(packet)
        index = packet.arrived
        units = cell_units(packet.units, index)
        packet.arrived += 1
        state.cells.append((packet, index, units, index == 0, packet.arrived == packet.cells))
        state.E = (state.E + units) % COUNT_MOD

    def announce(self, packet):
        """The ingress buffer names a complete packet within the lookahead of its head."""
        state = self.voq[packet.voq]
        earlier = [p for p in state.packets if p.id < packet.id]
        if packet.arrived != packet.cells or len(earlier) >= HEAD_LOOKAHEAD:
            self.error(f"announcement of packet {packet.id} of VOQ {packet.voq} before it "
                       "was complete within the lookahead of the head")
            return
        if getattr(packet, "ahead", False):
            self.error(f"announcement of packet {packet.id} of VOQ {packet.voq}, which was "
                       "told by its enqueue event")
            return
        packet.announced = True

    def credit_cell(self, session, entries):
        for voq, granted in entries:
            if session != self.session or voq >= self.voqs:
                self.ignored += 1
                continue
            state = self.voq[voq]
            if newer(granted, state.C):
                state.C = granted
                self.accepted += 1
                self.expected_cevt.setdefault(voq, deque()).append((granted, 0))
            else:
                self.ignored += 1

    # Operations issued by the scheduler

    def dequeue(self, op, v, mcast):
        if mcast:
            return
        state = self.voq[v]
        if op == DEQ_FLUSH:
            # A packet cut short by the flush no longer holds its stream
            stream = self.stream_of(v)
            if state.running is not None and self.stream_owner.get(stream) is state.running:
                self.stream_owner[stream] = None
            for packet, *_ in state.cells:
                packet.sent = packet.cells
            state.cells.clear()
            state.packets = deque(p for p in state.packets if p.arrived < p.cells and p.sent < p.cells)
            state.running = None
            state.Q = state.E
            self.flushes += 1
            credit = state.E if newer(state.E, state.C) else state.C
            state.C = credit
            self.expected_cevt.setdefault(v, deque()).append((credit, 1))
            return
        if not state.cells:
            self.error(f"dequeue of empty VOQ {v}")
            return
        packet, index, units, sop, eop = state.cells[0]
        if sop:
            self.check_start(v, packet)
            state.running = packet
        state.cells.popleft()
        packet.sent += 1
        state.Q = (state.Q + units) % COUNT_MOD
        stream = self.stream_of(v)
        if op == DEQ_SEND:
            self.sent += 1
            owner = self.stream_owner.get(stream)
            if owner is not None and owner is not packet:
                self.error(f"stream {stream} interleaves packets {owner.id} and {packet.id}")
            self.stream_owner[stream] = None if eop else packet
        else:
            self.freed += 1
            if self.stream_owner.get(stream) is packet and eop:
                self.stream_owner[stream] = None
        if eop:
            state.running = None
            state.packets.remove(packet)
        if sdiff(state.Q, state.C) >= MAX_PKT_UNITS:
            self.error(f"VOQ {v} overdrawn: Q {state.Q} C {state.C}")

    def check_start(self, v, packet):
        state = self.voq[v]
        margin = sdiff(state.C, state.Q)
        if packet.arrived == packet.cells and margin >= packet.units:
            self.starts["complete"] += 1
        elif margin >= MAX_PKT_UNITS:
            self.starts["arriving"] += 1
        elif packet.idle_start and margin > 0:
            self.starts["idle"] += 1
        else:
            self.error(f"VOQ {v} started packet {packet.id} of {packet.units} units with "
                       f"C-Q {margin}, {packet.arrived} of {packet.cells} cells queued, "
                       f"idle {packet.idle_start}")

    def credit_event(self, v, credit, flushed):
        expected = self.expected_cevt.get(v)
        if not expected:
            self.error(f"unexpected cevt VOQ {v} C {credit} flushed {flushed}")
            return
        want = expected.popleft()
        if want != (credit, flushed):
            self.error(f"cevt VOQ {v}: got {(credit, flushed)}, expected {want}")

    def pending_cevts(self):
        return sum(len(q) for q in self.expected_cevt.values())

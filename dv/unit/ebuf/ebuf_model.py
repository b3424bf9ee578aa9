"""Reference model of the egress buffer: reassembly, unpacking, drops and queueing."""

from dataclasses import dataclass, field

CELL_UNICAST = 1
CELL_MCAST = 2
CELL_BYTES = 256
CLASSES = 8
MAX_PKT_CELLS = 36

REL_DELIVER = 0
REL_DROP = 1
REL_ABORT = 2

# afa_header_t fields as (name, lsb, width)
HEADER_FIELDS = (
    ("cell_type", 125, 3), ("source", 117, 8), ("dest", 104, 13), ("tclass", 101, 3),
    ("seq", 85, 16), ("epoch", 84, 1), ("sop", 83, 1), ("eop", 82, 1), ("poison", 81, 1),
    ("fc", 79, 2), ("length", 70, 9), ("port", 65, 5), ("offset2", 57, 8), ("offset3", 49, 8),
    ("crc32", 16, 32), ("crc16", 0, 16),
)

# afa_rx_meta_t fields, most significant first
META_FIELDS = (
    ("mcast", 1), ("source", 8), ("mc_group", 13), ("port", 5), ("tclass", 3), ("seq", 16),
    ("epoch", 1), ("sop", 1), ("eop", 1), ("poison", 1), ("length", 9), ("offset2", 8),
    ("offset3", 8),
)


def pack_fields(values, layout):
    word = 0
    for name, lsb, width in layout:
        word |= (values.get(name, 0) & ((1 << width) - 1)) << lsb
    return word


def meta_layout():
    layout, lsb = [], 0
    for name, width in reversed(META_FIELDS):
        layout.append((name, lsb, width))
        lsb += width
    return layout


META_LAYOUT = meta_layout()


def pack_meta(values):
    return pack_fields(values, META_LAYOUT)


def unpack_meta(word):
    return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in META_LAYOUT}


@dataclass
class Cell:
    """One data cell as it arrives from a link."""
    source: int
    tclass: int
    port: int
    payload: bytes
    sop: bool = True
    eop: bool = True
    poison: bool = False
    mcast: bool = False
    group: int = 0
    seq: int = 0
    offset2: int = 0
    offset3: int = 0
    entry: int = 0

    @property
    def length(self):
        return len(self.payload)

    def header(self):
        return pack_fields({
            "cell_type": CELL_MCAST if self.mcast else CELL_UNICAST,
            "source": self.source, "dest": self.group if self.mcast else 0,
            "tclass": self.tclass, "seq": self.seq, "sop": int(self.sop), "eop": int(self.eop),
            "poison": int(self.poison), "length": self.length, "port": self.port,
            "offset2": self.offset2, "offset3": self.offset3,
        }, HEADER_FIELDS)

    def payload_int(self):
        return int.from_bytes(self.payload, "little")

    def context(self):
        return self.source * CLASSES + self.tclass


@dataclass
class OutPacket:
    """A packet as it must leave on m_axis."""
    data: bytes
    source: int
    tclass: int
    port: int
    mcast: bool = False
    group: int = 0

    def key(self):
        return (self.port, self.tclass)


# Next sequence number of each stream, as the sources number their cells
stream_seq = {}


def next_seq(source, tclass, mcast=False, group=0):
    """Take the next 16-bit sequence number of a (source, class) or multicast stream."""
    stream = (source, tclass, mcast, group if mcast else 0)
    seq = stream_seq.get(stream, 0)
    stream_seq[stream] = (seq + 1) & 0xFFFF
    return seq


def split_cells(data, source, tclass, port, **extra):
    """Cut a packet into cells of 256 bytes, the last one shorter, numbered in their stream."""
    pieces = [data[i:i + CELL_BYTES] for i in range(0, len(data), CELL_BYTES)]
    cells = []
    for index, piece in enumerate(pieces):
        seq = next_seq(source, tclass, extra.get("mcast", False), extra.get("group", 0))
        cells.append(Cell(source=source, tclass=tclass, port=port, payload=piece,
                          sop=index == 0, eop=index == len(pieces) - 1, seq=seq, **extra))
    return cells


def packed_cell(packets, source, tclass, port):
    """Place two or three small packets back to back in one cell."""
    offsets = []
    payload = b""
    for data in packets:
        offsets.append(len(payload))
        payload += data
    return Cell(source=source, tclass=tclass, port=port, payload=payload,
                seq=next_seq(source, tclass),
                offset2=offsets[1] if len(offsets) > 1 else 0,
                offset3=offsets[2] if len(offsets) > 2 else 0)


def unpack(cell):
    """Packets carried by a single-cell packet, following the packed length rule."""
    if cell.offset2 == 0:
        return [cell.payload]
    end2 = cell.offset3 if cell.offset3 else cell.length
    parts = [cell.payload[:cell.offset2], cell.payload[cell.offset2:end2]]
    if cell.offset3:
        parts.append(cell.payload[cell.offset3:])
    return parts


@dataclass
class EgressModel:
    """Applies release decisions and predicts the packets of every output queue."""
    mc_port: dict = field(default_factory=dict)
    open_packets: dict = field(default_factory=dict)
    refusing: set = field(default_factory=set)
    queues: dict = field(default_factory=dict)
    poison_drops: int = 0
    admit_drops: int = 0

    def release(self, op, context, cell, admit=True):
        if op == REL_DROP:
            return
        if op == REL_ABORT:
            self.open_packets.pop(context, None)
            self.refusing.discard(context)
            return
        if cell.sop and context in self.open_packets:
            del self.open_packets[context]
            return
        if cell.sop:
            self.refusing.discard(context)
            if not admit:
                self.admit_drops += 1
                if not cell.eop:
                    self.refusing.add(context)
                return
            self.open_packets[context] = [cell]
        elif context in self.open_packets:
            if len(self.open_packets[context]) >= MAX_PKT_CELLS:
                # A 37th cell frees the open packet at once, later cells find none open
                del self.open_packets[context]
                self.poison_drops += 1
                return
            self.open_packets[context].append(cell)
        else:
            if cell.eop:
                self.refusing.discard(context)
            return
        if cell.eop:
            self.finish(self.open_packets.pop(context))

    def finish(self, cells):
        last = cells[-1]
        if any(c.poison for c in cells) or len(cells) > MAX_PKT_CELLS:
            self.poison_drops += 1
            return
        if last.mcast:
            entry = self.mc_port.get(last.group)
            if entry is None:
                return
            port = entry
        else:
            port = last.port
        if len(cells) == 1:
            bodies = unpack(cells[0])
        else:
            bodies = [b"".join(c.payload for c in cells)]
        for body in bodies:
            packet = OutPacket(data=body, source=last.source, tclass=last.tclass, port=port,
                               mcast=last.mcast, group=last.group if last.mcast else 0)
            self.queues.setdefault(packet.key(), []).append(packet)

    def expected_count(self):
        return sum(len(q) for q in self.queues.values())


UNIT_BYTES = 64
POLICE_START_DEFAULT = 2 * 144
CREDIT_UNITS = 32


@dataclass
class FlowCredit:
    """Egress admission by flow credit: a balance per flow, started at POLICE_START by each
    adoption, raised by each grant up to POLICE_CEILING and lowered by each admitted cell."""
    start: int = POLICE_START_DEFAULT
    ceiling: int = (512 - 40) * 4
    keys: dict = field(default_factory=dict)
    armed: set = field(default_factory=set)
    balance: dict = field(default_factory=dict)
    refusing: set = field(default_factory=set)
    cells: dict = field(default_factory=dict)
    drops: int = 0

    def configure(self, flow, source, port, tclass, valid=True):
        self.keys = {key: f for key, f in self.keys.items() if f != flow}
        if valid:
            self.keys[(source, port, tclass)] = flow
        self.armed.discard(flow)

    def reset(self):
        self.armed.clear()

    def adopt(self, flow):
        self.armed.add(flow)
        self.balance[flow] = self.start

    def grant(self, flow, units):
        if flow in self.armed:
            self.balance[flow] = min(self.balance[flow] + units, self.ceiling)

    def admits(self, cell):
        """Apply one released cell and say whether its packet is kept."""
        if cell.mcast:
            return True
        flow = self.keys.get((cell.source, cell.port, cell.tclass))
        if flow is None or flow not in self.armed:
            return True
        units = -(-cell.length // UNIT_BYTES)
        if cell.sop:
            self.cells[flow] = 1
            if self.balance[flow] <= 0:
                self.refusing.add(flow)
                self.drops += 1
                return False
            self.refusing.discard(flow)
            self.balance[flow] -= units
            return True
        if flow in self.refusing:
            return False
        if self.cells.get(flow, 0) >= MAX_PKT_CELLS:
            return False
        self.cells[flow] = self.cells.get(flow, 0) + 1
        self.balance[flow] -= units
        return True

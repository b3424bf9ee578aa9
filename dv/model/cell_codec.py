"""Cell codec"""

import zlib
from dataclasses import dataclass, field

WORD_BITS = 128
WORD_BYTES = 16
WORD_MASK = (1 << WORD_BITS) - 1
CELL_BYTES = 256
MIN_CELL_WORDS = 4
CTRL_LENGTH = 64
MAX_PKT_BYTES = 9216
MAX_PKT_CELLS = 36
PACK_MAX_BYTES = 192
UNIT_BYTES = 64
CREDIT_UNITS = 32
MAX_PKT_UNITS = 144
COUNT_BITS = 24
COUNT_MASK = (1 << COUNT_BITS) - 1
SEQ_MASK = 0xFFFF
REORDER_WINDOW = 4096
OUT_OF_WINDOW_RESYNC = 4
LOOPBACK_LINK = 31

CELL_IDLE = 0
CELL_UNICAST = 1
CELL_MCAST = 2
CELL_STATUS = 3
CELL_CREDIT = 4
CELL_REACH = 5
DATA_TYPES = (CELL_UNICAST, CELL_MCAST)
CONTROL_TYPES = (CELL_STATUS, CELL_CREDIT, CELL_REACH)

FC_XOFF = 1

# Header fields as (name, lsb, width), afa_header_t
HEADER_FIELDS = (
    ("cell_type", 125, 3),
    ("source", 117, 8),
    ("dest", 104, 13),
    ("tclass", 101, 3),
    ("seq", 85, 16),
    ("epoch", 84, 1),
    ("sop", 83, 1),
    ("eop", 82, 1),
    ("poison", 81, 1),
    ("fc", 79, 2),
    ("length", 70, 9),
    ("port", 65, 5),
    ("offset2", 57, 8),
    ("offset3", 49, 8),
    ("crc32", 16, 32),
    ("crc16", 0, 16),
)


# Build CRC-16/CCITT-FALSE table
def _crc16_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
        table.append(crc)
    return table


_CRC16_TABLE = _crc16_table()


def crc16_bytes(data, crc=0xFFFF):
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ _CRC16_TABLE[(crc >> 8) ^ byte]
    return crc


def header_crc16(word):
    return crc16_bytes((word >> 16).to_bytes(14, "big"))


def payload_words(length):
    return max(MIN_CELL_WORDS, (length + 15) >> 4)


def units_of(length):
    return (length + UNIT_BYTES - 1) // UNIT_BYTES


def count_newer(a, b):
    diff = (a - b) & COUNT_MASK
    return diff != 0 and not diff >> (COUNT_BITS - 1)


def count_diff(a, b):
    """Signed serial difference a - b of two cumulative counts."""
    diff = (a - b) & COUNT_MASK
    return diff - (1 << COUNT_BITS) if diff >> (COUNT_BITS - 1) else diff


@dataclass
class Cell:
    cell_type: int = CELL_UNICAST
    source: int = 0
    dest: int = 0
    tclass: int = 0
    seq: int = 0
    epoch: int = 0
    sop: int = 0
    eop: int = 0
    poison: int = 0
    fc: int = 0
    length: int = 0
    port: int = 0
    offset2: int = 0
    offset3: int = 0
    crc32: int = 0
    crc16: int = 0
    payload: bytes = b""
    meta: dict = field(default_factory=dict)

    def padded(self):
        size = payload_words(self.length) * WORD_BYTES
        return self.payload[:self.length].ljust(size, b"\0")

    def seal(self):
        """Fill crc32 from the payload as sent."""
        self.crc32 = zlib.crc32(self.padded())
        return self

    def header_word(self, fc=None):
        if fc is not None:
            self.fc = fc
        word = 0
        for name, lsb, width in HEADER_FIELDS[:-1]:
            word |= (getattr(self, name) & ((1 << width) - 1)) << lsb
        self.crc16 = header_crc16(word)
        return word | self.crc16

    def words(self, fc=None):
        data = self.padded()
        payload = [int.from_bytes(data[i:i + WORD_BYTES], "little")
                   for i in range(0, len(data), WORD_BYTES)]
        return [self.header_word(fc)] + payload

    @property
    def is_data(self):
        return self.cell_type in DATA_TYPES

    def copy(self):
        return Cell(**{name: getattr(self, name) for name, _, _ in HEADER_FIELDS},
                    payload=self.payload, meta=dict(self.meta))


def unpack_header(word):
    values = {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in HEADER_FIELDS}
    return Cell(**values)


def header_ok(word):
    return header_crc16(word) == word & 0xFFFF


def idle_word(fc):
    word = (fc & 3) << 79
    return word | header_crc16(word)


IDLE_WORDS = (idle_word(0), idle_word(1), idle_word(2), idle_word(3))


def join_payload(words):
    return b"".join(w.to_bytes(WORD_BYTES, "little") for w in words)


def check_cell(header, words):
    """Return a list of faults of one received cell (header word and payload words)."""
    faults = []
    if not header_ok(header):
        faults.append("header crc16")
        return faults
    cell = unpack_header(header)
    if cell.cell_type not in DATA_TYPES + CONTROL_TYPES:
        faults.append(f"cell type {cell.cell_type}")
        return faults
    if cell.length == 0 or cell.length > CELL_BYTES:
        faults.append(f"length {cell.length}")
        return faults
    if len(words) != payload_words(cell.length):
        faults.append(f"{len(words)} payload words for length {cell.length}")
    data = join_payload(words)
    if zlib.crc32(data) != cell.crc32:
        faults.append("payload crc32")
    if any(data[cell.length:]):
        faults.append("nonzero padding")
    if cell.cell_type in CONTROL_TYPES and cell.length != CTRL_LENGTH:
        faults.append(f"control cell length {cell.length}")
    return faults


def decode_cell(header, words):
    cell = unpack_header(header)
    cell.payload = join_payload(words)[:cell.length]
    return cell


# Control payloads, byte k of the payload is bits [8k+7:8k]

def _field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def status_payload(first_flow, first_voq, session, entries):
    """entries: eight (E, C) pairs."""
    value = (first_flow & 0x7FF) | (first_voq & 0x7FF) << 11 | (session & 0xFF) << 22
    for index, (enq, credit) in enumerate(entries):
        base = 32 + 48 * index
        value |= (enq & COUNT_MASK) << base | (credit & COUNT_MASK) << (base + 24)
    return value.to_bytes(CTRL_LENGTH, "little")


def parse_status(payload):
    value = int.from_bytes(payload[:CTRL_LENGTH], "little")
    entries = []
    for index in range(8):
        base = 32 + 48 * index
        entries.append((_field(value, base, 24), _field(value, base + 24, 24)))
    return {"first_flow": _field(value, 0, 11), "first_voq": _field(value, 11, 11),
            "session": _field(value, 22, 8), "entries": entries}


def credit_payload(session, entries):
    """entries: up to eight (voq, G) pairs."""
    value = session & 0xFF
    for index, (voq, granted) in enumerate(entries):
        base = 32 + 40 * index
        value |= 1 << (8 + index)
        value |= (voq & 0x7FF) << base | (granted & COUNT_MASK) << (base + 16)
    return value.to_bytes(CTRL_LENGTH, "little")


def parse_credit(payload):
    value = int.from_bytes(payload[:CTRL_LENGTH], "little")
    valid = _field(value, 8, 8)
    entries = []
    for index in range(8):
        if valid >> index & 1:
            base = 32 + 40 * index
            entries.append((_field(value, base, 11), _field(value, base + 16, 24)))
    return {"session": _field(value, 0, 8), "entries": entries}


def reach_payload(reach_bits, sender=0, from_adapter=0):
    value = (reach_bits & ((1 << 256) - 1)) | (sender & 0xFF) << 256 | (from_adapter & 1) << 264
    return value.to_bytes(CTRL_LENGTH, "little")


def parse_reach(payload):
    value = int.from_bytes(payload[:CTRL_LENGTH], "little")
    return {"reach": _field(value, 0, 256), "sender": _field(value, 256, 8),
            "from_adapter": _field(value, 264, 1)}


def control_cell(cell_type, source, dest, payload, epoch=0):
    return Cell(cell_type=cell_type, source=source, dest=dest, epoch=epoch, sop=1, eop=1,
                length=CTRL_LENGTH, payload=payload).seal()


# AXI4-Stream sideband

def s_tuser(adapter=0, port=0, tclass=0, mcast=0, mc_group=0, abort=0):
    return ((abort & 1) << 31 | (mc_group & 0x1FFF) << 18 | (mcast & 1) << 17
            | (tclass & 7) << 14 | (adapter & 0xFF) << 6 | (port & 0x1F) << 1)


def parse_m_tuser(value):
    return {"error": _field(value, 31, 1), "mc_group": _field(value, 18, 13),
            "mcast": _field(value, 17, 1), "tclass": _field(value, 14, 3),
            "source": _field(value, 6, 8), "port": _field(value, 1, 5)}

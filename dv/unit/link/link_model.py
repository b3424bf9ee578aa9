"""Reference model of the fabric link word format and receive rules."""

import zlib
from dataclasses import dataclass, field

WORD_BITS = 128
WORD_MASK = (1 << WORD_BITS) - 1

CELL_IDLE = 0
CELL_UNICAST = 1
CELL_MCAST = 2
CELL_STATUS = 3
CELL_CREDIT = 4
CELL_REACH = 5
CELL_TYPES = (CELL_UNICAST, CELL_MCAST, CELL_STATUS, CELL_CREDIT, CELL_REACH)
CONTROL_TYPES = (CELL_STATUS, CELL_CREDIT, CELL_REACH)

# Header fields as (name, msb, lsb), bit 127 first
HEADER_FIELDS = (
    ("cell_type", 127, 125),
    ("source", 124, 117),
    ("dest", 116, 104),
    ("tclass", 103, 101),
    ("seq", 100, 85),
    ("epoch", 84, 84),
    ("sop", 83, 83),
    ("eop", 82, 82),
    ("poison", 81, 81),
    ("fc", 80, 79),
    ("length", 78, 70),
    ("port", 69, 65),
    ("offset2", 64, 57),
    ("offset3", 56, 49),
    ("reserved", 48, 48),
    ("crc32", 47, 16),
    ("crc16", 15, 0),
)


def crc16_ccitt_false(data):
    """CRC-16 with polynomial 0x1021, initial value 0xFFFF, no reflection."""
    crc = 0xFFFF
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


def header_crc(word):
    """CRC-16 of header bits [127:16] taken as 14 bytes, most significant first."""
    return crc16_ccitt_false((word >> 16).to_bytes(14, "big"))


def pack_header(**fields):
    """Build a header word, the CRC-16 is filled in unless given."""
    word = 0
    for name, msb, lsb in HEADER_FIELDS:
        value = fields.get(name, 0)
        width = msb - lsb + 1
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word |= value << lsb
    if "crc16" not in fields:
        word |= header_crc(word)
    return word


def unpack_header(word):
    fields = {}
    for name, msb, lsb in HEADER_FIELDS:
        fields[name] = (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)
    return fields


def with_fc(word, xoff):
    """Rewrite fc and the header CRC as the transmitter does."""
    fields = unpack_header(word)
    fields["fc"] = int(xoff)
    del fields["crc16"]
    return pack_header(**fields)


def idle_word(xoff):
    return pack_header(cell_type=CELL_IDLE, fc=int(xoff))


def payload_words(length):
    return max(4, (length + 15) // 16)


@dataclass
class Cell:
    """One cell with its header fields and payload bytes (length bytes, zero padded when sent)."""

    cell_type: int
    length: int
    payload: bytes
    source: int = 0
    dest: int = 0
    tclass: int = 0
    seq: int = 0
    epoch: int = 0
    sop: int = 1
    eop: int = 1
    poison: int = 0
    port: int = 0
    offset2: int = 0
    offset3: int = 0
    extra: dict = field(default_factory=dict)

    def padded(self):
        size = payload_words(self.length) * 16
        return self.payload[: self.length].ljust(size, b"\0")

    def crc32(self):
        return zlib.crc32(self.padded())

    def header(self, xoff=0, crc32=None):
        return pack_header(
            cell_type=self.cell_type, source=self.source, dest=self.dest, tclass=self.tclass,
            seq=self.seq, epoch=self.epoch, sop=self.sop, eop=self.eop, poison=self.poison,
            fc=int(xoff), length=self.length % 512, port=self.port, offset2=self.offset2,
            offset3=self.offset3, crc32=self.crc32() if crc32 is None else crc32)

    def payload_int(self):
        """The payload bus value, byte k at bits [8k+7:8k]."""
        return int.from_bytes(self.padded(), "little")

    def words(self, xoff=0):
        """Header and payload words as (ctrl, word) pairs."""
        padded = self.padded()
        out = [(1, self.header(xoff))]
        for i in range(payload_words(self.length)):
            out.append((0, int.from_bytes(padded[16 * i: 16 * i + 16], "little")))
        return out


@dataclass
class Received:
    header: int
    payload: bytes


class WordReceiver:
    """Receive rules for a stream of valid words: framing, CRC checks, drops and error counts.

    A control word with a bad CRC, an unknown type, a control word inside a cell and a payload
    word outside a cell each count one error, with at most one error per word. A payload word
    after an error is dropped silently until the next good control word.
    """

    EXPECT, CELL, HUNT = range(3)

    def __init__(self):
        self.state = self.EXPECT
        self.cells = []
        self.errors = 0
        self.error_times = []
        self.remote_xoff = 1
        self._header = None
        self._words = []
        self._left = 0

    def word(self, ctrl, word, time=0):
        if ctrl:
            in_cell = self.state == self.CELL
            good = header_crc(word) == (word & 0xFFFF)
            fields = unpack_header(word)
            if not good:
                self._error(time)
                self.state = self.HUNT
                return
            self.remote_xoff = fields["fc"] & 1
            if fields["cell_type"] == CELL_IDLE:
                if in_cell:
                    self._error(time)
                self.state = self.EXPECT
            elif fields["cell_type"] in CELL_TYPES:
                if in_cell:
                    self._error(time)
                self.state = self.CELL
                self._header = word
                self._words = []
                self._left = payload_words(fields["length"])
            else:
                self._error(time)
                self.state = self.HUNT
        elif self.state == self.CELL:
            self._words.append(word)
            self._left -= 1
            if self._left == 0:
                data = b"".join(w.to_bytes(16, "little") for w in self._words)
                if zlib.crc32(data) == unpack_header(self._header)["crc32"]:
                    self.cells.append(Received(self._header, data))
                else:
                    self._error(time)
                self.state = self.EXPECT
        elif self.state == self.EXPECT:
            self._error(time)
            self.state = self.HUNT

    def _error(self, time):
        self.errors += 1
        self.error_times.append(time)


CTRL_PAYLOAD_BYTES = 64


def split_outputs(cells):
    """Good cells as the two receive outputs give them, each in arrival order.

    Data cells leave whole on the data output. Status, credit and reachability cells leave on the
    control output with their first 64 payload bytes.
    """
    data, control = [], []
    for cell in cells:
        if unpack_header(cell.header)["cell_type"] in CONTROL_TYPES:
            control.append(Received(cell.header, cell.payload[:CTRL_PAYLOAD_BYTES]))
        else:
            data.append(cell)
    return data, control


def burst_in(error_times, count=4, window=1024):
    """True if some count errors fall within window cycles."""
    times = sorted(error_times)
    return any(times[i + count - 1] - times[i] < window for i in range(len(times) - count + 1))

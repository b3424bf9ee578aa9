"""Reference model of the spray link choice, slot accounting and cell numbering."""

LINKS = 8
ADAPTERS = 16
TX_SLOTS = 4
LOOPBACK_LINK = 31

# Cell descriptor fields as (name, width), most significant first
META_FIELDS = (
    ("mcast", 1), ("voq", 11), ("dest", 8), ("mc_group", 13), ("port", 5), ("tclass", 3),
    ("sop", 1), ("eop", 1), ("poison", 1), ("length", 9), ("offset2", 8), ("offset3", 8),
    ("crc32", 32), ("pkt_units", 8),
)

HEADER_FIELDS = (
    ("cell_type", 127, 125), ("source", 124, 117), ("dest", 116, 104), ("tclass", 103, 101),
    ("seq", 100, 85), ("epoch", 84, 84), ("sop", 83, 83), ("eop", 82, 82), ("poison", 81, 81),
    ("fc", 80, 79), ("length", 78, 70), ("port", 69, 65), ("offset2", 64, 57),
    ("offset3", 56, 49), ("reserved", 48, 48), ("crc32", 47, 16), ("crc16", 15, 0),
)


def pack_meta(**fields):
    value = 0
    for name, width in META_FIELDS:
        field = fields.get(name, 0)
        assert 0 <= field < (1 << width)
        value = (value << width) | field
    return value


def unpack_header(word):
    return {name: (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)
            for name, msb, lsb in HEADER_FIELDS}


class SprayModel:
    """Per-destination round robin over eligible links with per-link slot counts."""

    def __init__(self, adapter_id=0, mesh=False):
        self.adapter_id = adapter_id
        self.mesh = mesh
        self.count = [0] * LINKS
        self.last = {}
        self.seq = {}
        self.mask = [0] * 256
        self.up = 0
        self.active = (1 << LINKS) - 1

    def link_set(self):
        return self.up & self.active & ((1 << LINKS) - 1)

    def choose(self, dest):
        """Link answered for a unicast pick, before the reservation is counted."""
        if self.mesh and dest == self.adapter_id:
            return LOOPBACK_LINK
        free = [l for l in range(LINKS) if self.count[l] < TX_SLOTS]
        eligible = [l for l in free if (self.mask[dest] >> l) & 1 and (self.link_set() >> l) & 1]
        if eligible:
            last = self.last.get(dest, 31)
            above = [l for l in eligible if l > last]
            link = (above or eligible)[0]
            self.last[dest] = link
            return link
        spare = [l for l in free if not (self.link_set() >> l) & 1]
        return (spare or free)[0]

    def dest_ok(self, counts):
        """Destinations with an eligible link that keeps a spare slot, from end-of-cycle counts."""
        good = 0
        for l in range(LINKS):
            if (self.link_set() >> l) & 1 and counts[l] <= TX_SLOTS - 2:
                good |= 1 << l
        result = 0
        for d in range(ADAPTERS):
            if self.mask[d] & good:
                result |= 1 << d
        return result, good

    def next_seq(self, dest, tclass):
        key = (dest, tclass)
        value = self.seq.get(key, 0)
        self.seq[key] = (value + 1) & 0xFFFF
        return value

"""Reference model of the RAM wrappers"""


class RamModel:
    """Words written so far, by address, and the word the last read returned.

    Read data is registered. A read in the cycle of a write to the same address returns the word
    written under the WRITE_FIRST rule and an undefined word (None) under DISCARD, and must not
    happen under NONE. A word never written is None. No document says that read data stays after
    the cycle that follows the read, but the behavioural form holds it, so held keeps the last
    word read.
    """

    def __init__(self, kind, depth, width, collision="NONE"):
        assert kind in ("1r1w", "1rw")
        assert collision in ("NONE", "WRITE_FIRST", "DISCARD")
        self.kind = kind
        self.collision = collision
        self.depth = depth
        self.mask = (1 << width) - 1
        self.words = {}
        self.held = None
        self.read_done = False
        self.result = None

    def _check_address(self, address):
        assert 0 <= address < self.depth, f"address {address} outside a depth of {self.depth}"

    def step_1r1w(self, read, raddr, write, waddr, wdata):
        """Apply one clock edge of the two-port wrapper."""
        assert self.kind == "1r1w"
        self.read_done = read
        if read:
            self._check_address(raddr)
            self.result = self.words.get(raddr)
            if write and waddr == raddr:
                assert self.collision != "NONE", f"read of {raddr} met its write under rule NONE"
                self.result = (wdata & self.mask) if self.collision == "WRITE_FIRST" else None
            self.held = self.result
        if write:
            self._check_address(waddr)
            self.words[waddr] = wdata & self.mask

    def step_1rw(self, enable, write, addr, wdata):
        """Apply one clock edge of the single-port wrapper."""
        assert self.kind == "1rw"
        self.read_done = enable and not write
        if not enable:
            return
        self._check_address(addr)
        if write:
            self.words[addr] = wdata & self.mask
        else:
            self.result = self.words.get(addr)
            self.held = self.result

    def expected(self):
        """Word rdata must show after the last edge under the contract, or None if free."""
        return self.result if self.read_done else None

    def known(self, address):
        return address in self.words

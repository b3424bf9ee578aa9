"""Reference model of the RAM wrappers afa_ram_1r1w and afa_ram_1rw.

Both wrappers register their read data, so the word of a read is seen in the cycle after it. A
read in the cycle of a write to the same address returns the old word. There is no reset, no
write mask and no read enable beyond the ports, and a word never written has no defined value.
The port list says nothing of the read data between reads, so the model keeps two answers: the
word the last read returned (what the behavioural form holds) and whether this cycle follows a
read at all.
"""


class RamModel:
    """Words written so far, by address. A word never written is None."""

    def __init__(self, kind, depth, width):
        assert kind in ("1r1w", "1rw")
        self.kind = kind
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

"""Cycle-level drivers and monitors around the fabric link testbench wrapper."""

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from link_model import WordReceiver, header_crc, idle_word, unpack_header

TX_SLOTS = 4
FIFO_WORDS = 256


class FarEnd:
    """The link partner: sends cells and idle words, and obeys the XOFF it reads from the link."""

    def __init__(self, wire_delay=2):
        self.cells = deque()
        self.raw = deque()
        self.words = deque()
        self.honour_xoff = True
        self.xoff = 0
        self.valid = True
        self.pcs_ok = True
        self.seen_xoff = 1
        self.delay_line = deque([(1, idle_word(1))] * wire_delay)
        self.sent = []
        self.cells_started = 0

    def observe(self, ctrl, word):
        """Take one word from the link transmitter after the wire delay."""
        self.delay_line.append((ctrl, word))
        ctrl, word = self.delay_line.popleft()
        if ctrl and header_crc(word) == (word & 0xFFFF):
            self.seen_xoff = unpack_header(word)["fc"] & 1

    def next_word(self):
        """Word for this cycle as (valid, ctrl, word)."""
        if not self.valid:
            return 0, 1, idle_word(self.xoff)
        if not self.words:
            if self.raw:
                self.words.extend(self.raw.popleft())
            elif self.cells and not (self.honour_xoff and self.seen_xoff):
                cell = self.cells.popleft()
                self.words.extend(cell.words(self.xoff))
                self.cells_started += 1
        if self.words:
            ctrl, word = self.words.popleft()
        else:
            ctrl, word = 1, idle_word(self.xoff)
        return 1, ctrl, word


class LinkBench:
    def __init__(self, dut, link_up_cycles=200, wire_delay=2):
        self.dut = dut
        self.link_up_cycles = link_up_cycles
        self.far = FarEnd(wire_delay)
        self.cycle = 0
        self.log = dut._log

        # Transmit feed, as afa_spray would drive it
        self.data_cells = deque()
        self.ctrl_cells = deque()
        self.slots_used = 0

        # Receive sink
        self.ready_pattern = lambda cycle: True
        self.ctrl_ready_pattern = lambda cycle: True
        self.hold_pattern = lambda cycle: False
        self.received = []
        self.received_ctrl = []
        self.received_log = []

        # Models
        self.expected_rx = WordReceiver()
        self.tx_seen = WordReceiver()
        self.tx_words = []
        self.up_history = []
        self.max_occupancy = 0
        self.events = 0
        self.reset_cycles = 0
        self.reset_words = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.link_up_cycles.value = self.link_up_cycles
        dut.rx_ctrl_ready.value = 1
        for name in ("rx_valid", "rx_ctrl", "rx_word", "cell_data_valid", "cell_ctrl_valid",
                     "cell_data_header", "cell_data_payload", "cell_ctrl_header",
                     "cell_ctrl_payload", "hold"):
            getattr(dut, name).value = 0
        dut.pcs_ok.value = 1
        dut.rx_cell_ready.value = 1
        for _ in range(5):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self._sample()
            await FallingEdge(dut.clk)
            self._drive()
            self.cycle += 1

    def _sample(self):
        dut = self.dut
        ctrl = int(dut.tx_ctrl.value)
        word = int(dut.tx_word.value)
        if not int(dut.rst_n.value):
            self.reset_words.append((ctrl, word))
        self.tx_words.append((ctrl, word))
        self.tx_seen.word(ctrl, word, self.cycle)
        self.far.observe(ctrl, word)
        self.up_history.append(int(dut.up.value))
        self.events += int(dut.link_event.value)
        self.max_occupancy = max(self.max_occupancy, int(dut.fifo_occupancy.value))
        if int(dut.slot_release.value):
            self.slots_used -= 1
            assert self.slots_used >= 0, "slot released with no cell queued"
        self._ctrl_ready = int(dut.ctrl_ready.value)
        self._rx_valid = int(dut.rx_cell_valid.value)
        if self._rx_valid:
            self._rx_cell = (int(dut.rx_cell_header.value), int(dut.rx_cell_payload.value))
        self._rx_ctrl_valid = int(dut.rx_ctrl_valid.value)
        if self._rx_ctrl_valid:
            self._rx_ctrl = (int(dut.rx_ctrl_header.value), int(dut.rx_ctrl_payload.value))

    _ready = 1
    _ctrl_ready = 1
    _rx_valid = 0
    _rx_cell = None
    _rx_ctrl_valid = 0
    _rx_ctrl = None

    def _drive(self):
        dut = self.dut
        if self.reset_cycles:
            self.reset_cycles -= 1
        dut.rst_n.value = int(self.reset_cycles == 0)

        # Feed data cells into free slots and the control cell when its buffer is free
        if self.data_cells and self.slots_used < TX_SLOTS:
            cell = self.data_cells.popleft()
            dut.cell_data_valid.value = 1
            dut.cell_data_header.value = cell.header()
            dut.cell_data_payload.value = cell.payload_int()
            self.slots_used += 1
        else:
            dut.cell_data_valid.value = 0
        if self.ctrl_cells and self._ctrl_ready:
            cell = self.ctrl_cells.popleft()
            dut.cell_ctrl_valid.value = 1
            dut.cell_ctrl_header.value = cell.header()
            dut.cell_ctrl_payload.value = cell.payload_int()
        else:
            dut.cell_ctrl_valid.value = 0

        # Send the far end's word for the next edge
        valid, ctrl, word = self.far.next_word()
        dut.rx_valid.value = valid
        dut.rx_ctrl.value = ctrl
        dut.rx_word.value = word
        dut.pcs_ok.value = int(self.far.pcs_ok)
        if valid and self.far.pcs_ok and not self.reset_cycles:
            self.expected_rx.word(ctrl, word, self.cycle)

        # The cell seen this cycle is taken at the next edge if ready is driven high now
        self._ready = int(bool(self.ready_pattern(self.cycle)))
        dut.rx_cell_ready.value = self._ready
        if self._rx_valid and self._ready:
            self.received.append(self._rx_cell)
            self.received_log.append(("data", self.cycle, self._rx_cell))
        ctrl_ready = int(bool(self.ctrl_ready_pattern(self.cycle)))
        dut.rx_ctrl_ready.value = ctrl_ready
        if self._rx_ctrl_valid and ctrl_ready:
            self.received_ctrl.append(self._rx_ctrl)
            self.received_log.append(("control", self.cycle, self._rx_ctrl))
        dut.hold.value = int(bool(self.hold_pattern(self.cycle)))

    def reset(self, cycles):
        """Hold rst_n low for a number of cycles, the far end keeps sending meanwhile."""
        self.reset_cycles = cycles
        self.expected_rx = WordReceiver()
        self.tx_seen = WordReceiver()
        self.received = []
        self.received_ctrl = []
        self.received_log = []
        self.data_cells.clear()
        self.ctrl_cells.clear()
        self.slots_used = 0
        self._rx_valid = 0
        self._rx_ctrl_valid = 0

    async def next_cycle(self):
        """Return once the bench has sampled and driven one more cycle."""
        await FallingEdge(self.dut.clk)
        await Timer(1, unit="ns")

    async def cycles(self, count):
        for _ in range(count):
            await self.next_cycle()

    async def wait_for(self, condition, limit, what):
        """Run until condition() holds, failing after limit cycles."""
        deadline = self.cycle + limit
        while not condition():
            assert self.cycle < deadline, (f"timed out after {limit} cycles waiting for {what}: "
                                           + self.status())
            await self.next_cycle()
            if self.cycle % 5000 == 0:
                self.log.info("cycle %d: %s", self.cycle, self.status())
        return self.cycle

    def status(self):
        return (f"{self.far.cells_started} cells sent by the far end, {len(self.received)} "
                f"received, {len(self.tx_seen.cells)} transmitted, "
                f"{self.counter('crc_errors')} errors, far end sees XOFF {self.far.seen_xoff}")

    async def bring_up(self):
        """Send clean idle words until the link reports up."""
        start = self.cycle
        await self.wait_for(lambda: self.up_history and self.up_history[-1] == 1,
                            self.link_up_cycles + 100, "link up")
        self.log.info("link up after %d cycles", self.cycle - start)

    def counter(self, name):
        return int(getattr(self.dut, name).value)

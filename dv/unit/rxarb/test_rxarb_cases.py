"""Receive arbiter unit tests: routing, fairness, drops, peer reports and the link window."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

LINKS_BY_SIZE = {0: 8, 1: 2}
LINKS = 8
SOURCES = LINKS + 1
LOOPBACK_LINK = 31
ADAPTER_ID = 5
STATUS, CREDIT, REACH = range(3)

CELL_UNICAST, CELL_MCAST, CELL_STATUS, CELL_CREDIT, CELL_REACH = 1, 2, 3, 4, 5


def header(cell_type, source=0, dest=0, seq=0, epoch=0):
    return (cell_type << 125) | (source << 117) | (dest << 104) | (seq << 85) | (epoch << 84)


def field(word, msb, lsb):
    return (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def route(cell_type, dest):
    """Output a cell type goes to, or None when it is dropped."""
    if cell_type in (CELL_UNICAST, CELL_MCAST):
        return "data"
    if cell_type == CELL_STATUS:
        return STATUS
    if cell_type == CELL_CREDIT:
        return CREDIT if dest == ADAPTER_ID else None
    if cell_type == CELL_REACH:
        return REACH
    return None


def use_build_size(dut):
    """Take the link count of SIZE_SMALL or SIZE_LAYOUT, as the testbench was built."""
    global LINKS, SOURCES
    LINKS = LINKS_BY_SIZE[int(dut.LAYOUT_SIZE.value)]
    SOURCES = LINKS + 1
    dut._log.info(f"testbench built with {LINKS} links")


class ArbBench:
    def __init__(self, dut, rng):
        use_build_size(dut)
        self.dut = dut
        self.rng = rng
        self.queues = [deque() for _ in range(SOURCES)]
        self.presented = [None] * SOURCES
        self.offer_rate = 1.0
        self.ready_rate = 1.0
        self.running = 1
        self.expected = {"data": [deque() for _ in range(SOURCES)],
                         STATUS: [deque() for _ in range(SOURCES)],
                         CREDIT: [deque() for _ in range(SOURCES)],
                         REACH: [deque() for _ in range(SOURCES)]}
        self.received = {"data": 0, STATUS: 0, CREDIT: 0, REACH: 0}
        self.accepted = [0] * SOURCES
        self.dropped = 0
        self.data_accepts_per_cycle = []
        self.seen = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.running.value = 1
        dut.adapter_id.value = ADAPTER_ID
        for name in ("link_valid", "link_header", "link_payload", "loop_valid", "loop_header",
                     "loop_payload", "reorder_hold", "link_rx_cells", "link_events", "reg_req",
                     "reg_addr"):
            getattr(dut, name).value = 0
        dut.data_ready.value = 1
        dut.ctrl_ready.value = 7
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def add(self, source, cell_type, dest=0, origin=0, epoch=0):
        serial = len(self.queues[source]) + self.accepted[source]
        word = header(cell_type, origin, dest, source * 4096 + serial % 4096, epoch)
        payload = self.rng.getrandbits(496) << 8 | source
        self.queues[source].append((cell_type, dest, word, payload))

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.running.value = self.running

        # Present cells, holding each one until it is taken
        link_valid = 0
        link_header = 0
        link_payload = 0
        for source in range(SOURCES):
            if self.presented[source] is None and self.queues[source] \
                    and self.rng.random() < self.offer_rate:
                self.presented[source] = self.queues[source].popleft()
            cell = self.presented[source]
            if source < LINKS:
                if cell:
                    link_valid |= 1 << source
                    link_header |= cell[2] << (128 * source)
                    link_payload |= cell[3] << (2048 * source)
            else:
                dut.loop_valid.value = int(cell is not None)
                if cell:
                    dut.loop_header.value = cell[2]
                    dut.loop_payload.value = cell[3]
        dut.link_valid.value = link_valid
        dut.link_header.value = link_header
        dut.link_payload.value = link_payload
        data_ready = int(self.rng.random() < self.ready_rate)
        ctrl_ready = sum(1 << i for i in range(3) if self.rng.random() < self.ready_rate)
        dut.data_ready.value = data_ready
        dut.ctrl_ready.value = ctrl_ready

        await ReadOnly()

        # Cells taken at the next edge
        ready = int(dut.link_ready.value) | (int(dut.loop_ready.value) << LINKS)
        data_accepts = 0
        for source in range(SOURCES):
            cell = self.presented[source]
            if cell and (ready >> source) & 1:
                self.presented[source] = None
                self.accepted[source] += 1
                target = route(cell[0], cell[1]) if self.running else None
                if target is None:
                    self.dropped += 1
                else:
                    self.expected[target][source].append(cell)
                    data_accepts += target == "data"
            elif not cell:
                assert not (ready >> source) & 1 or source >= LINKS, "ready without a cell"
        self.data_accepts_per_cycle.append(data_accepts)
        assert data_accepts <= 1, "more than one data cell in a cycle"

        # Outputs leaving at the next edge
        if int(dut.data_valid.value) and data_ready:
            self._match("data", int(dut.data_header.value), int(dut.data_payload.value), None)
        ctrl_valid = int(dut.ctrl_valid.value)
        for index in range(3):
            if (ctrl_valid >> index) & 1 and (ctrl_ready >> index) & 1:
                word = field(int(dut.ctrl_header.value), 128 * index + 127, 128 * index)
                payload = field(int(dut.ctrl_payload.value), 512 * index + 511, 512 * index)
                link = field(int(dut.ctrl_link.value), 5 * index + 4, 5 * index)
                self._match(index, word, payload, link)
        if int(dut.seen_valid.value):
            self.seen.append((int(dut.seen_source.value), int(dut.seen_epoch.value)))
        self.cycle += 1

    def _match(self, target, word, payload, link):
        source = payload & 0xFF
        queue = self.expected[target][source]
        assert queue, f"cycle {self.cycle}: unexpected cell from source {source} on {target}"
        cell = queue.popleft()
        assert word == cell[2] and payload == cell[3], f"cycle {self.cycle}: cell differs"
        if link is not None:
            assert link == (source if source < LINKS else LOOPBACK_LINK), "wrong arrival link"
        self.received[target] += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def outstanding(self):
        return sum(len(q) for target in self.expected.values() for q in target) \
            + sum(len(q) for q in self.queues) + sum(c is not None for c in self.presented)


@cocotb.test()
async def test_routing_under_backpressure(dut):
    """Every cell reaches its own output in source order, foreign credits and junk are dropped."""
    rng = random.Random("rxarb-routing")
    bench = ArbBench(dut, rng)
    await bench.start()
    types = [CELL_UNICAST, CELL_MCAST, CELL_STATUS, CELL_CREDIT, CELL_REACH, 0, 6]
    for source in range(SOURCES):
        for _ in range(120):
            cell_type = rng.choice(types)
            dest = ADAPTER_ID if rng.random() < 0.7 else rng.randrange(16)
            bench.add(source, cell_type, dest=dest, origin=rng.randrange(16))
    bench.offer_rate = 0.6
    bench.ready_rate = 0.7
    for _ in range(40):
        await bench.run(100)
        if bench.outstanding() == 0:
            break
    dut._log.info("received %s, dropped %d after %d cycles", bench.received, bench.dropped,
                  bench.cycle)
    assert bench.outstanding() == 0, "cells left behind"
    assert bench.dropped > 0


@cocotb.test()
async def test_one_data_cell_a_cycle_fairly(dut):
    """With every source busy the data output carries a cell each cycle, shared evenly."""
    rng = random.Random("rxarb-fairness")
    bench = ArbBench(dut, rng)
    await bench.start()
    # Queue at least 1,000 cells so that no source runs dry within the window
    per_source = max(200, -(-1000 // SOURCES))
    for source in range(SOURCES):
        for _ in range(per_source):
            bench.add(source, CELL_UNICAST, origin=1)
    await bench.run(900)
    busy = bench.data_accepts_per_cycle[10:900]
    share = [bench.received["data"]]
    dut._log.info("data cells taken in %d of %d cycles, per source %s", sum(busy), len(busy),
                  bench.accepted)
    assert sum(busy) == len(busy), "a cycle without a data cell while every source waited"
    assert max(bench.accepted) - min(bench.accepted) <= 1, "round robin is unfair"
    assert share[0] > 800


@cocotb.test()
async def test_dropped_while_not_running(dut):
    """Cells arriving while the adapter is not running are taken and dropped."""
    rng = random.Random("rxarb-not-running")
    bench = ArbBench(dut, rng)
    await bench.start()
    bench.running = 0
    for source in range(SOURCES):
        for _ in range(10):
            bench.add(source, rng.choice([CELL_UNICAST, CELL_STATUS, CELL_REACH]), origin=2)
    await bench.run(100)
    assert bench.dropped == 10 * SOURCES
    assert sum(bench.received.values()) == 0
    dut._log.info("%d cells dropped while not running", bench.dropped)


@cocotb.test()
async def test_peer_epoch_reports(dut):
    """Each source is reported once, and again only when its epoch changes."""
    rng = random.Random("rxarb-peer")
    bench = ArbBench(dut, rng)
    await bench.start()
    epochs = [0] * 16
    last_epoch = {}
    changes = 0
    for round_index in range(6):
        for origin in rng.sample(range(16), 3):
            epochs[origin] ^= 1
            changes += 1
        for source in range(SOURCES):
            for _ in range(15):
                origin = rng.randrange(16)
                cell_type = rng.choice([CELL_UNICAST, CELL_STATUS, CELL_CREDIT, CELL_REACH])
                bench.add(source, cell_type, dest=ADAPTER_ID, origin=origin,
                          epoch=epochs[origin] ^ (cell_type == CELL_REACH))
                if cell_type != CELL_REACH:
                    last_epoch[origin] = epochs[origin]
        await bench.run(200)
    for origin in range(16):
        bench.add(origin % SOURCES, CELL_UNICAST, origin=origin, epoch=epochs[origin])
        last_epoch[origin] = epochs[origin]
    await bench.run(100)

    reported = {}
    for origin, epoch in bench.seen:
        assert reported.get(origin) != epoch, f"source {origin} reported twice with epoch {epoch}"
        reported[origin] = epoch
    assert reported == last_epoch, "final reported epochs differ from the last cells"
    assert len(bench.seen) <= changes + 16
    dut._log.info("%d peer reports for %d epoch changes", len(bench.seen), changes)


@cocotb.test()
async def test_link_window(dut):
    """LINK_UP follows the link change pulses and the counters read back per link."""
    bench = ArbBench(dut, random.Random("rxarb-window"))
    await bench.start()
    counters = [0x1000 + 17 * link for link in range(24)]
    dut.link_rx_cells.value = sum(value << (32 * link) for link, value in enumerate(counters))

    async def pulse(mask):
        await FallingEdge(dut.clk)
        dut.link_events.value = mask
        await FallingEdge(dut.clk)
        dut.link_events.value = 0

    async def read(address):
        await FallingEdge(dut.clk)
        dut.reg_req.value = 1
        dut.reg_addr.value = address
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.reg_ack.value):
                value = int(dut.reg_rdata.value)
                break
        await FallingEdge(dut.clk)
        dut.reg_req.value = 0
        return value

    await pulse(0b100100)
    assert await read(0x000) == 0b100100
    await pulse(0b000100)
    assert await read(0x000) == 0b100000
    for link in (0, 3, 7, 23):
        assert await read(0x1000 + 4 * link) == counters[link]
    assert await read(0x0FF) == 0
    dut.reorder_hold.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.hold.value) == 1
    dut._log.info("link window and hold checked")

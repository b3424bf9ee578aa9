"""Receive arbiter unit tests: routing, data cell order and wait, control queues, drops, peer
reports and the link window."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from rxarb_model import DEPTHS, ControlModel, oldest_data_cell, oldest_first_takes

LINKS_BY_SIZE = {0: 8, 1: 2}
LINKS = 8
SOURCES = LINKS + 1
LOOPBACK_LINK = 31
ADAPTER_ID = 5
STATUS, CREDIT, REACH = range(3)
KIND_NAMES = {STATUS: "status", CREDIT: "credit", REACH: "reach"}

CELL_UNICAST, CELL_MCAST, CELL_STATUS, CELL_CREDIT, CELL_REACH = 1, 2, 3, 4, 5
CONTROL_TYPES = (CELL_STATUS, CELL_CREDIT, CELL_REACH)

# Window 6 registers of the control queues
DROPS_ADDRESS = {STATUS: 0x010, CREDIT: 0x011, REACH: 0x012}
PEAK_ADDRESS = {STATUS: 0x014, CREDIT: 0x015, REACH: 0x016}


def header(cell_type, source=0, dest=0, seq=0, epoch=0):
    return (cell_type << 125) | (source << 117) | (dest << 104) | (seq << 85) | (epoch << 84)


def field(word, msb, lsb):
    return (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def use_build_size(dut):
    """Take the link count of SIZE_SMALL or SIZE_LAYOUT, as the testbench was built."""
    global LINKS, SOURCES
    LINKS = LINKS_BY_SIZE[int(dut.LAYOUT_SIZE.value)]
    SOURCES = LINKS + 1
    dut._log.info(f"testbench built with {LINKS} links")


def arrival_link(source):
    return source if source < LINKS else LOOPBACK_LINK


class ArbBench:
    """Links present data and control cells on their own outputs, the loopback lane one cell of
    any type. Data cells are checked per source in order and each one taken must be the oldest
    waiting, control cells are checked against the model."""

    def __init__(self, dut, rng):
        use_build_size(dut)
        self.dut = dut
        self.rng = rng
        self.data_queues = [deque() for _ in range(SOURCES)]
        self.ctrl_queues = [deque() for _ in range(SOURCES)]
        self.data_presented = [None] * SOURCES
        self.ctrl_presented = [None] * SOURCES
        self.model = ControlModel(SOURCES, ADAPTER_ID)
        self.offer_rate = 1.0
        self.ready_rate = 1.0
        self.ctrl_ready_rates = [None, None, None]
        self.running = 1
        self.expected_data = [deque() for _ in range(SOURCES)]
        self.received = {"data": 0, STATUS: 0, CREDIT: 0, REACH: 0}
        self.arrivals = {STATUS: [], CREDIT: [], REACH: []}
        self.accepted = [0] * SOURCES
        self.serial = [0] * SOURCES
        self.dropped = 0
        self.data_accepts_per_cycle = []
        self.data_since = [None] * SOURCES
        self.data_waits = []
        self.check_order = True
        self.seen = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.running.value = 1
        dut.adapter_id.value = ADAPTER_ID
        for name in ("link_valid", "link_header", "link_payload", "link_ctrl_valid",
                     "link_ctrl_header", "link_ctrl_payload", "loop_valid", "loop_header",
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
        serial = self.serial[source]
        self.serial[source] += 1
        word = header(cell_type, origin, dest, source * 4096 + serial % 4096, epoch)
        control = cell_type in CONTROL_TYPES
        # Control payloads are 512 bits, data payloads carry the source in their low byte
        payload = self.rng.getrandbits(496 if control else 2000) << 8 | source
        queues = self.ctrl_queues if control and source < LINKS else self.data_queues
        queues[source].append((cell_type, dest, word, payload))

    def pending(self):
        return sum(len(q) for q in self.data_queues + self.ctrl_queues) \
            + sum(c is not None for c in self.data_presented + self.ctrl_presented)

    def _present(self, queues, presented):
        for source in range(SOURCES):
            if presented[source] is None and queues[source] and self.rng.random() < self.offer_rate:
                presented[source] = queues[source].popleft()

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.running.value = self.running

        # Present cells, holding each one until it is taken
        if self.ctrl_presented[LINKS] is None:
            self._present(self.data_queues, self.data_presented)
        else:
            self._present(self.data_queues[:LINKS] + [deque()], self.data_presented)
        self._present(self.ctrl_queues, self.ctrl_presented)
        loop = self.data_presented[LINKS]
        if loop is not None and loop[0] in CONTROL_TYPES:
            self.ctrl_presented[LINKS], self.data_presented[LINKS] = loop, None
        for source, cell in enumerate(self.data_presented):
            if cell is not None and self.data_since[source] is None:
                self.data_since[source] = self.cycle
        values = {"link_valid": 0, "link_header": 0, "link_payload": 0, "link_ctrl_valid": 0,
                  "link_ctrl_header": 0, "link_ctrl_payload": 0}
        for source in range(LINKS):
            for prefix, cell, width in (("link_", self.data_presented[source], 2048),
                                        ("link_ctrl_", self.ctrl_presented[source], 512)):
                if cell:
                    values[prefix + "valid"] |= 1 << source
                    values[prefix + "header"] |= cell[2] << (128 * source)
                    values[prefix + "payload"] |= cell[3] << (width * source)
        for name, value in values.items():
            getattr(dut, name).value = value
        loop = self.data_presented[LINKS] or self.ctrl_presented[LINKS]
        dut.loop_valid.value = int(loop is not None)
        if loop:
            dut.loop_header.value = loop[2]
            dut.loop_payload.value = loop[3]
        data_ready = int(self.rng.random() < self.ready_rate)
        ctrl_ready = [int(self.rng.random() < (self.ready_rate if rate is None else rate))
                      for rate in self.ctrl_ready_rates]
        dut.data_ready.value = data_ready
        dut.ctrl_ready.value = sum(bit << i for i, bit in enumerate(ctrl_ready))

        await ReadOnly()

        # Data cells taken at the next edge, the oldest first
        ready = int(dut.link_ready.value) | (int(dut.loop_ready.value) << LINKS)
        requests = [s for s, cell in enumerate(self.data_presented)
                    if cell and self.running and cell[0] in (CELL_UNICAST, CELL_MCAST)]
        oldest = oldest_data_cell(requests, self.data_since)
        data_accepts = 0
        for source in range(SOURCES):
            cell = self.data_presented[source]
            if cell and (ready >> source) & 1:
                self.data_presented[source] = None
                self.accepted[source] += 1
                if source in requests:
                    assert source == oldest or not self.check_order, \
                        f"cycle {self.cycle}: data cell taken from source {source} while source " \
                        f"{oldest} waited since cycle {self.data_since[oldest]}, before cycle " \
                        f"{self.data_since[source]}"
                    self.expected_data[source].append(cell)
                    self.data_waits.append((source, self.data_since[source], self.cycle))
                    data_accepts += 1
                else:
                    self.dropped += 1
                self.data_since[source] = None
            elif not cell and source < LINKS:
                assert not (ready >> source) & 1, "ready without a data cell"
        self.data_accepts_per_cycle.append(data_accepts)
        assert data_accepts <= 1, "more than one data cell in a cycle"

        # Control cells taken at the next edge, as the model chooses them
        ctrl_ready_bits = int(dut.link_ctrl_ready.value)
        if self.ctrl_presented[LINKS] is not None:
            ctrl_ready_bits |= int(dut.loop_ready.value) << LINKS
        granted = set(self.model.grants([c is not None for c in self.ctrl_presented]))
        taken = {s for s in range(SOURCES) if (ctrl_ready_bits >> s) & 1}
        assert taken == granted, f"cycle {self.cycle}: control cells taken from {sorted(taken)}, " \
            f"model takes {sorted(granted)}"

        # Outputs against the model before the edge
        outputs = self.model.outputs()
        ctrl_valid = int(dut.ctrl_valid.value)
        for kind in (STATUS, CREDIT, REACH):
            valid = (ctrl_valid >> kind) & 1
            assert valid == (outputs[kind] is not None), \
                f"cycle {self.cycle}: {KIND_NAMES[kind]} output valid {valid} against the model"
            if valid:
                word = field(int(dut.ctrl_header.value), 128 * kind + 127, 128 * kind)
                payload = field(int(dut.ctrl_payload.value), 512 * kind + 511, 512 * kind)
                link = field(int(dut.ctrl_link.value), 5 * kind + 4, 5 * kind)
                assert (link, word, payload) == outputs[kind], \
                    f"cycle {self.cycle}: {KIND_NAMES[kind]} output differs from the model"
                if ctrl_ready[kind]:
                    self.received[kind] += 1
                    self.arrivals[kind].append(outputs[kind])

        model_cells = [None] * SOURCES
        for source in granted:
            cell_type, dest, word, payload = self.ctrl_presented[source]
            model_cells[source] = (cell_type, dest, (arrival_link(source), word, payload))
            self.ctrl_presented[source] = None
            self.accepted[source] += 1
            if self.model.kind(cell_type, dest, self.running) is None:
                self.dropped += 1
        self.model.clock(model_cells, ctrl_ready, self.running)

        if int(dut.data_valid.value) and data_ready:
            self._match_data(int(dut.data_header.value), int(dut.data_payload.value))
        if int(dut.seen_valid.value):
            self.seen.append((int(dut.seen_source.value), int(dut.seen_epoch.value)))
        self.cycle += 1

    def _match_data(self, word, payload):
        source = payload & 0xFF
        queue = self.expected_data[source]
        assert queue, f"cycle {self.cycle}: unexpected data cell from source {source}"
        cell = queue.popleft()
        assert word == cell[2] and payload == cell[3], f"cycle {self.cycle}: data cell differs"
        self.received["data"] += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def outstanding(self):
        model = self.model
        return self.pending() + sum(len(q) for q in self.expected_data) \
            + sum(len(model.stored[k]) + (model.out[k] is not None) for k in DEPTHS) \
            + sum(stage is not None for stage in model.stage)

    async def read(self, address):
        dut = self.dut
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

    async def check_queue_registers(self):
        """Drop counts and highest levels read back as the model has them."""
        for kind in (STATUS, CREDIT, REACH):
            drops = await self.read(DROPS_ADDRESS[kind])
            peak = await self.read(PEAK_ADDRESS[kind])
            self.dut._log.info("%s queue: %d dropped, at most %d cells held (model %d, %d)",
                               KIND_NAMES[kind], drops, peak, self.model.drops[kind],
                               self.model.peak[kind])
            assert drops == self.model.drops[kind], f"{KIND_NAMES[kind]} drop count"
            assert peak == self.model.peak[kind], f"{KIND_NAMES[kind]} highest level"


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
    await bench.check_queue_registers()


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
    longest = max(taken - since for _, since, taken in bench.data_waits)
    dut._log.info("data cells taken in %d of %d cycles, per source %s, longest wait %d cycles",
                  sum(busy), len(busy), bench.accepted, longest)
    assert sum(busy) == len(busy), "a cycle without a data cell while every source waited"
    assert max(bench.accepted) - min(bench.accepted) <= 1, "the data cells are shared unfairly"
    assert longest <= SOURCES - 1, "a data cell waited longer than one cell of every other source"
    assert share[0] > 800


@cocotb.test()
async def test_late_cell_behind_the_pointer(dut):
    """Cells come back one a cycle in link order, as a sprayed packet does from a fabric of fixed
    delay, and twice a cell comes a few cycles late on a link that was just served. Each cell
    must be taken in the cycle that the oldest-first model gives, so a late cell waits only for
    the cells presented before it and never for a whole round of the links."""
    bench = ArbBench(dut, random.Random("rxarb-late-cell"))
    await bench.start()

    # Check the order at the end rather than each cycle, so a failure gives the late cell's wait
    bench.check_order = False
    rounds = 8
    start = 2
    lateness = min(3, LINKS - 1)
    late = {(LINKS // 2 - 1, 1): lateness, (LINKS - 1, 4): lateness}
    due = [[start + link + LINKS * turn + late.get((link, turn), 0) for turn in range(rounds)]
           for link in range(LINKS)] + [[]]
    cycles = start + LINKS * rounds + 2 * SOURCES
    expected = oldest_first_takes(due, cycles)
    dut._log.info("%d links, %d cells a link, late cells %s", LINKS, rounds, sorted(late))

    # Release each cell to its link when it is due
    releases = [deque(cycles_due) for cycles_due in due]
    while bench.cycle < cycles:
        for link, queue in enumerate(releases):
            while queue and queue[0] <= bench.cycle:
                queue.popleft()
                bench.add(link, CELL_UNICAST, origin=7)
        await bench.step()

    # Bound the wait of the late cells, then compare every cell with the model
    taken = [[cycle for source, _, cycle in bench.data_waits if source == link]
             for link in range(SOURCES)]
    longest = max(cycle - due[link][turn] for link in range(LINKS)
                  for turn, cycle in enumerate(taken[link]))
    dut._log.info("longest wait from the due cycle %d cycles", longest)
    for link, turn in sorted(late):
        wait = taken[link][turn] - due[link][turn]
        bound = expected[link][turn] - due[link][turn]
        dut._log.info("late cell %d of link %d: taken %d cycles after it was due (model %d)",
                      turn, link, wait, bound)
        assert wait <= bound, f"late cell {turn} of link {link} waited {wait} cycles, " \
            f"more than the {bound} of the cells presented before it"
    for link in range(LINKS):
        assert taken[link] == expected[link], \
            f"link {link}: cells taken in cycles {taken[link]}, model {expected[link]}"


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
    """LINK_UP follows the link change pulses, the counters read back per link, and the counters
    of links beyond the link count read 0."""
    bench = ArbBench(dut, random.Random("rxarb-window"))
    await bench.start()
    counters = [0x1000 + 17 * link for link in range(LINKS)]
    dut.link_rx_cells.value = sum(value << (32 * link) for link, value in enumerate(counters))
    high, low = min(5, LINKS - 1), min(2, LINKS - 2)

    async def pulse(mask):
        await FallingEdge(dut.clk)
        dut.link_events.value = mask
        await FallingEdge(dut.clk)
        dut.link_events.value = 0

    read = bench.read

    await pulse((1 << high) | (1 << low))
    assert await read(0x000) == (1 << high) | (1 << low)
    await pulse(1 << low)
    assert await read(0x000) == 1 << high
    for link in (0, 1, 3, 7, 23):
        expected = counters[link] if link < LINKS else 0
        assert await read(0x1000 + 4 * link) == expected, f"counter of link {link}"
    assert await read(0x0FF) == 0
    dut.reorder_hold.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.hold.value) == 1
    dut._log.info("link window and hold checked")


@cocotb.test()
async def test_full_queue_drops_and_counts(dut):
    """With the consumers stalled, each queue fills to its depth and the cells beyond it are
    dropped and counted, while the data output keeps taking a cell a cycle."""
    rng = random.Random("rxarb-full-queues")
    bench = ArbBench(dut, rng)
    await bench.start()
    bench.ctrl_ready_rates = [0.0, 0.0, 0.0]
    per_kind = {CELL_STATUS: DEPTHS[STATUS] + 13, CELL_CREDIT: DEPTHS[CREDIT] + 9,
                CELL_REACH: DEPTHS[REACH] + 5}
    for cell_type, count in per_kind.items():
        for index in range(count):
            bench.add(index % SOURCES, cell_type, dest=ADAPTER_ID, origin=3)
    for index in range(400):
        bench.add(index % LINKS, CELL_UNICAST, origin=4)
    await bench.run(300)
    busy = bench.data_accepts_per_cycle[5:300]
    dut._log.info("data cells taken in %d of %d cycles with every control output stalled",
                  sum(busy), len(busy))
    assert sum(busy) == len(busy), "a data cell waited behind the stalled control queues"
    assert not any(bench.ctrl_queues) and not bench.data_queues[LINKS] \
        and all(cell is None for cell in bench.ctrl_presented), "control cells left at the links"
    for kind in (STATUS, CREDIT, REACH):
        assert bench.model.drops[kind] > 0, f"the {KIND_NAMES[kind]} queue never filled"

    bench.ctrl_ready_rates = [0.5, 0.5, 0.5]
    for _ in range(20):
        await bench.run(50)
        if bench.outstanding() == 0:
            break
    assert bench.outstanding() == 0, "cells left behind"
    for kind in (STATUS, CREDIT, REACH):
        assert bench.received[kind] == DEPTHS[kind], f"{KIND_NAMES[kind]} cells kept"
    await bench.check_queue_registers()


@cocotb.test()
async def test_control_bursts_in_link_order(dut):
    """Bursts of control cells from every source under random stalls leave each queue in the
    model's order, which keeps the order of every link, and drops only where the model drops."""
    rng = random.Random("rxarb-control-bursts")
    bench = ArbBench(dut, rng)
    await bench.start()
    for burst in range(6):
        for source in range(SOURCES):
            for _ in range(rng.randrange(3, 9)):
                bench.add(source, rng.choice(CONTROL_TYPES + (CELL_UNICAST,)),
                          dest=ADAPTER_ID if rng.random() < 0.9 else 1, origin=6)
        bench.ctrl_ready_rates = [rng.choice([0.05, 0.3, 0.9]) for _ in range(3)]
        await bench.run(150)
    bench.ctrl_ready_rates = [1.0, 1.0, 1.0]
    for _ in range(20):
        await bench.run(50)
        if bench.outstanding() == 0:
            break
    assert bench.outstanding() == 0, "cells left behind"
    for kind in (STATUS, CREDIT, REACH):
        by_link = {}
        for link, word, _ in bench.arrivals[kind]:
            serial = field(word, 100, 85) % 4096
            assert by_link.get(link, -1) < serial, f"{KIND_NAMES[kind]} cells of link {link} reordered"
            by_link[link] = serial
    dut._log.info("received %s, drops %s", bench.received, bench.model.drops)
    await bench.check_queue_registers()

"""Reorder unit tests against the reference model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from reorder_model import CLASSES, MC_ENTRIES, SEQ_MOD, WINDOW, Cell, ReorderModel, packets

GAP_TIMEOUT = 1700
OPEN_TIMEOUT = 27200
SKEW_HOLD = 850
WATCHDOG_CYCLES = 100000
ACTIONS = {0: "deliver", 1: "drop", 2: "abort"}

REG_RELEASED = 0x000
REG_DUPLICATES = 0x001
REG_GAP_TIMEOUTS = 0x002
REG_OPEN_TIMEOUTS = 0x003
REG_STASH_USED = 0x004
REG_HOLD_CYCLES = 0x005
REG_RESYNCS = 0x006
REG_MC_TABLE_DROPS = 0x007
REG_INTAKE_STALLS = 0x008

# Timer scan of the reorder guide, and the cycles from rdesc to the decision and on to rel
CONTEXTS_SMALL = 128
CONTEXTS_FULL = 2048
TIMER_TURN = 4
PIPELINE_CYCLES = 8
# A further gap skipped at once waits for at most one walk of 32 sequence numbers, which covers at
# least one a cycle (reorder guide, Timers)
WALK_CYCLES = 32
# Arrival cycles of the five held cells of the oldest-cell tests, the later three taking both runs
SPREAD_ARRIVALS = (0, 3, 600, 900, 1000)


def pack_meta(cell):
    """afa_rx_meta_t, most significant field first."""
    fields = [
        (1, int(cell.mcast)), (8, cell.source), (13, cell.mc_group), (5, cell.port),
        (3, cell.tclass), (16, cell.seq), (1, 0), (1, int(cell.sop)), (1, int(cell.eop)),
        (1, 0), (9, cell.length), (8, 0), (8, 0),
    ]
    value = 0
    for width, field_value in fields:
        value = (value << width) | (field_value & ((1 << width) - 1))
    return value


def unpack_meta(value):
    widths = [("mcast", 1), ("source", 8), ("mc_group", 13), ("port", 5), ("tclass", 3),
              ("seq", 16), ("epoch", 1), ("sop", 1), ("eop", 1), ("poison", 1),
              ("length", 9), ("offset2", 8), ("offset3", 8)]
    result = {}
    shift = sum(width for _, width in widths)
    for name, width in widths:
        shift -= width
        result[name] = (value >> shift) & ((1 << width) - 1)
    return result


class Bench:
    """Drives afa_reorder_tb and records what it releases."""

    def __init__(self, dut, name, gap=GAP_TIMEOUT, open_timeout=OPEN_TIMEOUT, skew=SKEW_HOLD,
                 release_ready=1.0):
        self.dut = dut
        self.rng = random.Random(name)
        self.gap = gap
        self.open_timeout = open_timeout
        self.skew = skew
        self.release_ready = release_ready
        self.cycle = 0
        self.schedule = []
        self.accepted = []
        self.released = []
        self.hold_cycles = 0
        self.event_counts = [0, 0, 0, 0]
        self.event_cycles = [[], [], [], []]
        self.generation = [0] * 256
        self.cells = {}
        self.next_buffer = 1
        self.stall_cycles = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.gap_timeout_cycles.value = self.gap
        dut.open_timeout_cycles.value = self.open_timeout
        dut.skew_hold_cycles.value = self.skew
        dut.rdesc_valid.value = 0
        dut.rdesc_buffer.value = 0
        dut.rdesc_meta.value = 0
        dut.rel_ready.value = 0
        dut.peer_generation.value = 0
        dut.reg_req.value = 0
        dut.reg_write.value = 0
        dut.reg_addr.value = 0
        dut.reg_wdata.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        while not int(dut.rdesc_ready.value) and self.cycle < 3000:
            await RisingEdge(dut.clk)
        # The context sweep must finish before arrivals are taken
        self.dut._log.info("reset done")

    def cell(self, source, tclass, seq, sop, eop, **extra):
        cell = Cell(self.next_buffer, source, tclass, seq % SEQ_MOD, sop, eop, **extra)
        self.cells[cell.buffer] = cell
        self.next_buffer += 1
        return cell

    def packet_cells(self, source, tclass, first_seq, lengths):
        """Cells of consecutive packets of the given lengths in cells."""
        cells = []
        seq = first_seq
        for length in lengths:
            for index in range(length):
                cells.append(self.cell(source, tclass, seq, index == 0, index == length - 1))
                seq += 1
        return cells

    def send(self, cells, at=None, spacing=0):
        """Queue cells in the given order, no earlier than cycle at."""
        when = self.cycle if at is None else at
        for cell in cells:
            self.schedule.append((when, cell))
            when += spacing

    def set_generation(self, source, value):
        self.generation[source] = value % 8
        packed = 0
        for index, generation in enumerate(self.generation):
            packed |= generation << (3 * index)
        self.dut.peer_generation.value = packed

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError("watchdog: test ran past its cycle limit")
            offer = self.schedule[0] if self.schedule and self.schedule[0][0] <= self.cycle else None
            if offer is not None:
                dut.rdesc_valid.value = 1
                dut.rdesc_buffer.value = offer[1].buffer
                dut.rdesc_meta.value = pack_meta(offer[1])
            else:
                dut.rdesc_valid.value = 0
            ready = self.rng.random() < self.release_ready
            dut.rel_ready.value = int(ready)
            await ReadOnly()
            if offer is not None:
                if int(dut.rdesc_ready.value):
                    self.schedule.pop(0)
                    self.accepted.append((self.cycle, offer[1], self.generation[offer[1].source]))
                else:
                    self.stall_cycles += 1
            if ready and int(dut.rel_valid.value):
                meta = unpack_meta(int(dut.rel_meta.value))
                self.released.append({
                    "cycle": self.cycle,
                    "action": ACTIONS[int(dut.rel_op.value)],
                    "has_buffer": int(dut.rel_has_buffer.value),
                    "buffer": int(dut.rel_buffer.value),
                    "context": int(dut.rel_context.value),
                    "meta": meta,
                })
            if int(dut.hold.value):
                self.hold_cycles += 1
            events = int(dut.events.value)
            for bit in range(4):
                self.event_counts[bit] += (events >> bit) & 1
                if (events >> bit) & 1:
                    self.event_cycles[bit].append(self.cycle)

    async def wait_cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await RisingEdge(self.dut.clk)

    async def wait_sent(self, limit=20000):
        target = self.cycle + limit
        while self.schedule and self.cycle < target:
            await RisingEdge(self.dut.clk)
        assert not self.schedule, f"{len(self.schedule)} descriptors never accepted"

    async def read_register(self, address, wait_edge=True):
        dut = self.dut
        if wait_edge:
            await RisingEdge(dut.clk)
        dut.reg_req.value = 1
        dut.reg_write.value = 0
        dut.reg_addr.value = address
        for _ in range(20):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.reg_ack.value):
                value = int(dut.reg_rdata.value)
                await RisingEdge(dut.clk)
                dut.reg_req.value = 0
                return value
        raise AssertionError(f"register 0x{address:03x} not acknowledged")

    # Checks
    def dut_stream(self):
        """Release stream keyed like the model: unicast by context, multicast by its table entry."""
        stream = []
        for item in self.released:
            if item["meta"]["mcast"]:
                key = ("mc-entry", item["context"])
            else:
                key = item["context"]
            buffer = item["buffer"] if item["has_buffer"] else None
            stream.append((item["action"], key, buffer))
        return stream

    def model(self):
        model = ReorderModel(self.gap, self.open_timeout, self.skew)
        for cycle, cell, generation in self.accepted:
            model.arrive(cycle, cell, generation)
        model.advance(self.cycle)
        return model

    def check(self, expect_all_released=True, log_releases=False):
        log = self.dut._log
        model = self.model()
        stream = self.dut_stream()

        if log_releases:
            for item in self.released:
                log.info("release %s", item)
        # Every descriptor is released once, and only descriptors taken in
        seen = {}
        for action, _, buffer in stream:
            if buffer is not None:
                assert buffer not in seen, f"buffer {buffer} released twice ({seen[buffer]}, {action})"
                seen[buffer] = action
        taken = {cell.buffer for _, cell, _ in self.accepted}
        assert set(seen) <= taken, f"released buffers never taken in: {sorted(set(seen) - taken)[:8]}"
        if expect_all_released:
            missing = taken - set(seen)
            assert not missing, f"{len(missing)} descriptors still held: {sorted(missing)[:8]}"

        # Unicast order per context and sender generation
        generation_of = {cell.buffer: generation for _, cell, generation in self.accepted}
        last_seq = {}
        for item in self.released:
            if item["action"] == "deliver" and not item["meta"]["mcast"]:
                context = (item["context"], generation_of[item["buffer"]])
                seq = item["meta"]["seq"]
                if context in last_seq:
                    step = (seq - last_seq[context]) % SEQ_MOD
                    # A jump past the window is a resynchronized restart, a step back is an error
                    assert 0 < step <= SEQ_MOD - WINDOW, f"context {context} released {seq} after {last_seq[context]}"
                last_seq[context] = seq

        # Completed packets against the model
        dut_packets = packets(stream, self.cells)
        model_packets = packets(model.releases, self.cells)
        unicast_dut = {key: value for key, value in dut_packets.items() if isinstance(key, int)}
        unicast_model = {key: value for key, value in model_packets.items() if isinstance(key, int)}
        for key in sorted(set(unicast_dut) | set(unicast_model)):
            got = unicast_dut.get(key, [])
            want = unicast_model.get(key, [])
            if got != want:
                self.log_difference(key, stream, model, got, want)
            assert got == want, (f"context {key}: {len(got)} packets delivered, model {len(want)}; "
                                 f"first difference {next((g, w) for g, w in zip(got + [None] * len(want), want + [None] * len(got)) if g != w)}")
        multicast_dut = sorted(p for key, value in dut_packets.items() if not isinstance(key, int) for p in value)
        multicast_model = sorted(p for key, value in model_packets.items() if not isinstance(key, int) for p in value)
        assert multicast_dut == multicast_model, f"multicast packets {multicast_dut} model {multicast_model}"

        # Delivered and dropped sets against the model
        model_action = {buffer: action for action, _, buffer in model.releases if buffer is not None}
        for buffer, action in seen.items():
            if buffer in model_action:
                assert action == model_action[buffer], (
                    f"buffer {buffer} seq {self.cells[buffer].seq}: {action}, model {model_action[buffer]}")
        delivered = sum(1 for action in seen.values() if action == "deliver")
        log.info("checked %d releases, %d delivered, %d packets, model counts %s",
                 len(stream), delivered, sum(len(v) for v in dut_packets.values()), model.counts)
        return model

    def log_difference(self, key, stream, model, got, want):
        """Show both release streams of a context around the first differing packet."""
        first = next(index for index, pair in enumerate(zip(got + [()] * len(want), want + [()] * len(got)))
                     if pair[0] != pair[1])
        around = set()
        for packet in (got[first - 1:first + 2] + want[first - 1:first + 2]):
            around.update(packet)
        low, high = min(around) - 3, max(around) + 3
        accepted = {cell.buffer: cycle for cycle, cell, _ in self.accepted}
        for name, releases in (("dut", stream), ("model", model.releases)):
            for action, release_key, buffer in releases:
                if release_key == key and (buffer is None or low <= buffer <= high):
                    cell = self.cells.get(buffer)
                    self.dut._log.info("%s %s buffer %s seq %s sop %s eop %s accepted %s", name, action,
                                       buffer, cell and cell.seq, cell and cell.sop, cell and cell.eop,
                                       accepted.get(buffer))

    async def check_counters(self, model, names=("duplicates", "gap_timeouts", "open_timeouts", "resyncs")):
        addresses = {"duplicates": REG_DUPLICATES, "gap_timeouts": REG_GAP_TIMEOUTS,
                     "open_timeouts": REG_OPEN_TIMEOUTS, "resyncs": REG_RESYNCS,
                     "mc_table_drops": REG_MC_TABLE_DROPS}
        for name in names:
            value = await self.read_register(addresses[name])
            self.dut._log.info("counter %s = %d (model %d)", name, value, model.counts[name])
            assert value == model.counts[name], f"{name} counter {value}, model {model.counts[name]}"
        released = await self.read_register(REG_RELEASED)
        delivered = sum(1 for item in self.released if item["action"] == "deliver")
        assert released == delivered, f"RELEASED {released}, delivered {delivered}"

        # Event pulses, one per counted occurrence
        pulses = dict(zip(("gap_timeouts", "open_timeouts", "resyncs"), self.event_counts[:3]))
        for name, count in pulses.items():
            assert count == model.counts[name], f"{name} events {count}, model {model.counts[name]}"


async def start_context(bench, source, tclass, first_seq):
    """Open a context at a known sequence with one packet and let the skew hold expire."""
    bench.send(bench.packet_cells(source, tclass, first_seq, [1]))
    await bench.wait_sent()
    # The full-size timer scan visits a context every 128 cycles, so the start may begin that late
    await bench.wait_cycles(bench.skew + 300)


def slice_of(context):
    """Engine slice of a context, the parity of its number."""
    return bin(context).count("1") % 2


def class_in_slice(source, engine_slice):
    """Lowest class of a source whose context is decided in the given slice."""
    return next(tclass for tclass in range(CLASSES) if slice_of(source * CLASSES + tclass) == engine_slice)


def skewed(cells, rng, skew):
    """Arrival order with each cell moved later by up to skew positions."""
    keyed = [(index + rng.uniform(0, skew), cell) for index, cell in enumerate(cells)]
    return [cell for _, cell in sorted(keyed, key=lambda item: item[0])]


@cocotb.test()
async def random_skew(dut):
    """Eight contexts of mixed packets, skewed within the window, with release backpressure."""
    bench = Bench(dut, "random_skew", release_ready=0.8)
    await bench.start()
    streams = []
    for index in range(8):
        source, tclass = index % 16, (index * 3) % CLASSES
        first = bench.rng.randrange(SEQ_MOD)
        await start_context(bench, source, tclass, first)
        lengths = [bench.rng.randint(1, 6) for _ in range(30)]
        streams.append(skewed(bench.packet_cells(source, tclass, first + 1, lengths), bench.rng, 150))
    merged = []
    while any(streams):
        stream = bench.rng.choice([s for s in streams if s])
        merged.append(stream.pop(0))
    dut._log.info("sending %d cells over 8 contexts", len(merged))
    bench.send(merged)
    await bench.wait_sent()
    await bench.wait_cycles(400)
    model = bench.check()
    assert model.counts["gap_timeouts"] == 0
    await bench.check_counters(model)


@cocotb.test()
async def four_wide_drain(dut):
    """A long run of held cells drains at close to one a cycle once the gap fills."""
    bench = Bench(dut, "four_wide_drain")
    await bench.start()
    await start_context(bench, 3, 1, 100)
    cells = bench.packet_cells(3, 1, 101, [2] * 150)
    bench.send(cells[1:])
    await bench.wait_sent()
    await bench.wait_cycles(20)
    before = len(bench.released)
    bench.send(cells[:1])
    await bench.wait_sent()
    await bench.wait_cycles(600)
    drained = [item["cycle"] for item in bench.released[before:]]
    span = drained[-1] - drained[0] + 1
    dut._log.info("drained %d cells in %d cycles", len(drained), span)
    assert len(drained) == len(cells)
    assert span <= len(cells) * 1.1 + 8, f"drain took {span} cycles for {len(cells)} cells"
    model = bench.check()
    await bench.check_counters(model)


@cocotb.test()
async def stash_overflow_hold(dut):
    """More held cells than the table sets can take fill the stash and raise hold, with no drop."""
    bench = Bench(dut, "stash_overflow_hold")
    await bench.start()
    await start_context(bench, 5, 2, 1000)
    cells = bench.packet_cells(5, 2, 1001, [1] * 560)
    # Cell 1001 is lost, so the rest waits for the gap timeout while the store fills
    bench.send(cells[1:])
    await bench.wait_sent(limit=8000)
    await bench.wait_cycles(400)
    stash = await bench.read_register(REG_STASH_USED)
    hold_cycles = await bench.read_register(REG_HOLD_CYCLES)
    intake_stalls = await bench.read_register(REG_INTAKE_STALLS)
    dut._log.info("hold seen for %d cycles, HOLD_CYCLES %d, stalls %d, INTAKE_STALLS %d, stash now %d",
                  bench.hold_cycles, hold_cycles, bench.stall_cycles, intake_stalls, stash)
    assert bench.hold_cycles > 0, "hold never raised"
    assert bench.stall_cycles > 0, "arrivals never held back"
    assert hold_cycles >= bench.hold_cycles
    assert intake_stalls == bench.stall_cycles, f"INTAKE_STALLS {intake_stalls}, testbench saw {bench.stall_cycles}"
    model = bench.check()
    assert all(item["action"] == "deliver" for item in bench.released[1:])
    await bench.check_counters(model)


@cocotb.test()
async def wrap_gap(dut):
    """A gap straddling sequence wrap, filled late, then lost and skipped."""
    bench = Bench(dut, "wrap_gap")
    await bench.start()
    await start_context(bench, 7, 0, SEQ_MOD - 20)
    cells = bench.packet_cells(7, 0, SEQ_MOD - 19, [3] * 12)
    held = [cell for cell in cells if not (SEQ_MOD - 3 <= cell.seq or cell.seq <= 2)]
    late = [cell for cell in cells if cell not in held]
    bench.send(held)
    await bench.wait_sent()
    await bench.wait_cycles(600)
    bench.send(late)
    await bench.wait_sent()
    await bench.wait_cycles(100)

    # A second gap is never filled
    cells = bench.packet_cells(7, 0, 17, [3] * 6)
    bench.send([cell for cell in cells if cell.seq not in (20, 21)])
    await bench.wait_sent()

    # A lost gap across the wrap in another context
    await start_context(bench, 7, 1, SEQ_MOD - 10)
    cells = bench.packet_cells(7, 1, SEQ_MOD - 9, [2] * 8)
    bench.send([cell for cell in cells if cell.seq not in (SEQ_MOD - 1, 0, 1)])
    await bench.wait_sent()
    await bench.wait_cycles(GAP_TIMEOUT + 300)
    model = bench.check()
    assert model.counts["gap_timeouts"] == 2
    await bench.check_counters(model)


@cocotb.test()
async def gap_skip_several(dut):
    """Several losses cost one gap timeout: later gaps with overdue cells are skipped at once."""
    bench = Bench(dut, "gap_skip_several")
    await bench.start()
    await start_context(bench, 2, 4, 500)
    cells = bench.packet_cells(2, 4, 501, [4] * 20)
    lost = {cells[5].seq, cells[17].seq, cells[18].seq, cells[40].seq, cells[62].seq}
    bench.send(skewed([cell for cell in cells if cell.seq not in lost], bench.rng, 6))
    await bench.wait_sent()
    start = bench.cycle
    await bench.wait_cycles(GAP_TIMEOUT + 300)
    model = bench.check()
    last = bench.released[-1]["cycle"]
    dut._log.info("all releases done %d cycles after the last arrival", last - start)
    assert last - start < GAP_TIMEOUT + 100, "skips were not taken at once"
    assert model.counts["gap_timeouts"] == 4
    await bench.check_counters(model)


async def fill_behind_edge(dut, name, edge_count):
    """Hold cells at the far edge of the window, fill the gap in order, check the gap timeout."""
    bench = Bench(dut, name)
    await bench.start()
    source, tclass, first = 12, 0, 30000

    # Hold the cells at the window edge, the highest first, then fill the gap one cell every 3
    # cycles. The fabric swaps one early pair, as two links of the spray can, so that a walk looks
    # for the edge cells.
    await start_context(bench, source, tclass, first)
    edge = bench.packet_cells(source, tclass, first + WINDOW - edge_count + 1, [1] * edge_count)
    edge.reverse()
    fill = bench.packet_cells(source, tclass, first + 1, [1] * (WINDOW - edge_count))
    fill[16], fill[17] = fill[17], fill[16]
    bench.send(edge)
    await bench.wait_sent()
    bench.send(fill, spacing=3)
    dut._log.info("holding seq %s, filling %d cells in order", [cell.seq for cell in edge],
                  len(fill))
    await bench.wait_sent(limit=4 * 3 * WINDOW)
    await bench.wait_cycles(400)

    # Check the bound of the reorder guide for a context that expires alone, plus the pipeline,
    # from the arrival of the oldest held cell
    contexts = CONTEXTS_FULL if int(dut.FULL_SIZE.value) else CONTEXTS_SMALL
    rows = contexts // 2 // 16
    bound = TIMER_TURN + 2 * rows + 3 + PIPELINE_CYCLES
    accepted = {cell.buffer: cycle for cycle, cell, _ in bench.accepted}
    released = {item["buffer"]: item for item in bench.released if item["has_buffer"]}
    oldest = accepted[edge[0].buffer]
    for cell in edge:
        assert cell.buffer in released, f"held seq {cell.seq} never released"
        waited = released[cell.buffer]["cycle"] - oldest
        dut._log.info("held seq %d released %d cycles after the oldest held cell was taken, "
                      "limit %d", cell.seq, waited, bench.gap + bound)
        assert released[cell.buffer]["action"] == "deliver"
        assert waited <= bench.gap + bound, (
            f"held seq {cell.seq} released {waited} cycles after the oldest held cell was taken")

    # Compare every cell taken clear of the timeout with the model
    model = bench.model()
    assert model.counts["gap_timeouts"] == 1
    model_action = {buffer: action for action, _, buffer in model.releases if buffer is not None}
    deadline = oldest + bench.gap
    compared = 0
    for buffer, item in released.items():
        if deadline <= accepted[buffer] <= deadline + bound:
            continue
        assert item["action"] == model_action[buffer], (
            f"seq {bench.cells[buffer].seq} taken in cycle {accepted[buffer]}: {item['action']}, "
            f"model {model_action[buffer]}")
        compared += 1
    assert len(released) == len(accepted), f"{len(accepted) - len(released)} cells never released"
    dut._log.info("%d releases match the model, %d taken near the timeout left out", compared,
                  len(released) - compared)

    # Expect one gap timeout, and every dropped fill cell counted as a duplicate
    assert bench.event_counts[0] == 1, f"{bench.event_counts[0]} gap timeout events"
    timeouts = await bench.read_register(REG_GAP_TIMEOUTS)
    duplicates = await bench.read_register(REG_DUPLICATES)
    dropped = sum(1 for item in released.values() if item["action"] == "drop")
    dut._log.info("GAP_TIMEOUTS %d, DUPLICATES %d, %d cells dropped", timeouts, duplicates, dropped)
    assert timeouts == 1, f"GAP_TIMEOUTS {timeouts}"
    assert duplicates == dropped, f"DUPLICATES {duplicates}, {dropped} cells dropped"


@cocotb.test()
async def gap_timer_during_fill(dut):
    """A cell held at the far edge of the window times out on time while the gap fills in order."""
    await fill_behind_edge(dut, "gap_timer_during_fill", 1)


@cocotb.test()
async def gap_timer_edge_pair(dut):
    """Two cells held at the far edge of the window time out on time while the gap fills in order."""
    await fill_behind_edge(dut, "gap_timer_edge_pair", 2)


async def fill_below_scattered(dut, name, offsets, spacing, swap, arrivals=None):
    """Hold cells that are not one run, fill the gap below them in order, check the gap timeouts.

    The held cells are given as offsets from the last delivered cell, in arrival order. They arrive
    3 cycles apart, or at the given cycles from the first when arrivals is set. Every held cell
    must be decided within GAP_TIMEOUT of the oldest cell still held, plus the timer bound of a
    context that expires alone, and GAP_TIMEOUTS must count one for each gap the model skips."""
    bench = Bench(dut, name)
    await bench.start()
    contexts = CONTEXTS_FULL if int(dut.FULL_SIZE.value) else CONTEXTS_SMALL
    rows = contexts // 2 // 16
    bound = TIMER_TURN + 2 * rows + 3 + PIPELINE_CYCLES
    source, tclass, first = 9, 5, bench.rng.randrange(SEQ_MOD)
    await start_context(bench, source, tclass, first)

    # Send the held cells, and the rest of the window in order from cycle 20
    held = [bench.cell(source, tclass, first + offset, True, True) for offset in offsets]
    start = bench.cycle + 2
    if arrivals is None:
        arrivals = [3 * index for index in range(len(held))]
    fill = [bench.cell(source, tclass, first + offset, True, True)
            for offset in range(1, WINDOW) if offset not in offsets]
    if swap:
        fill[16], fill[17] = fill[17], fill[16]

    # Merge both by time, because the testbench offers its schedule strictly in order
    timed = [(start + arrival, cell) for arrival, cell in zip(arrivals, held)]
    timed += [(start + 20 + spacing * index, cell) for index, cell in enumerate(fill)]
    timed.sort(key=lambda item: item[0])
    bench.schedule.extend(timed)
    dut._log.info("holding offsets %s from cycles %s, filling %d cells every %d cycles%s", offsets,
                  arrivals, len(fill), spacing, ", one early pair swapped" if swap else "")
    await bench.wait_sent(limit=2 * spacing * WINDOW)
    await bench.wait_cycles(bench.gap + 400)

    # Decide every held cell in time, from the oldest cell held when it left
    accepted = {cell.buffer: cycle for cycle, cell, _ in bench.accepted}
    released = {item["buffer"]: item for item in bench.released if item["has_buffer"]}
    for cell in held:
        assert cell.buffer in released, f"held seq {cell.seq} never released"
    windows = []
    late = []
    for cell in held:
        left = released[cell.buffer]["cycle"]
        oldest = min(accepted[other.buffer] for other in held
                     if released[other.buffer]["cycle"] >= left)
        waited = left - oldest

        # Allow one walk for every gap skipped before this one since the timeout
        skipped = sum(1 for other in held
                      if oldest + bench.gap <= released[other.buffer]["cycle"] < left)
        limit = bench.gap + bound + WALK_CYCLES * skipped
        dut._log.info("held seq %d released %d cycles after the oldest held cell was taken, "
                      "limit %d after %d skips", cell.seq, waited, limit, skipped)
        if waited > limit:
            late.append((waited, cell.seq, limit))
        windows.append((accepted[cell.buffer] + bench.gap,
                        accepted[cell.buffer] + bench.gap + bound))

    # Read the counters before any check, so that a failing run still reports them
    model = bench.model()
    timeouts = await bench.read_register(REG_GAP_TIMEOUTS)
    duplicates = await bench.read_register(REG_DUPLICATES)
    dropped = sum(1 for item in released.values() if item["action"] == "drop")
    dut._log.info("GAP_TIMEOUTS %d (model %d), DUPLICATES %d, %d cells dropped", timeouts,
                  model.counts["gap_timeouts"], duplicates, dropped)
    if late:
        waited, seq, limit = max(late)
        raise AssertionError(f"{len(late)} held cells released late, seq {seq} {waited} cycles "
                             f"after the oldest held cell was taken, limit {limit}")

    # Compare every cell taken clear of a timeout with the model
    model_action = {buffer: action for action, _, buffer in model.releases if buffer is not None}
    compared = 0
    for buffer, item in released.items():
        if any(low <= accepted[buffer] <= high for low, high in windows):
            continue
        assert item["action"] == model_action[buffer], (
            f"seq {bench.cells[buffer].seq} taken in cycle {accepted[buffer]}: {item['action']}, "
            f"model {model_action[buffer]}")
        compared += 1
    assert len(released) == len(accepted), f"{len(accepted) - len(released)} cells never released"
    dut._log.info("%d releases match the model, %d taken near a timeout left out", compared,
                  len(released) - compared)

    # Count one gap timeout per skipped gap, and every dropped fill cell as a duplicate
    assert bench.event_counts[0] == model.counts["gap_timeouts"], (
        f"{bench.event_counts[0]} gap timeout events, model {model.counts['gap_timeouts']}")
    assert timeouts == model.counts["gap_timeouts"], (
        f"GAP_TIMEOUTS {timeouts}, model {model.counts['gap_timeouts']}")
    assert duplicates == dropped, f"DUPLICATES {duplicates}, {dropped} cells dropped"


@cocotb.test()
async def gap_skip_below_edge(dut):
    """A cell held below the window edge is skipped to at the gap timeout while the gap fills."""
    await fill_below_scattered(dut, "gap_skip_below_edge", (WINDOW, 1001), 3, True)


@cocotb.test()
async def gap_skip_below_edge_far(dut):
    """The same with the lower held cell 3,001 cells ahead and one fill cell every 4 cycles."""
    await fill_below_scattered(dut, "gap_skip_below_edge_far", (WINDOW, 3001), 4, True)


@cocotb.test()
async def gap_skip_after_drain(dut):
    """A cell at the window edge times out on time after the fill released an older held cell."""
    await fill_below_scattered(dut, "gap_skip_after_drain", (3, WINDOW), 3, False)


@cocotb.test()
async def gap_skip_after_drain_late(dut):
    """The same with the older held cell 41 cells ahead and one fill cell every 4 cycles."""
    await fill_below_scattered(dut, "gap_skip_after_drain_late", (41, WINDOW), 4, True)


@cocotb.test()
async def slow_open_packet(dut):
    """A packet sent slower than the gap timeout is not cut, a packet missing its end times out."""
    bench = Bench(dut, "slow_open_packet", open_timeout=7000)
    await bench.start()
    await start_context(bench, 9, 6, 40000)
    slow = bench.packet_cells(9, 6, 40001, [5])
    bench.send(slow, spacing=GAP_TIMEOUT + 400)
    await bench.wait_sent(limit=12000)
    await bench.wait_cycles(50)
    stalled = bench.packet_cells(9, 6, 40006, [4])
    bench.send(stalled[:3])
    await bench.wait_sent()
    await bench.wait_cycles(7000 + 200)

    # The end of the discarded packet comes late and is dropped, the next packet goes through
    after = bench.packet_cells(9, 6, 40010, [2])
    bench.send(stalled[3:] + after)
    await bench.wait_sent()
    await bench.wait_cycles(100)
    model = bench.check()
    assert model.counts["open_timeouts"] == 1
    assert model.counts["gap_timeouts"] == 0
    delivered = {item["buffer"] for item in bench.released if item["action"] == "deliver"}
    assert all(cell.buffer in delivered for cell in slow), "slow packet was cut"
    await bench.check_counters(model)


@cocotb.test()
async def peer_reset_overtake(dut):
    """After a peer reset the context restarts at zero, with a later packet arriving first."""
    bench = Bench(dut, "peer_reset_overtake")
    await bench.start()
    await start_context(bench, 11, 3, 9000)
    old = bench.packet_cells(11, 3, 9001, [3, 3])
    bench.send([old[0], old[1], old[3], old[4]])
    await bench.wait_sent()
    await bench.wait_cycles(50)
    bench.set_generation(11, 1)
    await bench.wait_cycles(10)
    first, second, third = (bench.packet_cells(11, 3, 0, [3]), bench.packet_cells(11, 3, 3, [2]),
                            bench.packet_cells(11, 3, 5, [4]))
    bench.send(second + third[2:] + first + third[:2])
    await bench.wait_sent()
    await bench.wait_cycles(200)
    model = bench.check()
    delivered = [item["meta"]["seq"] for item in bench.released
                 if item["action"] == "deliver" and item["context"] == 11 * CLASSES + 3]
    dut._log.info("delivered sequence %s", delivered)
    assert delivered[-9:] == list(range(9))

    # The same reset missed by the epoch, found by repeated out-of-window cells
    await start_context(bench, 12, 3, 30000)
    restart = bench.packet_cells(12, 3, 0, [2, 2, 3, 3])
    bench.send(restart[2:4] + restart[0:2] + restart[6:] + restart[4:6])
    await bench.wait_sent()
    await bench.wait_cycles(SKEW_HOLD + GAP_TIMEOUT + 400)
    model = bench.check()
    assert model.counts["resyncs"] >= 1
    await bench.check_counters(model)


@cocotb.test()
async def peer_reset_burst(dut):
    """Eight peer resets inside one purge walk stall no other context of the slice."""
    bench = Bench(dut, "peer_reset_burst")
    await bench.start()
    source, tclass = 3, 4
    context = source * CLASSES + tclass

    # Open the reset context and four more contexts of its slice
    others = [(other, class_in_slice(other, slice_of(context))) for other in (5, 6, 7, 9)]
    next_seq = {}
    for other, other_class in others:
        first = bench.rng.randrange(SEQ_MOD)
        bench.send(bench.packet_cells(other, other_class, first, [1]))
        next_seq[(other, other_class)] = first + 1
    await start_context(bench, source, tclass, 64000)

    # Hold cells 3,000 past a gap, so that the purge walk of the first reset is long
    stale = bench.packet_cells(source, tclass, 64000 + 3000, [2, 2])
    bench.send(stale)
    await bench.wait_sent()
    await bench.wait_cycles(20)

    # Offer the other contexts one cell every two cycles through the resets and the walk, which is
    # the share of one slice when both slices are loaded evenly at one descriptor a cycle
    begin = bench.cycle + 2
    window = 3000
    timed = []
    offered_at = {}
    streams = {key: [] for key in others}
    for key in others:
        while len(streams[key]) < window // 2 // len(others):
            length = bench.rng.randint(1, 6)
            streams[key] += bench.packet_cells(key[0], key[1], next_seq[key], [length])
            next_seq[key] += length
    background = [cell for group in zip(*streams.values()) for cell in group]
    for index, cell in enumerate(background):
        timed.append((begin + 2 * index, cell))
        offered_at[cell.buffer] = begin + 2 * index

    # Reset the peer eight times, nine cycles apart, each reset seen by a cell of the context that
    # is dropped anyway. Each new generation is reported a cycle ahead of its cell.
    first_reset = begin + 41
    reset_cells = []
    for reset in range(1, 9):
        at = first_reset + 9 * (reset - 1)
        cell = bench.cell(source, tclass, 0, False, True)
        reset_cells.append((at, reset, cell))
        timed.append((at + 1, cell))

    # Hold the last epoch's cells ahead of a late first cell, before the walk passes sequence 0.
    # The model times the cells from their intake, so the first cell must come within the gap
    # timeout of the others.
    final = bench.packet_cells(source, tclass, 1, [3] * 13)
    for index, cell in enumerate(skewed(final[1:], bench.rng, 4)):
        timed.append((first_reset + 1000 + 2 * index, cell))
    timed.append((first_reset + 1400, final[0]))
    timed.sort(key=lambda item: item[0])
    bench.schedule.extend(timed)

    for at, reset, _ in reset_cells:
        await bench.wait_cycles(at - bench.cycle)
        bench.set_generation(source, reset)
        dut._log.info("peer reset %d at cycle %d", reset, bench.cycle - first_reset)
    await bench.wait_sent(limit=window + 2000)
    await bench.wait_cycles(600)

    # The other contexts keep the offered rate, each cell taken within two intake queues of its
    # offer
    taken_at = {cell.buffer: cycle for cycle, cell, _ in bench.accepted}
    late = [taken_at[cell.buffer] - offered_at[cell.buffer] for cell in background]
    dut._log.info("other contexts: %d cells offered at 0.5 a cycle, taken at most %d cycles late",
                  len(background), max(late))
    assert max(late) <= 32, f"a cell of another context was taken {max(late)} cycles late"
    span = taken_at[background[-1].buffer] - taken_at[background[0].buffer] + 1
    rate = len(background) / span
    dut._log.info("other contexts taken at %.3f a cycle", rate)
    assert rate >= 0.5 * 0.99, f"other contexts taken at {rate:.3f} a cycle, offered 0.5"

    model = bench.check()
    actions = {item["buffer"]: item["action"] for item in bench.released if item["has_buffer"]}
    assert all(actions[cell.buffer] == "drop" for cell in stale), "a cell of the old epoch was delivered"
    delivered = [item["meta"]["seq"] for item in bench.released
                 if item["action"] == "deliver" and item["context"] == context]
    assert delivered[-39:] == list(range(1, 40)), f"last epoch delivered as {delivered[-39:]}"
    assert model.counts["gap_timeouts"] == 0
    await bench.check_counters(model)


@cocotb.test()
async def timer_beside_drains(dut):
    """A gap timer that expires while three contexts of its slice drain still gets its turn."""
    bench = Bench(dut, "timer_beside_drains")
    await bench.start()
    lost_source = 2
    lost = (lost_source, class_in_slice(lost_source, 1))
    draining = [(source, class_in_slice(source, 1)) for source in (4, 10, 11)]
    for source, tclass in [lost] + draining:
        bench.send(bench.packet_cells(source, tclass, 500, [1]))
    await bench.wait_sent()
    await bench.wait_cycles(bench.skew + 300)

    # Hold cells behind a lost cell, and long runs behind a late cell in the other contexts
    behind_loss = bench.packet_cells(lost[0], lost[1], 501, [2] * 4)
    runs = [bench.packet_cells(source, tclass, 501, [2] * 50) for source, tclass in draining]
    bench.send(behind_loss[1:])
    expiry = bench.cycle + len(behind_loss) + bench.gap
    for cells in runs:
        bench.send(cells[1:])
    await bench.wait_sent()

    # Fill the three gaps just before the lost cell's gap timer expires
    bench.send([cells[0] for cells in runs], at=expiry - 8)
    await bench.wait_sent(limit=bench.gap + 200)
    await bench.wait_cycles(800)
    timeouts = bench.event_cycles[0]
    assert timeouts, "no gap timeout"
    dut._log.info("gap timer expired about cycle %d, timeout decided in cycle %d, drains of %d cells",
                  expiry, timeouts[0], sum(len(cells) for cells in runs))
    model = bench.check()
    assert model.counts["gap_timeouts"] == 1
    await bench.check_counters(model)


@cocotb.test()
async def timer_scan_full_rows(dut):
    """A gap timer expires while every row of its slice holds expired contexts that wait their turn."""
    bench = Bench(dut, "timer_scan_full_rows", release_ready=0.1)
    await bench.start()
    contexts = [context for context in range(CLASSES * 16) if slice_of(context) == 1]
    followed = 15 * CLASSES + class_in_slice(15, 1)
    others = [context for context in contexts if context != followed]
    first = {context: 500 + 37 * index for index, context in enumerate(contexts)}
    dut._log.info("context %d in the last row of slice 1, %d others", followed, len(others))

    # Open the followed context alone, so that the timer checker follows it
    bench.send(bench.packet_cells(followed // CLASSES, followed % CLASSES, first[followed], [1]))
    await bench.wait_sent()
    await bench.wait_cycles(bench.skew + 300)
    for context in others:
        bench.send(bench.packet_cells(context // CLASSES, context % CLASSES, first[context], [1]))
    await bench.wait_sent()
    await bench.wait_cycles(bench.skew + 600)

    # Lose one cell in every context, lane by lane over the rows, with the followed context at a
    # different place each round. Release backpressure keeps expired contexts waiting in every row,
    # so the scanner reads most rows twice while it goes round to the followed context.
    by_lane = sorted(others, key=lambda context: (context % 32, context // 32))
    for round_index, place in enumerate(range(63, 0, -8)):
        order = by_lane[:place] + [followed] + by_lane[place:]
        start = bench.cycle
        for context in order:
            seq = first[context] + 2 * round_index + 1
            bench.send(bench.packet_cells(context // CLASSES, context % CLASSES, seq, [1, 1])[1:])
        await bench.wait_sent()
        dut._log.info("round %d: followed context sent %d of %d, taken in %d cycles", round_index,
                      place + 1, len(order), bench.cycle - start)
        await bench.wait_cycles(bench.gap + 800)
    timeouts = bench.event_cycles[0]
    assert timeouts, "no gap timeout"
    dut._log.info("%d gap timeouts decided from cycle %d to %d", len(timeouts), timeouts[0], timeouts[-1])
    model = bench.check()
    assert model.counts["gap_timeouts"] == 8 * len(contexts)
    await bench.check_counters(model)


@cocotb.test()
async def multicast_timer_beside_drains(dut):
    """A multicast entry that times out while three contexts of slice 0 drain still gets its turn."""
    bench = Bench(dut, "multicast_timer_beside_drains")
    await bench.start()
    draining = [(source, class_in_slice(source, 0)) for source in (4, 10, 11)]
    for source, tclass in draining:
        bench.send(bench.packet_cells(source, tclass, 500, [1]))
    await bench.wait_sent()
    await bench.wait_cycles(bench.skew + 300)

    # Leave a multicast packet open, and hold long runs behind a late cell in the other contexts
    opened = [bench.cell(6, 3, (7 << 6) | index, index == 0, False, mcast=True, mc_group=5)
              for index in range(2)]
    bench.send(opened)
    expiry = bench.cycle + len(opened) + bench.gap
    runs = [bench.packet_cells(source, tclass, 501, [2] * 50) for source, tclass in draining]
    for cells in runs:
        bench.send(cells[1:])
    await bench.wait_sent()

    # Fill the three gaps just before the multicast entry times out
    bench.send([cells[0] for cells in runs], at=expiry - 8)
    await bench.wait_sent(limit=bench.gap + 200)
    await bench.wait_cycles(800)
    aborts = [item["cycle"] for item in bench.released if item["action"] == "abort" and item["meta"]["mcast"]]
    assert aborts, "the open multicast packet was never discarded"
    dut._log.info("multicast entry expired about cycle %d, discarded in cycle %d, drains of %d cells",
                  expiry, aborts[0], sum(len(cells) for cells in runs))
    model = bench.check()
    await bench.check_counters(model)


@cocotb.test()
async def duplicates_and_multicast(dut):
    """Duplicates behind the window are dropped, multicast packets reassemble or are discarded."""
    bench = Bench(dut, "duplicates_and_multicast")
    await bench.start()
    await start_context(bench, 4, 5, 200)
    cells = bench.packet_cells(4, 5, 201, [2, 2])
    again = [bench.cell(4, 5, cell.seq, cell.sop, cell.eop) for cell in cells[:2]]
    bench.send(cells + again)
    await bench.wait_sent()

    def multicast(source, tclass, tag, count, skip=None):
        result = []
        for index in range(count):
            if index == skip:
                continue
            result.append(bench.cell(source, tclass, (tag << 6) | index, index == 0, index == count - 1,
                                     mcast=True, mc_group=17))
        return result

    whole = multicast(6, 1, 5, 4)
    broken = multicast(6, 2, 9, 5, skip=2)
    unfinished = multicast(8, 1, 3, 3)[:2]
    bench.send(whole + broken + unfinished)
    await bench.wait_sent()
    await bench.wait_cycles(GAP_TIMEOUT + 200)
    model = bench.check()
    assert model.counts["duplicates"] == 2
    await bench.check_counters(model)


@cocotb.test()
async def mc_table_full(dut):
    """Starts that find the multicast table full are discarded whole and counted."""
    bench = Bench(dut, "mc_table_full")
    await bench.start()

    def multicast(source, tclass, tag, first, last, count):
        return [bench.cell(source, tclass, (tag << 6) | index, index == 0, index == count - 1,
                           mcast=True, mc_group=9) for index in range(first, last)]

    # Open one packet in every table entry
    opened = [(index % 16, index // 16, 20 + index) for index in range(MC_ENTRIES)]
    bench.send([cell for source, tclass, tag in opened for cell in multicast(source, tclass, tag, 0, 2, 4)])
    await bench.wait_sent()
    dut._log.info("%d multicast packets open", MC_ENTRIES)

    # Packets of every length that start now find no entry
    refused = [multicast(10 + index, 3, 40 + index, 0, length, length)
               for index, length in enumerate((1, 3, 5))]
    bench.send([cell for packet in refused for cell in packet])
    await bench.wait_sent()

    # The open packets finish, and a packet started afterwards finds an entry again
    bench.send([cell for source, tclass, tag in opened for cell in multicast(source, tclass, tag, 2, 4, 4)])
    bench.send(multicast(12, 6, 60, 0, 3, 3))
    await bench.wait_sent()
    await bench.wait_cycles(200)
    model = bench.check()
    assert model.counts["mc_table_drops"] == 3, f"model counted {model.counts['mc_table_drops']} table drops"
    await bench.check_counters(model, names=("mc_table_drops", "duplicates", "gap_timeouts"))
    delivered = sum(1 for item in bench.released if item["action"] == "deliver")
    dut._log.info("%d multicast cells delivered, 3 packets refused", delivered)
    assert delivered == MC_ENTRIES * 4 + 3


@cocotb.test()
async def random_loss(dut):
    """Six contexts with skew and random cell loss, every packet outcome against the model."""
    bench = Bench(dut, "random_loss", release_ready=0.9)
    await bench.start()
    streams = []
    for index in range(6):
        source, tclass = 10 + index % 6, (index * 5) % CLASSES
        first = bench.rng.randrange(SEQ_MOD)
        await start_context(bench, source, tclass, first)
        lengths = [bench.rng.randint(1, 8) for _ in range(90)]
        cells = bench.packet_cells(source, tclass, first + 1, lengths)
        kept = [cell for cell in cells if bench.rng.random() > 0.02]
        streams.append(skewed(kept, bench.rng, 24))
    merged = []
    while any(streams):
        stream = bench.rng.choice([s for s in streams if s])
        merged.append(stream.pop(0))
    dut._log.info("sending %d cells over 6 contexts with loss", len(merged))
    # Spaced so the store never fills, because a cell held back by hold could then meet its own
    # gap timeout within the few cycles the timer scan may lag the model
    bench.send(merged, spacing=6)
    await bench.wait_sent(limit=20000)
    await bench.wait_cycles(GAP_TIMEOUT + 600)
    model = bench.check()
    assert bench.hold_cycles == 0, "store filled, test premise broken"
    assert model.counts["gap_timeouts"] > 0
    await bench.check_counters(model)


@cocotb.test()
async def hot_context(dut):
    """One context taking a skewed cell every cycle, so back-to-back decisions share a context."""
    bench = Bench(dut, "hot_context", release_ready=0.7)
    await bench.start()
    await start_context(bench, 1, 7, 60000)
    lengths = [bench.rng.randint(1, 5) for _ in range(130)]
    cells = skewed(bench.packet_cells(1, 7, 60001, lengths), bench.rng, 100)
    dut._log.info("sending %d cells to one context back to back", len(cells))
    bench.send(cells)
    await bench.wait_sent()
    await bench.wait_cycles(600)
    model = bench.check()
    assert model.counts["gap_timeouts"] == 0
    await bench.check_counters(model)


@cocotb.test()
async def reset_mid_traffic(dut):
    """A core reset in mid-traffic takes nothing in or out, and the unit starts clean after it."""
    bench = Bench(dut, "reset_mid_traffic")
    await bench.start()
    await start_context(bench, 2, 2, 700)
    bench.send(skewed(bench.packet_cells(2, 2, 701, [3] * 40), bench.rng, 10))
    await bench.wait_cycles(40)

    # Hold reset for a few cycles while descriptors are still offered
    dut.rst_n.value = 0
    for _ in range(6):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.rdesc_ready.value), "descriptor taken in reset"
        assert not int(dut.rel_valid.value), "release offered in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.schedule.clear()
    bench.accepted.clear()
    bench.released.clear()
    bench.event_counts = [0, 0, 0, 0]
    dut._log.info("reset released at cycle %d", bench.cycle)

    # A register read in the first cycle after reset sees cleared counters
    released = await bench.read_register(REG_RELEASED, wait_edge=False)
    assert released == 0, f"RELEASED {released} after reset"

    # The context starts unknown again and resynchronizes on the new traffic
    await bench.wait_cycles(200)
    cells = bench.packet_cells(2, 2, 900, [2] * 30)
    bench.send(skewed(cells, bench.rng, 10))
    await bench.wait_sent()
    await bench.wait_cycles(SKEW_HOLD + 400)
    model = bench.check()
    assert model.counts["resyncs"] == 1
    await bench.check_counters(model)



@cocotb.test()
async def line_rate_skew(dut):
    """Sixteen contexts of long packets, each cell overtaken by up to three later ones, one a cycle."""
    bench = Bench(dut, "line_rate_skew")
    await bench.start()
    contexts = [(source, source % CLASSES) for source in range(16)]
    for source, tclass in contexts:
        await start_context(bench, source, tclass, 4000 + 100 * source)

    # Interleave the contexts cell by cell, as a permutation of sprayed cells arrives
    streams = [skewed(bench.packet_cells(source, tclass, 4001 + 100 * source, [36] * 4),
                      bench.rng, 4) for source, tclass in contexts]
    merged = []
    while any(streams):
        for stream in streams:
            if stream:
                merged.append(stream.pop(0))
    dut._log.info("offering %d cells over %d contexts back to back", len(merged), len(contexts))
    start = bench.cycle
    taken = len(bench.accepted)
    stalls = bench.stall_cycles
    bench.send(merged)
    await bench.wait_sent()
    span = bench.cycle - start
    rate = (len(bench.accepted) - taken) / span
    dut._log.info("took %d cells in %d cycles, %.3f a cycle, %d stalls", len(merged), span, rate,
                  bench.stall_cycles - stalls)
    assert rate >= 0.99, f"arrivals taken at {rate:.3f} a cycle, below 0.99"
    await bench.wait_cycles(400)
    model = bench.check()
    assert model.counts["gap_timeouts"] == 0
    await bench.check_counters(model)


@cocotb.test()
async def sustained_rate_spread(dut):
    """Eight contexts offered one cell a cycle, each cell up to 60 cycles late, taken at 0.98 or more."""
    bench = Bench(dut, "sustained_rate_spread")
    await bench.start()
    contexts = [(source, (source * 3) % CLASSES) for source in range(2, 10)]
    for source, tclass in contexts:
        await start_context(bench, source, tclass, 20000 + 700 * source)

    # Give every cell a slot at one cell a cycle, then move it up to 60 slots later
    streams = [bench.packet_cells(source, tclass, 20001 + 700 * source,
                                  [bench.rng.randint(1, 12) for _ in range(60)])
               for source, tclass in contexts]
    slots = []
    while any(streams):
        stream = bench.rng.choice([s for s in streams if s])
        slots.append(stream.pop(0))
    keyed = sorted(((slot + bench.rng.uniform(0, 60), cell) for slot, cell in enumerate(slots)),
                   key=lambda item: item[0])
    merged = [cell for _, cell in keyed]
    dut._log.info("offering %d cells over %d contexts, spread 60 cycles", len(merged), len(contexts))

    start = bench.cycle
    taken = len(bench.accepted)
    stalls = bench.stall_cycles
    bench.send(merged)
    await bench.wait_sent()
    span = bench.cycle - start
    rate = (len(bench.accepted) - taken) / span
    dut._log.info("took %d cells in %d cycles, %.3f cells a cycle, %d stalls", len(merged), span, rate,
                  bench.stall_cycles - stalls)
    await bench.wait_cycles(600)
    model = bench.check()
    assert model.counts["gap_timeouts"] == 0
    await bench.check_counters(model)
    intake_stalls = await bench.read_register(REG_INTAKE_STALLS)
    assert intake_stalls == bench.stall_cycles, f"INTAKE_STALLS {intake_stalls}, testbench saw {bench.stall_cycles}"
    assert rate >= 0.98, f"arrivals taken at {rate:.3f} cells a cycle, below 0.98"


@cocotb.test()
async def gap_skip_scattered(dut):
    """Three cells held apart below the window edge, the lowest found by a walk before the timeout."""
    await fill_below_scattered(dut, "gap_skip_scattered", (WINDOW, 3001, 2001), 3, True)


@cocotb.test()
async def gap_skip_scattered_far(dut):
    """Three cells held apart, the lowest beyond the reach of the walk before the timeout."""
    await fill_below_scattered(dut, "gap_skip_scattered_far", (WINDOW, 3501, 3001), 3, True)


@cocotb.test()
async def gap_skip_four_places(dut):
    """Four cells held apart, two of them outside the tracked runs, skipped with four gap timeouts."""
    await fill_below_scattered(dut, "gap_skip_four_places", (WINDOW, 3001, 2001, 1001), 3, True)


@cocotb.test()
async def gap_skip_many_places(dut):
    """Twelve cells held at random places over the window, one in each twelfth, in random order."""
    rng = random.Random("gap_skip_many_places")
    width = WINDOW // 12
    offsets = [width * index + rng.randint(2 if index == 0 else 1, width) for index in range(12)]
    rng.shuffle(offsets)
    await fill_below_scattered(dut, "gap_skip_many_places", tuple(offsets), 4, True)


@cocotb.test()
async def gap_timer_oldest_untracked(dut):
    """The oldest cell left after the fill releases S + 20 has been pushed out of the tracked runs."""
    # S + 1,001 arrives in cycle 3 and must be skipped to by cycle 1,703 plus the bound, although
    # the three later cells arrive from cycle 600 on and take both runs
    await fill_below_scattered(dut, "gap_timer_oldest_untracked", (20, 1001, 2001, 3001, WINDOW), 3,
                               False, arrivals=SPREAD_ARRIVALS)


@cocotb.test()
async def gap_timer_oldest_untracked_far(dut):
    """The same with the three later cells close to S + 3,001, so every held cell lies far past S + 20."""
    await fill_below_scattered(dut, "gap_timer_oldest_untracked_far", (20, 3001, 3501, 4001, WINDOW),
                               3, False, arrivals=SPREAD_ARRIVALS)


@cocotb.test()
async def gap_timer_oldest_in_middle(dut):
    """The oldest cell left after the fill releases S + 400 is neither the lowest nor in a run."""
    # S + 2,001 arrives in cycle 3, S + 1,001 below it in 600, and both runs are taken from cycle
    # 900 on. The fill releases S + 400 in cycle 1,214, and the skip is due in cycle 1,703.
    await fill_below_scattered(dut, "gap_timer_oldest_in_middle", (400, 2001, 1001, 3001, WINDOW), 3,
                               False, arrivals=SPREAD_ARRIVALS)


@cocotb.test()
async def gap_skip_far_after_drain(dut):
    """The fill releases the oldest held cell just before the next, 1,448 cells further on, times out."""
    # The fill cell at S + 552 arrives in cycle 1,673, 30 cycles before S + 2,001 times out
    await fill_below_scattered(dut, "gap_skip_far_after_drain", (553, 2001, 3001, WINDOW), 3, False)

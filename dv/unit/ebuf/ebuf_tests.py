"""Egress buffer unit tests."""

import collections

import afa_regs as regs
import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from ebuf_env import (ADMIT_DROPS, CLASS_WEIGHT, ECC_CORRECTED, ECC_DROPS, EBUFS, FREE_BUFFERS,
                      FULL_LEVEL, INJECT_EBUF_DATA, INJECT_EBUF_PTR_A, INJECT_EBUF_PTR_B, MC_PORT,
                      MC_UNMAPPED_DROPS, POISON_DROPS, POLICE_CEILING, POLICE_DROPS, POLICE_START,
                      PORT_THRESHOLD, RESERVE, TX_PACKETS_LO, EbufEnv)
from ebuf_model import (CREDIT_UNITS, POLICE_START_DEFAULT, REL_ABORT, REL_DELIVER, REL_DROP, Cell,
                        FlowCredit, packed_cell, split_cells, unpack_meta)
from ebuf_reset_case import tables_after_core_reset

PORTS = 4
ADAPTERS = 16
ALL_PORTS = (1 << PORTS) - 1

# Egress latency target from the last cell of a packet to its first output beat
LATENCY_LIMIT = 40
MAX_CELLS = 36


def random_bytes(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


def interleave(rng, streams):
    """Merge cell lists at random, keeping each list in order."""
    streams = [list(s) for s in streams if s]
    merged = []
    while streams:
        stream = rng.choice(streams)
        merged.append(stream.pop(0))
        if not stream:
            streams.remove(stream)
    return merged


@cocotb.test()
async def reassembly_over_contexts(dut):
    """Multi-cell packets of several contexts arrive interleaved and leave whole."""
    env = EbufEnv(dut, "reassembly-contexts")
    await env.start()
    streams = []
    for context in range(8):
        source, tclass = 1 + context, context % 4
        cells = []
        for _ in range(6):
            length = env.rng.randint(1, 2300)
            cells += split_cells(random_bytes(env.rng, length), source, tclass,
                                 env.rng.randrange(PORTS))
        streams.append(cells)
    cells = interleave(env.rng, streams)
    dut._log.info("sending %d cells of 48 packets over 8 contexts", len(cells))
    await env.send_all(cells)
    await env.drain()
    env.compare()
    dut._log.info("%d packets matched", len(env.output))
    assert len(env.output) == 48


@cocotb.test()
async def packed_cells_unpacked(dut):
    """Packed cells leave as one packet each, rotated to byte 0."""
    env = EbufEnv(dut, "packed-rotate")
    await env.start()
    cells = []
    for index in range(40):
        count = 2 + index % 2
        sizes = []
        while len(sizes) < count:
            sizes.append(env.rng.randint(1, 256 - sum(sizes) - (count - len(sizes) - 1)) if
                         len(sizes) < count - 1 else env.rng.randint(1, 256 - sum(sizes)))
            sizes[-1] = min(sizes[-1], 192)
        bodies = [random_bytes(env.rng, size) for size in sizes]
        cells.append(packed_cell(bodies, source=3, tclass=index % 3, port=index % PORTS))
        if index % 5 == 0:
            cells += split_cells(random_bytes(env.rng, 600), 3, index % 3, index % PORTS)
    dut._log.info("sending %d cells with packed packets", len(cells))
    await env.send_all(cells)
    await env.drain()
    env.compare()
    dut._log.info("%d packets matched, expected %d", len(env.output), env.model.expected_count())
    assert len(env.output) == env.model.expected_count()


@cocotb.test()
async def bank_yield_near_full(dut):
    """The buffer runs full with reads in progress and no cell or packet is lost."""
    env = EbufEnv(dut, "yield-near-full")
    await env.start()
    await env.reg_write(RESERVE, 0)
    env.ready_probability = 0.7
    yields = 0
    stalls = 0

    async def watch():
        nonlocal yields, stalls
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            ebuf = dut.u_ebuf
            yields += int(ebuf.read_yield.value) and int(ebuf.arrive_done.value)
            if int(ebuf.arrive_valid.value) and not int(ebuf.arrive_done.value):
                if int(dut.rdesc_ready.value) and not int(dut.rdesc_valid.value):
                    stalls += 1
                    # Up to two buffers are freed a cycle, and a freed buffer takes two cycles
                    # to reach the head of its free list
                    assert int(ebuf.free_total.value) <= 4, "arrival stalled with buffers free"

    cocotb.start_soon(watch())

    # Fill all but 32 buffers with cells held in the reorder stand-in
    env.auto_release = False
    hold = EBUFS - 32
    first = []
    for index in range(hold // 7 + 2):
        first += split_cells(random_bytes(env.rng, 256 * 7), 1 + index % 6, index % 2,
                             index % PORTS)
    dut._log.info("holding %d of %d cells", hold, len(first))
    await env.send_all(first[:hold])
    await env.clocks(20)
    free = await env.reg_read(FREE_BUFFERS)
    dut._log.info("free buffers after fill: %d", free)
    assert free == EBUFS - hold

    # Release the held cells while more arrive and the buffer hits full
    env.auto_release = True
    for buffer, cell in env.held:
        env.release(REL_DELIVER, buffer, cell)
    env.held = []
    await env.send_all(first[hold:])
    more = []
    for index in range(60):
        more += split_cells(random_bytes(env.rng, 256 * 6), 8 + index % 4, 2, index % PORTS)
    await env.send_all(more)
    await env.drain(40_000)
    refused = await env.reg_read(ADMIT_DROPS)
    missing = env.compare(allow_missing=refused)
    dut._log.info("yields %d, full stalls %d, refused %d, missing %d", yields, stalls, refused,
                  missing)
    assert missing == refused, "a packet was lost that admission did not refuse"
    assert yields > 0, "no read yielded to a write"
    assert stalls > 0, "the buffer never ran full"


@cocotb.test()
async def output_arbitration(dut):
    """Ports take turns and the classes of one port follow their weights."""
    env = EbufEnv(dut, "arbitration-weights")
    await env.start()
    await env.reg_write(CLASS_WEIGHT, 0x0000_0013)
    env.ready_probability = 0.0
    cells = []
    for index in range(32):
        for port in range(PORTS):
            for tclass in (0, 1):
                body = random_bytes(env.rng, 100)
                cells.append(Cell(source=port, tclass=tclass, port=port, payload=body))
    await env.send_all(cells)
    await env.clocks(100)
    env.ready_probability = 1.0
    await env.drain()
    env.compare()
    order = [(p["port"], p["tclass"]) for p in env.output]
    # Skip the packets picked before the queues filled up
    steady = order[16:16 + 96]
    for start in range(0, len(steady) - 3, 4):
        ports = {port for port, _ in steady[start:start + 4]}
        assert ports == set(range(PORTS)), f"ports not round robin at {start}: {steady[start:start+4]}"
    for port in range(PORTS):
        classes = [c for p, c in steady if p == port]
        share = classes.count(0) / len(classes)
        dut._log.info("port %d class 0 share %.2f over %d packets", port, share, len(classes))
        assert 0.65 <= share <= 0.85, "class weights 3:1 not followed"


@cocotb.test()
async def output_backpressure(dut):
    """Random tready with a mix of long, short and packed packets."""
    env = EbufEnv(dut, "backpressure-mix")
    await env.start()
    env.ready_probability = 0.4
    streams = []
    for context in range(4):
        cells = []
        for index in range(12):
            if index % 3 == 0:
                bodies = [random_bytes(env.rng, env.rng.randint(1, 80)) for _ in range(3)]
                cells.append(packed_cell(bodies, context, context, context))
            else:
                cells += split_cells(random_bytes(env.rng, env.rng.randint(1, 3000)), context,
                                     context, env.rng.randrange(PORTS))
        streams.append(cells)
    await env.send_all(interleave(env.rng, streams))
    await env.drain(60_000)
    env.compare()
    dut._log.info("%d packets matched under backpressure", len(env.output))
    assert len(env.output) == env.model.expected_count()


@cocotb.test()
async def poisoned_packet_dropped(dut):
    """A packet with a poisoned cell is never sent and is counted."""
    env = EbufEnv(dut, "poison-drop")
    await env.start()
    cells = []
    for index in range(10):
        packet = split_cells(random_bytes(env.rng, 900), 2, 1, 1)
        if index in (3, 7):
            packet[1 + index % 2].poison = True
        cells += packet
    single = Cell(source=2, tclass=1, port=1, payload=b"x" * 60, poison=True)
    cells.append(single)
    await env.send_all(cells)
    await env.drain()
    env.compare()
    drops = await env.reg_read(POISON_DROPS)
    dut._log.info("sent %d packets, poison drops %d", len(env.output), drops)
    assert len(env.output) == 8
    assert drops == 3 == env.model.poison_drops


@cocotb.test()
async def ecc_errors(dut):
    """A double-bit data error drops its packet whole, single-bit and pointer errors are repaired."""
    env = EbufEnv(dut, "ecc-inject")
    await env.start()
    packets = [split_cells(random_bytes(env.rng, 800), 4, 0, 2) for _ in range(6)]
    await env.send_all(packets[0])

    # Double-bit error in the second cell of packet 1
    await env.send(packets[1][0])
    await env.inject(INJECT_EBUF_DATA, True)
    await env.send_all(packets[1][1:])

    # Single-bit error in packet 2
    await env.inject(INJECT_EBUF_DATA, False)
    await env.send_all(packets[2])

    # Keep the early staging slots busy so that packets 3 and 4 are walked through their pointers
    env.ready_probability = 0.0
    fillers = [split_cells(random_bytes(env.rng, 600), 9, 1, 3) for _ in range(3)]
    for filler in fillers:
        await env.send_all(filler)
    await env.clocks(20)

    # Double-bit errors in one pointer copy of packets 3 and 4. An arm waits for the next
    # pointer write, so packet 3 is released before packet 4's arm.
    await env.send(packets[3][0])
    await env.inject(INJECT_EBUF_PTR_A, True)
    await env.send_all(packets[3][1:])
    await env.clocks(8)
    await env.send(packets[4][0])
    await env.inject(INJECT_EBUF_PTR_B, True)
    await env.send_all(packets[4][1:])
    await env.clocks(20)
    env.ready_probability = 1.0
    await env.send_all(packets[5])
    await env.drain()

    env.compare(allow_missing=1)
    sent = [p["data"] for p in env.output if p["port"] == 2]
    wanted = [b"".join(c.payload for c in packet) for packet in packets]
    assert wanted[1] not in sent, "packet with an uncorrectable word was sent"
    assert sent == wanted[:1] + wanted[2:], "repaired packets not delivered intact"
    drops = await env.reg_read(ECC_DROPS)
    corrected = await env.reg_read(ECC_CORRECTED)
    dut._log.info("ECC drops %d, corrected %d", drops, corrected)
    assert drops == 1
    assert corrected >= 2


@cocotb.test()
async def abort_admission_multicast(dut):
    """Abort frees an open packet, the reserve refuses new packets, multicast uses MC_PORT."""
    env = EbufEnv(dut, "abort-admit-mcast")
    await env.start()

    # Abort a packet after two of its four cells
    env.auto_release = False
    packet = split_cells(random_bytes(env.rng, 1000), 5, 2, 3)
    await env.send_all(packet[:2])
    await env.clocks(10)
    for buffer, cell in env.held:
        env.release(REL_DELIVER, buffer, cell)
    env.held = []
    env.release(REL_ABORT, 0, packet[0], has_buffer=False)
    env.auto_release = True
    after = split_cells(random_bytes(env.rng, 500), 5, 2, 3)
    await env.send_all(after)
    await env.drain()
    env.compare()
    assert len(env.output) == 1
    dut._log.info("abort freed the open packet")

    # Refuse at the reserve
    await env.reg_write(RESERVE, EBUFS)
    for key in [5 * 8 + 2]:
        env.admit_pending[key] = False
    await env.send_all(split_cells(random_bytes(env.rng, 700), 5, 2, 3))
    await env.drain()
    assert await env.reg_read(ADMIT_DROPS) == 1
    env.admit_pending.clear()
    await env.reg_write(RESERVE, 40)
    assert await env.reg_read(RESERVE) == 40

    # Multicast through the port table
    await env.reg_write(MC_PORT + 9, 0x20 | 1)
    assert await env.reg_read(MC_PORT + 9) == 0x21
    assert await env.reg_read(MC_PORT + 10) == 0
    env.model.mc_port[9] = 1
    before = len(env.output)
    first = split_cells(random_bytes(env.rng, 900), 6, 4, 0, mcast=True, group=9, entry=0)
    second = split_cells(random_bytes(env.rng, 700), 11, 4, 0, mcast=True, group=9, entry=3)
    lost = split_cells(random_bytes(env.rng, 300), 6, 5, 0, mcast=True, group=10, entry=1)
    await env.send_all(interleave(env.rng, [first, second, lost]))
    await env.drain()
    env.compare()
    mcast = env.output[before:]
    assert len(mcast) == 2, "multicast packets of one class were not kept apart"
    assert all(p["mcast"] == 1 and p["group"] == 9 and p["port"] == 1 for p in mcast)
    count = await env.reg_read(TX_PACKETS_LO)
    assert count == len(env.output), "TX_PACKETS disagrees with the packets seen"
    dut._log.info("multicast routed by MC_PORT, TX_PACKETS %d", count)


@cocotb.test()
async def port_full_threshold(dut):
    """port_full is set while a port holds more cells than PORT_THRESHOLD and clears on drain."""
    env = EbufEnv(dut, "port-full")
    await env.start()
    await env.reg_write(PORT_THRESHOLD, 6)
    env.ready_probability = 0.0
    await env.send_all([Cell(source=1, tclass=0, port=2, payload=b"a" * 64) for _ in range(20)])
    await env.clocks(40)
    full = int(dut.port_full.value)
    dut._log.info("port_full 0x%x with output stalled", full)
    assert full == 1 << 2
    env.ready_probability = 1.0
    await env.drain()
    assert int(dut.port_full.value) == 0
    env.compare()


@cocotb.test()
async def port_full_at_full_level(dut):
    """Every port_full bit is set while FREE_BUFFERS is at or below FULL_LEVEL, whatever the
    queues hold, and the bits clear once held cells are released and leave."""
    env = EbufEnv(dut, "full-level")
    await env.start()
    level = await env.reg_read(FULL_LEVEL)
    dut._log.info("FULL_LEVEL resets to %d", level)
    assert level == regs.full_level_default({"ebufs": EBUFS}), f"FULL_LEVEL reset value {level}"

    # Hold every cell, as the reorder does during its skew hold
    await env.reg_write(PORT_THRESHOLD, EBUFS - 1)
    await env.reg_write(FULL_LEVEL, EBUFS - 20)
    env.auto_release = False
    cells = [Cell(source=1 + index % 3, tclass=0, port=index % PORTS, payload=b"h" * 100)
             for index in range(20)]
    await env.send_all(cells[:19])
    await env.clocks(10)
    free = await env.reg_read(FREE_BUFFERS)
    full = int(dut.port_full.value)
    dut._log.info("%d buffers free one above FULL_LEVEL: port_full 0x%x", free, full)
    assert free == EBUFS - 19
    assert full & ALL_PORTS == 0, "port_full set one buffer above FULL_LEVEL"

    # Take the buffer that reaches the level
    await env.send(cells[19])
    await env.clocks(10)
    free = await env.reg_read(FREE_BUFFERS)
    full = int(dut.port_full.value)
    dut._log.info("%d buffers free at FULL_LEVEL: port_full 0x%x", free, full)
    assert free == EBUFS - 20
    assert full & ALL_PORTS == ALL_PORTS, "a port is not full at FULL_LEVEL"

    # Release the held cells and let them leave
    env.auto_release = True
    for buffer, cell in env.held:
        env.release(REL_DELIVER, buffer, cell)
    env.held = []
    await env.drain()
    full = int(dut.port_full.value)
    dut._log.info("drained: port_full 0x%x", full)
    assert full & ALL_PORTS == 0
    env.compare()


@cocotb.test()
async def latency_and_throughput(dut):
    """Release-to-first-beat latency from 64 to 9,216 bytes, of packed cells, and the beat rate."""
    env = EbufEnv(dut, "latency-rate")
    await env.start()
    cases = [(f"{size:,}-byte packet", split_cells(random_bytes(env.rng, size), 1, 0, 0))
             for size in (64, 1500, 4096, 9216)]
    bodies = [random_bytes(env.rng, size) for size in (60, 100, 90)]
    cases.append(("packed cell of three", [packed_cell(bodies, 1, 0, 0)]))
    for name, cells in cases:
        first = len(env.output)
        await env.send_all(cells)
        await env.drain()
        latency = env.output[first]["first"] - env.last_release
        dut._log.info("%s: %d cycles from its last release to its first beat", name, latency)
        assert 0 < latency <= LATENCY_LIMIT, f"{name}: latency {latency} cycles"

    # Back-to-back 9,216-byte packets from one source at one cell a cycle
    first = len(env.output)
    releases = len(env.eop_releases)
    train = []
    for _ in range(6):
        train += split_cells(random_bytes(env.rng, 9216), 5, 2, 1)
    await env.send_all(train)
    await env.drain()
    latencies = [packet["first"] - release
                 for packet, release in zip(env.output[first:], env.eop_releases[releases:])]
    dut._log.info("back-to-back 9,216-byte packets: latencies %s cycles", latencies)
    assert len(latencies) == 6
    assert max(latencies) <= LATENCY_LIMIT, "a back-to-back packet missed the latency target"

    # Hold twelve 36-cell packets, then release them together
    env.auto_release = False
    long_packets = []
    for index in range(12):
        long_packets += split_cells(random_bytes(env.rng, 256 * 36), 2 + index % 3, 1,
                                    index % PORTS)
    first = len(env.output)
    await env.send_all(long_packets[:400])
    await env.clocks(10)
    env.auto_release = True
    for buffer, cell in env.held:
        env.release(REL_DELIVER, buffer, cell)
    env.held = []
    await env.send_all(long_packets[400:])
    await env.drain()
    env.compare()
    burst = env.output[first:]
    cycles = burst[-1]["cycle"] - burst[0]["first"] + 1
    rate = 12 * 36 / cycles
    dut._log.info("12 packets of 36 cells in %d cycles, %.2f beats a cycle", cycles, rate)
    assert rate >= 0.9, "output does not keep up one beat a cycle"


async def measure_queue_rate(env, size, count):
    """Send back-to-back packets of one context to one queue and return cells a cycle out."""
    cells = []
    for _ in range(count):
        cells += split_cells(random_bytes(env.rng, size), 3, 2, 1)
    per_packet = len(cells) // count
    first = len(env.output)
    start = env.cycle
    await env.send_all(cells)
    sent = env.cycle - start
    await env.drain()
    env.compare()
    train = env.output[first:]
    assert len(train) == count, f"{size}-byte packets: {len(train)} of {count} left"
    cycles = train[-1]["cycle"] - train[0]["first"] + 1
    rate = count / cycles
    env.dut._log.info("%d %d-byte packets of %d cells taken in %d cycles, left in %d cycles, "
                      "%.3f packets and %.3f cells a cycle", count, size, per_packet, sent, cycles,
                      rate, rate * per_packet)
    return rate * per_packet


@cocotb.test()
async def one_queue_single_cell_rate(dut):
    """Single-cell packets of one context and one queue leave at one packet a cycle."""
    env = EbufEnv(dut, "one-queue-single-cell")
    await env.start()
    rate = await measure_queue_rate(env, 200, 1200)
    assert rate >= 0.99, f"single-cell packets leave at {rate:.3f} a cycle"


@cocotb.test()
async def one_queue_two_cell_rate(dut):
    """Two-cell packets of one context and one queue leave at one cell a cycle."""
    env = EbufEnv(dut, "one-queue-two-cell")
    await env.start()
    rate = await measure_queue_rate(env, 400, 1000)
    assert rate >= 0.99, f"two-cell packets leave at {rate:.3f} cells a cycle"


@cocotb.test()
async def latency_with_stale_slots(dut):
    """A 9,216-byte packet that opens while three idle open packets hold every early slot."""
    env = EbufEnv(dut, "latency-stale-slots")
    await env.start()
    others = [split_cells(random_bytes(env.rng, 1000), source, 4, 3) for source in (13, 14, 15)]
    for packet in others:
        await env.send(packet[0])
    await env.clocks(20)
    await env.send_all(split_cells(random_bytes(env.rng, 9216), 1, 0, 0))
    for _ in range(400):
        if env.output:
            break
        await env.clocks(1)
    assert len(env.output) == 1, "the 9,216-byte packet did not leave"
    latency = env.output[0]["first"] - env.last_release
    dut._log.info("9,216-byte packet with three idle packets open: %d cycles", latency)
    for packet in others:
        await env.send_all(packet[1:])
    await env.drain()
    env.compare()
    assert len(env.output) == 4
    assert latency <= LATENCY_LIMIT, f"latency {latency} cycles with every early slot taken"


def count_early_staging(dut):
    """Count the packets adopted by an early slot and the commits from early rows."""
    staged = collections.Counter()

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            staged["adopted"] += int(dut.u_ebuf.adopt.value)
            staged["markers"] += int(dut.u_ebuf.marker_taken.value)

    cocotb.start_soon(watch())
    return staged


def packet_bytes(cells):
    return b"".join(cell.payload for cell in cells)


def eop_order(cells):
    """Bytes of each packet in the order its last cell is sent."""
    order = []
    current = {}
    for cell in cells:
        key = cell.context()
        current.setdefault(key, []).append(cell)
        if cell.eop:
            order.append(packet_bytes(current.pop(key)))
    return order


def packet_latencies(env, order, first_release, first_output):
    """Cycles from the last release of each packet that left to its first beat.

    A packet that completes while the one before it is still leaving is counted from the cycle
    after that packet's last beat, because until then it waits for the output and not for its
    own reads.
    """
    released = dict(zip(order, env.eop_releases[first_release:]))
    latencies = []
    previous_end = None
    for packet in env.output[first_output:]:
        start = released[packet["data"]]
        if previous_end is not None:
            start = max(start, previous_end + 1)
        latencies.append(packet["first"] - start)
        previous_end = packet["cycle"]
    return latencies


def paced_cells(env, sources, classes, port, packets_each):
    """9,216-byte packets from several sources, one cell from each in turn.

    Source i starts i/len(sources) of a maximum packet after the first, so the sources complete
    their packets in turn about one maximum packet apart.
    """
    streams = []
    for index, (source, tclass) in enumerate(zip(sources, classes)):
        cells = []
        for _ in range(packets_each):
            cells += split_cells(random_bytes(env.rng, MAX_CELLS * 256), source, tclass, port)
        streams.append(((index * MAX_CELLS) // len(sources), cells))
    merged = []
    turn = 0
    while any(cells for _, cells in streams):
        for start, cells in streams:
            if turn >= start and cells:
                merged.append(cells.pop(0))
        turn += 1
    return merged


async def send_paced(env, cells):
    """Send nine cells in every ten cycles, so the output has some room over the arrivals."""
    for index, cell in enumerate(cells):
        await env.send(cell, gap=int(index % 9 == 8))


@cocotb.test()
@cocotb.parametrize(open_packets=[3, 4, 8, 16])
async def latency_with_active_slots(dut, open_packets):
    """A 9,216-byte packet completes while long packets open toward the same port stay active.

    Each slow packet has its first cell in before the fast one starts, then one slow cell follows
    every eight fast cells. The slow packets then complete one at a time while the rest are still
    open. Every packet must leave within the latency target.
    """
    env = EbufEnv(dut, f"latency-active-{open_packets}")
    await env.start()
    slow = [split_cells(random_bytes(env.rng, 9216), source, 4, 3)
            for source in range(open_packets)]
    fast = split_cells(random_bytes(env.rng, 9216), 1, 0, 3)
    cells = [packet.pop(0) for packet in slow]
    for index, cell in enumerate(fast):
        cells.append(cell)
        if index % 8 == 7:
            cells.append(slow[(index // 8) % open_packets].pop(0))
    for packet in slow:
        cells += packet
    order = eop_order(cells)
    await env.send_all(cells)
    await env.drain()
    env.compare()
    assert len(env.output) == open_packets + 1
    latencies = packet_latencies(env, order, 0, 0)
    dut._log.info("%d long packets open: fast packet %d cycles, slow packets %s cycles",
                  open_packets, latencies[0], latencies[1:])
    assert max(latencies) <= LATENCY_LIMIT, f"latencies {latencies} with {open_packets} open"


@cocotb.test()
@cocotb.parametrize(open_packets=[3, 4, 8, 16])
async def latency_with_paced_sources(dut, open_packets):
    """Sources sending 9,216-byte packets to one port, one cell each in turn, nine in ten cycles.

    The sources complete their packets about one maximum packet apart, so the output is busy
    nearly all the time and every packet completes while the others are open.
    """
    env = EbufEnv(dut, f"latency-paced-{open_packets}")
    await env.start()
    cells = paced_cells(env, range(open_packets), [2] * open_packets, 1, 3)
    order = eop_order(cells)
    await send_paced(env, cells)
    await env.drain()
    env.compare()
    assert len(env.output) == 3 * open_packets
    latencies = packet_latencies(env, order, 0, 0)
    dut._log.info("%d paced sources: latencies %s cycles, at most %d", open_packets, latencies,
                  max(latencies))
    assert max(latencies) <= LATENCY_LIMIT, f"latency {max(latencies)} with {open_packets} open"


@cocotb.test()
async def latency_behind_advanced_slots(dut):
    """A fast 9,216-byte packet that starts while three further advanced packets hold every slot.

    The slow packets have 32 to 34 cells and get a cell often enough not to go stale, so the fast
    packet never passes one of them by four cells and is read after it is complete, two cells a
    cycle.
    """
    env = EbufEnv(dut, "latency-advanced-slots")
    await env.start()
    slow = [split_cells(random_bytes(env.rng, 9216), source, 4, 3) for source in (13, 14, 15)]
    fast = split_cells(random_bytes(env.rng, 9216), 1, 0, 0)
    cells = []
    for _ in range(32):
        for packet in slow:
            cells.append(packet.pop(0))
    for index, cell in enumerate(fast):
        cells.append(cell)
        if index % 6 == 5:
            cells.append(slow[(index // 6) % 3].pop(0))
    order = eop_order(cells)
    await env.send_all(cells)
    for _ in range(400):
        if env.output:
            break
        await env.clocks(1)
    assert len(env.output) == 1, "the fast packet did not leave"
    latency = packet_latencies(env, order, 0, 0)[0]
    dut._log.info("fast packet behind three packets of 32 cells: %d cycles", latency)
    for packet in slow:
        await env.send_all(packet)
    await env.drain()
    env.compare()
    assert len(env.output) == 4
    assert latency <= LATENCY_LIMIT, f"latency {latency} cycles behind advanced slots"


async def check_weights_and_idle(dut, name, load_cells):
    """Queue a two-class backlog on port 1, then run it with long packets arriving behind it.

    The first 32 packets out must follow the weights 3 and 1, and the output must never be idle
    while a packet whose last cell was released more than the latency target ago has not begun to
    leave.
    """
    env = EbufEnv(dut, name)
    await env.start()
    await env.reg_write(CLASS_WEIGHT, 0x0000_0013)
    env.ready_probability = 0.0
    backlog = []
    for _ in range(24):
        for tclass in (0, 1):
            backlog += split_cells(random_bytes(env.rng, 400), 8 - 8 * tclass, tclass, 1)
    load = load_cells(env)
    order = eop_order(backlog + load)
    await env.send_all(backlog)
    await env.clocks(20)

    idle = 0
    waiting_since = {}

    async def watch_idle():
        nonlocal idle
        released = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            while released < len(env.eop_releases):
                waiting_since[order[released]] = env.eop_releases[released]
                released += 1
            for packet in env.output:
                waiting_since.pop(packet["data"], None)
            if env.partial:
                continue
            late = [cycle for cycle in waiting_since.values()
                    if env.cycle - cycle > LATENCY_LIMIT]
            if late and not int(dut.m_axis_tvalid.value):
                idle += 1

    sender = cocotb.start_soon(send_paced(env, load))
    await env.clocks(150)
    env.ready_probability = 1.0
    watcher = cocotb.start_soon(watch_idle())
    await sender
    await env.drain()
    watcher.cancel()
    env.compare()
    assert len(env.output) == 48 + 32
    classes = [packet["tclass"] for packet in env.output[:32]]
    share = classes.count(0) / len(classes)
    dut._log.info("class 0 share %.2f over the first 32 packets, %d idle cycles with a packet "
                  "waiting", share, idle)
    assert 0.65 <= share <= 0.85, "class weights 3:1 not followed with long packets open"
    assert idle == 0, f"output idle for {idle} cycles while a complete packet waited"


@cocotb.test()
async def weights_with_paced_sources(dut):
    """Class weights and no idle output with 16 sources completing 9,216-byte packets in turn.

    Behind the backlog the slots turn over slowly, so a few long packets complete without one and
    are read after completion.
    """

    def load(env):
        return paced_cells(env, range(16), [source % 2 for source in range(16)], 1, 2)

    await check_weights_and_idle(dut, "weights-paced-sources", load)


@cocotb.test()
async def weights_with_open_packets(dut):
    """Class weights and no idle output with 16 sources completing 9,216-byte packets in pairs.

    A class 0 and a class 1 source complete together, so four long packets need a slot between
    the start of one pair and the end of output of the pair before it. The packet without a slot
    is read after completion while the other packet of its pair leaves.
    """

    def load(env):
        first = paced_cells(env, range(8), [0] * 8, 1, 2)
        second = paced_cells(env, range(8, 16), [1] * 8, 1, 2)
        return [cell for pair in zip(first, second) for cell in pair]

    await check_weights_and_idle(dut, "weights-open-packets", load)


@cocotb.test()
async def early_slot_give_up(dut):
    """Packets that an early slot gives up are dropped or read after completion, never lost."""
    env = EbufEnv(dut, "early-give-up")
    await env.start()

    # An early packet aborted after three cells, then its context starts again
    env.auto_release = False
    aborted = split_cells(random_bytes(env.rng, 2000), 5, 1, 2)
    await env.send_all(aborted[:3])
    await env.clocks(10)
    for buffer, cell in env.held:
        env.release(REL_DELIVER, buffer, cell)
    env.held = []
    env.release(REL_ABORT, 0, aborted[0], has_buffer=False)
    env.auto_release = True
    await env.send_all(split_cells(random_bytes(env.rng, 2000), 5, 1, 2))

    # A start of packet inside an open early packet drops both
    lost = split_cells(random_bytes(env.rng, 1500), 6, 1, 2)
    await env.send_all(lost[:3])
    await env.send_all(split_cells(random_bytes(env.rng, 1500), 6, 1, 2))

    # A 37-cell packet is poisoned at the limit, a poisoned early packet is dropped at its end
    over = split_cells(random_bytes(env.rng, 256 * 37), 7, 1, 2)
    await env.send_all(over)
    poisoned = split_cells(random_bytes(env.rng, 3000), 8, 1, 2)
    poisoned[4].poison = True
    await env.send_all(poisoned)

    # Four long packets interleaved, so one of them takes the path after completion
    await env.send_all(interleave(env.rng, [
        split_cells(random_bytes(env.rng, 9216), source, 2, source % PORTS)
        for source in (9, 10, 11, 12)]))
    await env.drain()
    env.compare()
    drops = await env.reg_read(POISON_DROPS)
    dut._log.info("%d packets out, %d expected, poison drops %d", len(env.output),
                  env.model.expected_count(), drops)
    assert len(env.output) == env.model.expected_count() == 5
    assert drops == env.model.poison_drops == 2


@cocotb.test()
async def early_staged_ecc_error(dut):
    """A double-bit error in the last cell of an early-staged 36-cell packet drops it whole."""
    env = EbufEnv(dut, "early-ecc")
    await env.start()
    staged = count_early_staging(dut)
    bad = split_cells(random_bytes(env.rng, 9216), 6, 3, 2)
    good = split_cells(random_bytes(env.rng, 9216), 6, 3, 2)
    await env.send_all(bad[:-1])
    await env.inject(INJECT_EBUF_DATA, True)
    await env.send(bad[-1])
    await env.send_all(good)
    await env.drain()
    sent = [p["data"] for p in env.output]
    dut._log.info("%d packets out, %d adopted early, %d committed from early rows", len(sent),
                  staged["adopted"], staged["markers"])
    assert staged["adopted"] == 2 and staged["markers"] == 2, "the packets were not staged early"
    assert sent == [b"".join(c.payload for c in good)], "wrong packets left the output"
    drops = await env.reg_read(ECC_DROPS)
    dut._log.info("ECC_DROPS %d", drops)
    assert drops == 1


@cocotb.test()
async def displaced_slot_ecc_error(dut):
    """A double-bit error in the last cell of a packet that took a slot from a slower one."""
    env = EbufEnv(dut, "displaced-ecc")
    await env.start()
    staged = count_early_staging(dut)
    slow = [split_cells(random_bytes(env.rng, 9216), source, 4, 3) for source in (13, 14, 15)]
    bad = split_cells(random_bytes(env.rng, 9216), 1, 0, 3)
    good = split_cells(random_bytes(env.rng, 1000), 2, 0, 3)
    cells = [packet.pop(0) for packet in slow]
    for index, cell in enumerate(bad[:-1]):
        cells.append(cell)
        if index % 8 == 7:
            cells.append(slow[(index // 8) % 3].pop(0))
    await env.send_all(cells)
    await env.inject(INJECT_EBUF_DATA, True)
    await env.send(bad[-1])
    await env.clocks(20)
    dut._log.info("%d packets adopted early with three slots, %d committed from early rows",
                  staged["adopted"], staged["markers"])
    assert staged["adopted"] == 4 and staged["markers"] == 1, \
        "the packet did not take a slot from a slow one"
    await env.send_all(good)
    await env.clocks(200)
    for packet in slow:
        await env.send_all(packet)
    await env.drain()
    sent = [p["data"] for p in env.output]
    assert packet_bytes(bad) not in sent, "the packet with the double-bit error left"
    assert sent[0] == packet_bytes(good), "the next packet did not leave first"
    env.model.queues[(3, 0)] = [p for p in env.model.queues[(3, 0)]
                                if p.data != packet_bytes(bad)]
    env.compare()
    drops = await env.reg_read(ECC_DROPS)
    dut._log.info("ECC_DROPS %d, %d packets out", drops, len(env.output))
    assert drops == 1
    assert len(env.output) == 4


@cocotb.test()
async def port_full_at_threshold(dut):
    """port_full stays low with a port's queued cells at PORT_THRESHOLD and rises at one more."""
    env = EbufEnv(dut, "port-full-exact")
    await env.start()
    await env.reg_write(PORT_THRESHOLD, 6)
    env.ready_probability = 0.0

    # Fill the output path with packets of port 1 so the arbiter takes nothing more
    await env.send_all([Cell(source=1, tclass=0, port=1, payload=b"f" * 64) for _ in range(20)])
    await env.clocks(60)
    assert int(dut.port_full.value) == 1 << 1, "port 1 should hold more than 6 queued cells"

    # Queue exactly six cells on port 2, then one more
    await env.send_all(split_cells(random_bytes(env.rng, 700), 2, 1, 2))
    await env.send_all(split_cells(random_bytes(env.rng, 520), 3, 1, 2))
    await env.clocks(40)
    full = int(dut.port_full.value)
    dut._log.info("six cells queued on port 2: port_full 0x%x", full)
    assert not full & (1 << 2), "port_full set with the count equal to the threshold"
    await env.send(Cell(source=2, tclass=1, port=2, payload=b"s" * 30))
    await env.clocks(40)
    full = int(dut.port_full.value)
    dut._log.info("seven cells queued on port 2: port_full 0x%x", full)
    assert full & (1 << 2), "port_full not set one cell above the threshold"

    env.ready_probability = 1.0
    await env.drain()
    assert int(dut.port_full.value) == 0
    env.compare()


@cocotb.test()
async def multicast_unmapped_counted(dut):
    """A multicast packet whose group has no MC_PORT entry is dropped and counted."""
    env = EbufEnv(dut, "mcast-unmapped")
    await env.start()
    await env.reg_write(MC_PORT + 4, 0x20 | 3)
    env.model.mc_port[4] = 3
    mapped = split_cells(random_bytes(env.rng, 800), 7, 2, 0, mcast=True, group=4, entry=0)
    lost = split_cells(random_bytes(env.rng, 1200), 7, 2, 0, mcast=True, group=12, entry=1)
    single = split_cells(random_bytes(env.rng, 90), 8, 2, 0, mcast=True, group=13, entry=2)
    poisoned = split_cells(random_bytes(env.rng, 600), 8, 2, 0, mcast=True, group=12, entry=3)
    poisoned[1].poison = True
    await env.send_all(interleave(env.rng, [mapped, lost, single, poisoned]))
    await env.drain()
    env.compare()
    unmapped = await env.reg_read(MC_UNMAPPED_DROPS)
    poison = await env.reg_read(POISON_DROPS)
    dut._log.info("%d packets out, MC_UNMAPPED_DROPS %d, POISON_DROPS %d", len(env.output),
                  unmapped, poison)
    assert len(env.output) == 1 and env.output[0]["port"] == 3
    assert unmapped == 2, "unmapped multicast packets not counted"
    assert poison == 1, "a poisoned multicast packet counts as poisoned only"


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A core reset during traffic leaves every buffer free and the next packets whole."""
    env = EbufEnv(dut, "reset-mid-traffic")
    await env.start()
    env.ready_probability = 0.5
    cells = []
    for index in range(30):
        cells += split_cells(random_bytes(env.rng, 256 * 5), index % 4, index % 2, index % PORTS)
    sender = cocotb.start_soon(env.send_all(cells))
    await env.clocks(80)
    sender.cancel()
    dut._log.info("reset after %d packets out", len(env.output))
    assert env.output, "reset came before any output"
    await env.reset()

    # The register window answers in the first cycles after reset
    assert await env.reg_read(FREE_BUFFERS) == EBUFS
    await env.clocks(80)
    after = []
    for index in range(10):
        after += split_cells(random_bytes(env.rng, 700), index % 4, 3, index % PORTS)
    await env.send_all(after)
    await env.drain()
    env.compare()
    assert len(env.output) == 10
    dut._log.info("10 packets whole after reset")


@cocotb.test()
async def valid_low_in_reset(dut):
    """m_axis_tvalid falls with rst_n, ahead of the clock edge that resets the core."""
    env = EbufEnv(dut, "valid-in-reset")
    await env.start()

    # Stall the output with a beat offered
    env.ready_probability = 0.0
    await env.send_all(split_cells(random_bytes(env.rng, 900), 1, 2, 3))
    for _ in range(2_000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.m_axis_tvalid.value):
            break
    assert int(dut.m_axis_tvalid.value), "no beat offered within 2,000 cycles"
    dut._log.info("beat offered and stalled at cycle %d", env.cycle)

    # Lower rst_n between edges with tready high
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.m_axis_tready.value = 1
    env.ready_probability = 1.0
    await ReadOnly()
    assert not int(dut.m_axis_tvalid.value), "m_axis_tvalid high with rst_n low"
    await RisingEdge(dut.clk)
    assert not int(dut.m_axis_tvalid.value), "beat offered at a clock edge with rst_n low"
    dut._log.info("m_axis_tvalid low from the fall of rst_n")

    # Check that packets after the reset leave whole
    await env.reset()
    assert await env.reg_read(FREE_BUFFERS) == EBUFS
    cells = []
    for index in range(6):
        cells += split_cells(random_bytes(env.rng, 700), index % 4, 1, index % PORTS)
    await env.send_all(cells)
    await env.drain()
    env.compare()
    assert len(env.output) == 6
    dut._log.info("6 packets whole after reset")


@cocotb.test()
async def first_accesses_after_reset(dut):
    """Releases and MC_PORT accesses in the first cycles after a core reset."""
    await tables_after_core_reset(dut, EbufEnv(dut, "tables-after-reset"))


@cocotb.test()
async def random_release_stress(dut):
    """Contexts released in random turns, with aborts, drops, poison and packing mixed in."""
    env = EbufEnv(dut, "release-stress")
    await env.start()
    env.ready_probability = 0.6
    env.auto_release = False
    streams = []
    for context in range(10):
        source, tclass = context, context % 8
        cells = []
        for _ in range(10):
            roll = env.rng.random()
            port = env.rng.randrange(PORTS)
            if roll < 0.2:
                bodies = [random_bytes(env.rng, env.rng.randint(1, 80))
                          for _ in range(env.rng.choice((2, 3)))]
                cells.append(packed_cell(bodies, source, tclass, port))
            else:
                packet = split_cells(random_bytes(env.rng, env.rng.randint(1, 4000)), source,
                                     tclass, port)
                if roll > 0.93:
                    env.rng.choice(packet).poison = True
                cells += packet
        streams.append(cells)
    cells = interleave(env.rng, streams)
    aborted = 0

    async def release_in_turns():
        nonlocal aborted
        pending = {}
        dropping = set()
        while True:
            await RisingEdge(dut.clk)
            for buffer, cell in env.held:
                pending.setdefault(cell.context(), []).append((buffer, cell))
            env.held = []
            ready = [c for c, q in pending.items() if q]
            if not ready or len(env.releases) > 2:
                continue
            context = env.rng.choice(ready)
            buffer, cell = pending[context].pop(0)
            if context in dropping:
                env.release(REL_DROP, buffer, cell)
                if cell.eop:
                    dropping.discard(context)
            elif not cell.sop and env.rng.random() < 0.04:
                # Lose this cell: the packet is aborted and its remaining cells dropped
                env.release(REL_ABORT, 0, cell, has_buffer=False)
                env.release(REL_DROP, buffer, cell)
                aborted += 1
                if not cell.eop:
                    dropping.add(context)
            else:
                env.release(REL_DELIVER, buffer, cell)

    releaser = cocotb.start_soon(release_in_turns())
    dut._log.info("sending %d cells on 10 contexts", len(cells))
    await env.send_all(cells)
    await env.drain(60_000)
    releaser.cancel()
    env.compare()
    drops = await env.reg_read(POISON_DROPS)
    dut._log.info("%d packets out, %d aborted, %d poison drops", len(env.output), aborted, drops)
    assert len(env.output) == env.model.expected_count()
    assert drops == env.model.poison_drops


# Admission by flow credit

POLICE_CEILING_DEFAULT = (EBUFS - 40) * 4


async def configure_flow(env, credit, flow, source, port, tclass):
    """Report a FLOW write as the flow table does."""
    dut = env.dut
    dut.police_config_flow.value = flow
    dut.police_config_valid.value = 1
    dut.police_config_source.value = source
    dut.police_config_port.value = port
    dut.police_config_class.value = tclass
    dut.police_config.value = 1
    await RisingEdge(dut.clk)
    dut.police_config.value = 0
    credit.configure(flow, source, port, tclass)


async def adopt_flow(env, credit, flow):
    dut = env.dut
    dut.police_adopt_flow.value = flow
    dut.police_adopt.value = 1
    await RisingEdge(dut.clk)
    dut.police_adopt.value = 0
    credit.adopt(flow)
    await env.clocks(4)


async def grant_flow(env, credit, flow, units):
    """Report grants of at most one credit a cycle."""
    dut = env.dut
    while units > 0:
        step = min(units, CREDIT_UNITS)
        dut.police_grant_flow.value = flow
        dut.police_grant_units.value = step
        dut.police_grant.value = 1
        await RisingEdge(dut.clk)
        credit.grant(flow, step)
        units -= step
    dut.police_grant.value = 0
    await env.clocks(4)


async def send_checked(env, credit, cells):
    """Send the cells of one packet after the model has judged its start, and let the check see
    every earlier release before the next packet."""
    kept = [credit.admits(cell) for cell in cells]
    if not kept[0]:
        env.admit_pending[cells[0].context()] = False
    await env.send_all(cells)
    await env.clocks(20)
    env.admit_pending.pop(cells[0].context(), None)
    return kept[0]


async def send_packets(env, credit, count, length, source, tclass, port):
    admitted = 0
    for _ in range(count):
        admitted += await send_checked(env, credit, split_cells(random_bytes(env.rng, length),
                                                                source, tclass, port))
    return admitted


async def finish_checked(env, credit):
    """Drain, match the output with the model and POLICE_DROPS with its refusals."""
    await env.drain()
    env.compare()
    drops = await env.reg_read(POLICE_DROPS)
    admit_drops = await env.reg_read(ADMIT_DROPS)
    env.dut._log.info("POLICE_DROPS %d against %d refusals of the model, ADMIT_DROPS %d", drops,
                      credit.drops, admit_drops)
    assert drops == credit.drops, f"POLICE_DROPS {drops}, expected {credit.drops}"
    assert admit_drops == 0, "a refusal was counted in ADMIT_DROPS"
    return drops


@cocotb.test()
async def police_idle_starts_on_three_flows(dut):
    """S1: a source idle-starts a maximum packet on three VOQs toward one port with nothing but
    8 units of idle credit each, and POLICE_START at 0, so the check allows exactly the start
    rule. Every idle start and the next packet to another port within its credit are admitted.
    A further packet of a flow with no credit left is refused, and a grant lets it in again."""
    env = EbufEnv(dut, "police-idle-starts")
    await env.start()
    credit = FlowCredit()
    start = await env.reg_read(POLICE_START)
    ceiling = await env.reg_read(POLICE_CEILING)
    assert start == POLICE_START_DEFAULT, f"POLICE_START resets to {start}"
    assert ceiling == POLICE_CEILING_DEFAULT, f"POLICE_CEILING resets to {ceiling}"
    await env.reg_write(POLICE_START, 0)
    credit.start = 0
    source = 3
    idle_flows = {20 + tclass: tclass for tclass in range(3)}
    for flow, tclass in idle_flows.items():
        await configure_flow(env, credit, flow, source, 1, tclass)
        await adopt_flow(env, credit, flow)
        await grant_flow(env, credit, flow, 8)
    await configure_flow(env, credit, 30, source, 2, 0)
    await adopt_flow(env, credit, 30)
    await grant_flow(env, credit, 30, 32)

    # Idle-start a 144-unit packet on each of the three flows toward port 1
    for flow, tclass in idle_flows.items():
        assert await send_packets(env, credit, 1, 9216, source, tclass, 1) == 1, \
            f"idle start of flow {flow} refused"
    dut._log.info("three idle starts admitted, balances %s",
                  {flow: credit.balance[flow] for flow in idle_flows})

    # The source's next packet to port 2 is within its credit there
    assert await send_packets(env, credit, 1, 2048, source, 0, 2) == 1, "in-credit packet refused"

    # A flow past its credit is refused until a grant covers its overdraft
    assert await send_packets(env, credit, 2, 1500, source, 0, 1) == 0, "flooding flow admitted"
    await env.reg_write(MC_PORT + 7, 0x20 | 2)
    env.model.mc_port[7] = 2
    await env.send_all(split_cells(random_bytes(env.rng, 800), source, 4, 0, mcast=True, group=7,
                                   entry=2))
    await grant_flow(env, credit, 20, 200)
    again = await send_packets(env, credit, 4, 1500, source, 0, 1)
    dut._log.info("after 200 granted units %d of 4 packets of 24 units admitted", again)
    assert again == 3, f"{again} packets admitted after the grant, the model admits 3"
    drops = await finish_checked(env, credit)
    assert drops == 3
    assert any(packet["mcast"] and packet["source"] == source for packet in env.output), \
        "multicast of the refused source was lost"


@cocotb.test()
async def police_after_destination_reset(dut):
    """S2: after a core reset the flows are unchecked until they adopt, and each adoption starts
    its flow at POLICE_START with no grant. Eleven flows of one source spend 31 units each and
    lose nothing. One of them then keeps sending without a grant and is refused where the model
    refuses it."""
    env = EbufEnv(dut, "police-destination-reset")
    await env.start()
    credit = FlowCredit()
    source = 5
    flows = {40 + index: (index % 4, index // 4) for index in range(11)}
    for flow, (port, tclass) in flows.items():
        await configure_flow(env, credit, flow, source, port, tclass)
        await adopt_flow(env, credit, flow)
    await send_packets(env, credit, 14, 1500, source, 0, 0)
    await env.drain()
    refused_before = await env.reg_read(POLICE_DROPS)
    assert refused_before == credit.drops, "refusals before the reset differ from the model"

    # Reset and program the table again, as after a destination core reset
    await env.reset()
    credit.reset()
    credit.drops = 0
    for flow, (port, tclass) in flows.items():
        await configure_flow(env, credit, flow, source, port, tclass)
    unchecked = await send_packets(env, credit, 20, 1500, source, 0, 0)
    assert unchecked == 20, "a flow was checked before its adoption"

    for flow in flows:
        await adopt_flow(env, credit, flow)
    for flow, (port, tclass) in flows.items():
        assert await send_packets(env, credit, 1, 1984, source, tclass, port) == 1, \
            f"flow {flow} refused within its adopted credit"
    dut._log.info("11 flows spent 31 units each after adoption, balances %s",
                  sorted(set(credit.balance[flow] for flow in flows)))

    admitted = await send_packets(env, credit, 12, 1984, source, 0, 0)
    dut._log.info("flooding flow: %d of 12 packets of 31 units admitted", admitted)
    assert admitted == 9, f"{admitted} packets admitted, the model admits 9"
    assert await finish_checked(env, credit) == 3


@cocotb.test()
async def police_source_reset_in_deficit(dut):
    """S3: a flow overdraws with idle starts and then floods until it is refused. Its source's
    reset brings a status of a new session, whose adoption starts the flow afresh, so its next
    packets are admitted and no deficit remains."""
    env = EbufEnv(dut, "police-source-reset")
    await env.start()
    credit = FlowCredit()
    source, flow = 7, 60
    await configure_flow(env, credit, flow, source, 3, 1)
    await adopt_flow(env, credit, flow)
    await grant_flow(env, credit, flow, 16)
    admitted = await send_packets(env, credit, 5, 9216, source, 1, 3)
    dut._log.info("%d of 5 maximum packets admitted on 16 granted units, balance %d", admitted,
                  credit.balance[flow])
    assert admitted == 3, f"{admitted} admitted, the model admits 3"
    assert credit.balance[flow] < 0

    await adopt_flow(env, credit, flow)
    after = await send_packets(env, credit, 3, 9216, source, 1, 3)
    dut._log.info("after the new session's adoption %d of 3 maximum packets admitted", after)
    assert after == 2, f"{after} admitted after the adoption, the model admits 2"
    assert await finish_checked(env, credit) == 3


@cocotb.test()
async def police_unused_grants_capped(dut):
    """S4: grants that a flow never uses raise its balance only up to POLICE_CEILING, so the
    flow can send at most that much beyond its credit later. A flow beside it that sends what it
    is granted loses nothing."""
    env = EbufEnv(dut, "police-ceiling")
    await env.start()
    credit = FlowCredit()
    await env.reg_write(POLICE_CEILING, 400)
    assert await env.reg_read(POLICE_CEILING) == 400, "POLICE_CEILING not written"
    credit.ceiling = 400
    rogue, honest = 70, 71
    await configure_flow(env, credit, rogue, 9, 0, 2)
    await configure_flow(env, credit, honest, 10, 0, 2)
    await adopt_flow(env, credit, rogue)
    await adopt_flow(env, credit, honest)
    await grant_flow(env, credit, rogue, 100 * CREDIT_UNITS)
    dut._log.info("3,200 units granted and unused, the model's balance is %d",
                  credit.balance[rogue])

    honest_admitted = 0
    rogue_admitted = 0
    for _ in range(24):
        await grant_flow(env, credit, honest, 24)
        honest_admitted += await send_packets(env, credit, 1, 1500, 10, 2, 0)
        rogue_admitted += await send_packets(env, credit, 1, 1500, 9, 2, 0)
    dut._log.info("rogue %d of 24 packets of 24 units admitted, honest %d of 24", rogue_admitted,
                  honest_admitted)
    assert honest_admitted == 24, "the flow within its credit lost a packet"
    assert rogue_admitted == 17, f"{rogue_admitted} rogue packets admitted, the model admits 17"
    assert await finish_checked(env, credit) == 7


@cocotb.test()
async def police_open_packet_cut(dut):
    """S5: a packet that runs past 36 cells is freed at its 37th, so it never holds more
    buffers, and counted in POISON_DROPS. The flow is charged for 36 cells only, and a flow
    that keeps sending such packets without credit is refused."""
    env = EbufEnv(dut, "police-open-packet")
    await env.start()
    credit = FlowCredit()
    source, flow = 11, 80
    await configure_flow(env, credit, flow, source, 2, 5)
    await adopt_flow(env, credit, flow)
    await grant_flow(env, credit, flow, 200)

    # Send 38 cells of a 40-cell packet and look at the buffers before its end arrives
    cells = split_cells(random_bytes(env.rng, 40 * 256), source, 5, 2)
    kept = [credit.admits(cell) for cell in cells]
    await env.send_all(cells[:38])
    await env.clocks(200)
    free = await env.reg_read(FREE_BUFFERS)
    dut._log.info("FREE_BUFFERS %d after 38 cells of an open packet", free)
    assert free == EBUFS, f"the open packet still holds {EBUFS - free} buffers"
    await env.send_all(cells[38:])
    await env.clocks(20)
    assert kept[0] and credit.balance[flow] == POLICE_START_DEFAULT + 200 - 144

    # A packet within its credit follows, then packets of 40 cells without grants
    assert await send_packets(env, credit, 1, 2000, source, 5, 2) == 1, "in-credit packet refused"
    admitted = await send_packets(env, credit, 5, 40 * 256, source, 5, 2)
    dut._log.info("%d of 5 overlong packets admitted, balance %d", admitted,
                  credit.balance[flow])
    assert admitted == 3, f"{admitted} admitted, the model admits 3"
    poison = await env.reg_read(POISON_DROPS)
    assert poison == 4, f"POISON_DROPS {poison}, expected the 4 admitted overlong packets"
    assert env.model.poison_drops == 4
    assert await finish_checked(env, credit) == 2


async def configure_back_to_back(env, credit, entries):
    """Report FLOW writes in consecutive cycles, each a tuple of flow, source, port and class."""
    dut = env.dut
    for flow, source, port, tclass in entries:
        dut.police_config_flow.value = flow
        dut.police_config_valid.value = 1
        dut.police_config_source.value = source
        dut.police_config_port.value = port
        dut.police_config_class.value = tclass
        dut.police_config.value = 1
        await RisingEdge(dut.clk)
        credit.configure(flow, source, port, tclass)
    dut.police_config.value = 0


async def count_writes_beside_releases(dut, counts):
    """Count FLOW writes that meet a waiting release, and releases taken in the cycle after a
    FLOW write, whose key map read meets that write."""
    config_before = False
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        config = bool(int(dut.police_config.value))
        waiting = bool(int(dut.rel_valid.value))
        taken = waiting and bool(int(dut.rel_ready.value))
        if config and waiting:
            counts["held"] += 1
        if config_before and taken:
            counts["after_write"] += 1
        config_before = config


async def refusal_round(env, credit, flows, source, port):
    """Grant each flow 8 units and send it two packets of 24 units, so the model admits the
    first and refuses the second of every flow it checks."""
    for flow in flows:
        await adopt_flow(env, credit, flow)
        await grant_flow(env, credit, flow, 8)
    admitted = 0
    for flow, tclass in flows.items():
        admitted += await send_packets(env, credit, 2, 1500, source, tclass, port)
    return admitted


@cocotb.test()
async def police_neighbour_flow_writes(dut):
    """FLOW writes to the four keys of one key map word, back to back and beside the releases of
    the same word, keep every neighbour. A lost entry leaves its flow unchecked, so its packets
    past its credit would pass where the model refuses them."""
    env = EbufEnv(dut, "police-neighbour-writes")
    await env.start()
    credit = FlowCredit()
    await env.reg_write(POLICE_START, 0)
    credit.start = 0
    source, port = 6, 1
    flows = {90 + tclass: tclass for tclass in range(4)}

    # Write the four keys of one word in four consecutive cycles
    await configure_back_to_back(env, credit,
                                 [(flow, source, port, tclass) for flow, tclass in flows.items()])
    await env.clocks(4)
    admitted = await refusal_round(env, credit, flows, source, port)
    dut._log.info("after four back-to-back writes %d of 8 packets admitted", admitted)
    assert admitted == 4, f"{admitted} packets admitted, the model admits 4"

    # Rewrite classes 0 and 1 in pairs while classes 2 and 3 of the same word are released
    counts = {"held": 0, "after_write": 0}
    counter = cocotb.start_soon(count_writes_beside_releases(dut, counts))
    rewritten = {flow: tclass for flow, tclass in flows.items() if tclass < 2}
    streaming = {flow: tclass for flow, tclass in flows.items() if tclass >= 2}
    for flow in streaming:
        await grant_flow(env, credit, flow, 56)
    stop = []

    async def rewrite_storm():
        writes = 0
        while not stop:
            await configure_back_to_back(env, credit, [(flow, source, port, tclass)
                                                       for flow, tclass in rewritten.items()])
            writes += 2
            await env.clocks(env.rng.randrange(1, 4))
        return writes

    storm = cocotb.start_soon(rewrite_storm())
    streamed = 0
    for _ in range(4):
        for flow, tclass in streaming.items():
            streamed += await send_packets(env, credit, 1, 1500, source, tclass, port)
    stop.append(True)
    writes = await storm
    counter.cancel()
    dut._log.info("%d FLOW writes beside the releases, %d of 8 streamed packets admitted, "
                  "%d writes held a release, %d releases read the word after a write", writes,
                  streamed, counts["held"], counts["after_write"])
    assert streamed == 4, f"{streamed} streamed packets admitted, the model admits 4"
    assert counts["held"] > 0, "no FLOW write met a waiting release"
    assert counts["after_write"] > 0, "no release read the key map in the cycle of its write"

    # The rewritten flows are checked again after their adoption, the streamed ones still are
    await env.clocks(4)
    admitted = await refusal_round(env, credit, rewritten, source, port)
    dut._log.info("rewritten flows: %d of 4 packets admitted", admitted)
    assert admitted == 2, f"{admitted} packets admitted, the model admits 2"
    later = await send_packets(env, credit, 2, 1500, source, 3, port)
    assert later == 0, f"{later} packets of a streamed flow past its credit admitted"
    assert await finish_checked(env, credit) == 12


def bypass_packets(env, flows, lengths, count):
    """Cut count packets for each (source, tclass, port) in flows, lengths drawn from lengths,
    and merge their cells at random with each context in order."""
    streams = []
    for source, tclass, port in flows:
        cells = []
        for _ in range(count):
            cells += split_cells(random_bytes(env.rng, env.rng.choice(lengths)), source, tclass,
                                 port)
        streams.append(cells)
    return interleave(env.rng, streams)


async def store_held(env, cells):
    """Store the cells without releasing them and return each cell's buffer."""
    env.held = []
    await env.send_all(cells)
    while len(env.held) < len(cells):
        await RisingEdge(env.dut.clk)
    return {id(cell): buffer for buffer, cell in env.held}


async def release_with_gaps(env, order, buffers, gaps):
    """Release the cells in order, each after a gap drawn from gaps once the one before is
    taken. Without gaps the cells are queued at once, so the driver offers one every cycle."""
    if gaps == (0,):
        for cell in order:
            env.release(REL_DELIVER, buffers[id(cell)], cell)
    else:
        for cell in order:
            while env.releases:
                await RisingEdge(env.dut.clk)
            for _ in range(env.rng.choice(gaps)):
                await RisingEdge(env.dut.clk)
            env.release(REL_DELIVER, buffers[id(cell)], cell)
    while env.releases:
        await RisingEdge(env.dut.clk)


async def stall_release_stage(env, stop):
    """Read the multicast port table over and over, which takes the release stage's table port
    and holds its ready low for a cycle each time."""
    reads = 0
    while not stop:
        await env.reg_read(MC_PORT + env.rng.randrange(8))
        reads += 1
    return reads


async def watch_admission(dut, taken, passed):
    """Record every release taken on rel and every release the check passes to the release
    stage, with its cycle."""
    admitted = dut.u_ebuf.admitted
    cycle = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        if int(dut.rel_valid.value) and int(dut.rel_ready.value):
            taken.append((cycle, int(dut.rel_buffer.value), unpack_meta(int(dut.rel_meta.value))))
        if int(admitted.valid.value):
            ready = int(admitted.ready.value)
            passed.append((cycle, int(admitted.buffer.value), int(admitted.op.value), ready))


def check_admission(name, taken, offered):
    """Match the releases passed on with those taken, in order, and check that each release
    taken after every earlier one has left, a checked start included, passes at once. The starts
    of these tests find their flows looked up when their cells were stored."""
    stalls = sum(1 for entry in offered if not entry[3])
    passed = [entry for entry in offered if entry[3]]
    assert [entry[1] for entry in passed] == [entry[1] for entry in taken], \
        f"{name}: releases reached the release stage out of order or not at all"
    direct = 0
    for index, ((cycle, _, _), (left, _, _, _)) in enumerate(zip(taken, passed)):
        if index == 0 or passed[index - 1][0] < cycle:
            assert left == cycle, f"{name}: release {index} waited {left - cycle} cycles " \
                "with nothing ahead of it"
        direct += left == cycle
    aborts = sum(1 for entry in passed if entry[2] == REL_ABORT)
    return direct, stalls, aborts


@cocotb.test()
async def police_bypass_keeps_order(dut):
    """A multicast packet, then starts and continuation cells of checked flows and an unchecked
    flow, are released back to back, with gaps, and beside release stage stalls. Every release,
    a start included, reaches the release stage in the cycle it is taken.
    Refusals, POLICE_DROPS and every packet on every queue match the model in order."""
    env = EbufEnv(dut, "police-bypass-order")
    await env.start()
    credit = FlowCredit(ceiling=POLICE_CEILING_DEFAULT)
    await env.reg_write(POLICE_START, 0)
    credit.start = 0
    await env.reg_write(MC_PORT + 5, 0x20 | 3)
    env.model.mc_port[5] = 3
    checked_flows = {100 + index: (12 + index, index % 3, index % PORTS) for index in range(4)}
    unchecked = (11, 4, 2)
    for flow, (source, tclass, port) in checked_flows.items():
        await configure_flow(env, credit, flow, source, port, tclass)
        await adopt_flow(env, credit, flow)

    # Judge each release in the order the check takes it
    def apply_in_order(op, context, cell):
        admit = credit.admits(cell) if op == REL_DELIVER else True
        key = ("mc", context & 7) if cell.mcast else context
        env.model.release(op, key, cell, admit=admit)

    env.apply = apply_in_order
    env.auto_release = False
    lengths = (64, 200, 256, 700, 1500)
    phases = (("back to back", (0,), False), ("with gaps", (0, 0, 1, 2, 3), False),
              ("beside stalls", (0,), True), ("with gaps beside stalls", (0, 1, 2), True))
    for name, gaps, stalls in phases:
        for flow in checked_flows:
            await grant_flow(env, credit, flow, 16)
        mcast = split_cells(random_bytes(env.rng, 600), 10, 1, 0, mcast=True, group=5, entry=1)
        order = mcast + bypass_packets(env, list(checked_flows.values()) + [unchecked], lengths, 4)
        buffers = await store_held(env, order)
        drops_before = credit.drops
        taken, offered = [], []
        watcher = cocotb.start_soon(watch_admission(dut, taken, offered))
        stop = []
        stalling = cocotb.start_soon(stall_release_stage(env, stop)) if stalls else None
        await release_with_gaps(env, order, buffers, gaps)
        stop.append(True)
        reads = await stalling if stalling else 0
        await env.clocks(8)
        watcher.cancel()

        # Check the path of every release and the refusals of the phase
        direct, stalled, aborts = check_admission(name, taken, offered)
        refused = credit.drops - drops_before
        starts = sum(1 for cell in order if cell.sop)
        dut._log.info("%s: %d cells of %d packets, %d passed in the cycle taken, %d refused "
                      "(model %d), %d cycles the release stage held a release, %d table reads",
                      name, len(order), starts, direct, aborts, refused, stalled, reads)
        assert len(taken) == len(order), f"{name}: {len(taken)} of {len(order)} cells taken"
        assert aborts == refused, f"{name}: {aborts} aborts, the model refuses {refused}"
        assert direct >= len(mcast), f"{name}: the leading multicast cells waited for the check"
        if stalls:
            assert stalled > 0, f"{name}: the release stage never held a release"
        await env.drain()

    assert credit.drops > 0, "the model refused nothing, so no refusal was tested"
    drops = await finish_checked(env, credit)
    dut._log.info("%d packets out, %d refusals", len(env.output), drops)
    assert len(env.output) == env.model.expected_count()

"""Two-adapter mesh tests"""

import cocotb

import afa_regs as regs
from mesh_env import CLASSES, PORTS, MeshEnv, voq_base

SIZES = (1, 64, 192, 256, 257, 1500, 4096, 9216)
PACK_MAX_BYTES = 192
PACK_CELL_BYTES = 256
PACK_COUNT = 3
INGRESS_TARGET = 48
EGRESS_TARGET = 40


async def setup(dut, name, max_cycles, fresh=False):
    env = MeshEnv(dut, name, max_cycles)
    await env.start()
    await env.bring_up(fresh)
    return env


def random_pause(env, busy_percent):
    """Pause generator for m_axis backpressure."""
    rng = env.rng
    while True:
        yield rng.randrange(100) < busy_percent


@cocotb.test()
async def single_packets(dut):
    env = await setup(dut, "single_packets", 60000)
    cases = [(size, source, index % PORTS, (index + source) % CLASSES)
             for index, size in enumerate(SIZES) for source in (0, 1)]
    for size, source, port, tclass in cases:
        packet = env.packet(source, 1 - source, port, tclass, size)
        env.send(packet)
        await env.drain(4000)
        if env.outstanding() or env.errors:
            env.log.error("%s failed, stopping the sweep", packet)
            break
        env.log.info("%s delivered, %d cycles from first to last beat out", packet,
                     packet.delivered_cycle - packet.first_cycle)
    await env.finish(2000)


@cocotb.test()
async def loopback(dut):
    env = await setup(dut, "loopback", 40000)
    for index, size in enumerate((1, 100, 256, 700, 3000)):
        for source in (0, 1):
            env.send(env.packet(source, source, index % PORTS, (3 * index) % CLASSES, size))
    await env.finish(10000)
    for side in (0, 1):
        assert sum(env.link_cells[side]) == 0, \
            f"adapter {side} put {sum(env.link_cells[side])} loopback cells on fabric links"
    env.log.info("loopback traffic stayed off the fabric links")


@cocotb.test()
async def packing(dut):
    env = await setup(dut, "packing", 40000)
    env.tracing = True
    sizes = [40, 100, 60, 192, 64, 1, 17, 150, 90, 30, 200, 50, 50, 50, 50]
    for size in sizes:
        env.send(env.packet(0, 1, 2, 5, size))
    await env.finish(6000)

    # Group the run as the packing rules do, back to back at one beat a cycle
    cells = []
    for size in sizes:
        held = cells[-1] if cells else None
        if (size <= PACK_MAX_BYTES and held is not None and held["open"]
                and len(held["sizes"]) < PACK_COUNT
                and sum(held["sizes"]) + size <= PACK_CELL_BYTES):
            held["sizes"].append(size)
        else:
            cells.append({"sizes": [size], "open": size <= PACK_MAX_BYTES})
        if len(cells[-1]["sizes"]) == PACK_COUNT or sum(cells[-1]["sizes"]) == PACK_CELL_BYTES:
            cells[-1]["open"] = False
    want = [cell["sizes"] for cell in cells]
    seen = []
    for _, side, _, cell in sorted(env.cell_starts, key=lambda start: start[3].seq):
        if side != 0 or cell.dest != 1 or cell.tclass != 5:
            continue
        if cell.offset2:
            third = cell.offset3 or cell.length
            split = [cell.offset2, third - cell.offset2]
            if cell.offset3:
                split.append(cell.length - cell.offset3)
            seen.append(split)
        else:
            seen.append([cell.length])
    env.log.info("cells expected %s", want)
    env.log.info("cells seen     %s", seen)
    assert seen == want, "packed cells differ from the packing rules"


@cocotb.test()
async def random_traffic(dut):
    env = await setup(dut, "random_traffic", 150000)
    for adapter in env.adapters:
        adapter.sink.set_pause_generator(random_pause(env, 30))
    rng = env.rng
    count = 300
    for index in range(count):
        source = rng.randrange(2)
        dest = source if rng.randrange(8) == 0 else 1 - source
        kind = rng.randrange(10)
        if kind < 4:
            size = rng.randint(1, PACK_MAX_BYTES)
        elif kind < 9:
            size = rng.randint(193, 2048)
        else:
            size = rng.randint(2049, 9216)
        env.send(env.packet(source, dest, rng.randrange(PORTS), rng.randrange(CLASSES), size))
        if index % 50 == 49:
            env.log.info("cycle %d: %d packets offered", env.cycle, index + 1)
            await env.cycles(rng.randint(0, 400))
    await env.finish(80000)


async def measure_latency(env, size, port, tclass):
    """Ingress and egress latency of one A to B packet into an idle VOQ that holds credit."""
    voq = voq_base(1, port) + tclass
    a, b = env.adapters
    env.send(env.packet(0, 1, port, tclass, 64))
    await env.drain(4000)
    await env.cycles(600)
    credit = await a.read(regs.credit_address(voq))
    dequeued = await a.read(regs.dequeued_address(voq))
    balance = (credit - dequeued) & 0xFFFFFF
    env.log.info("VOQ %d holds C - Q = %d units before the measured packet", voq, balance)
    assert 0 < balance < 1 << 23, f"VOQ {voq} holds no credit, C {credit} Q {dequeued}"

    env.first_beats[0].clear()
    env.cell_starts.clear()
    env.cell_ends.clear()
    env.tracing = True
    packet = env.packet(0, 1, port, tclass, size)
    env.send(packet)
    await env.drain(4000)
    env.tracing = False
    assert not env.outstanding(), f"{packet} not delivered"

    first_beat = env.first_beats[0][0]
    cells = [(cycle, link, cell) for cycle, side, link, cell in env.cell_starts
             if side == 0 and cell.dest == 1 and cell.tclass == tclass and cycle >= first_beat]
    ingress = cells[0][0] - first_beat

    # Take the cell whose last word leaves last, the packet is complete only then
    ends = []
    for start, link, _ in cells:
        ends.append(min(cycle for cycle, side, end_link in env.cell_ends
                        if side == 0 and end_link == link and cycle > start))
    egress = packet.first_cycle - max(ends)
    env.log.info("%d B: ingress %d cycles (target %d), egress %d cycles (target %d), "
                 "%d cells", size, ingress, INGRESS_TARGET, egress, EGRESS_TARGET, len(cells))
    return ingress, egress


@cocotb.test()
async def latency(dut):
    # Start from reset, because traffic of earlier tests may have used up the idle credit budget
    env = await setup(dut, "latency", 40000, fresh=True)
    results = []
    for size, port, tclass in ((64, 1, 2), (1024, 2, 4), (1500, 3, 6)):
        results.append((size,) + await measure_latency(env, size, port, tclass))
    await env.finish(2000)
    for size, ingress, egress in results:
        assert ingress <= INGRESS_TARGET, f"{size} B: ingress latency {ingress} cycles"
        assert egress <= EGRESS_TARGET, f"{size} B: egress latency {egress} cycles"


async def offer(env, count, phase):
    """Offer paced traffic between the two adapters, both ways."""
    rng = env.rng
    for _ in range(count):
        source = rng.randrange(2)
        env.send(env.packet(source, 1 - source, rng.randrange(PORTS), rng.randrange(CLASSES),
                            rng.randint(64, 3000)))
        await env.cycles(rng.randint(5, 40))
    env.log.info("cycle %d: %s traffic offered", env.cycle, phase)


async def link_fault(env, cut_link, cut, restore):
    """Offer traffic both ways across a fault on one link and check delivery resumes."""
    env.loss_allowed = True

    await offer(env, 40, "before the fault")
    before = env.sent
    cut()
    env.drive_links()
    await offer(env, 40, "during the fault")
    cut_cells = list(env.link_cells[0]), list(env.link_cells[1])

    restore()
    env.drive_links()
    env.log.info("cycle %d: link %d restored", env.cycle, cut_link)
    await env.wait_running()
    restored = env.sent
    await offer(env, 60, "after the link came back")
    await env.drain(40000)

    for side in (0, 1):
        used = env.link_cells[side][cut_link] - cut_cells[side][cut_link]
        env.log.info("adapter %d sent %d cells on link %d after it came back", side, used,
                     cut_link)
        assert used > 0, f"adapter {side} never used link {cut_link} again"
    lost = env.lost
    env.log.info("%d packets lost around the fault: %s", len(lost), [p.ident for p in lost])
    late = [p for p in lost if p.ident > restored or p.ident <= before - 20]
    assert not late, f"packets lost away from the fault: {late}"
    await env.finish(2000)
    return lost


@cocotb.test()
async def link_cut(dut):
    env = await setup(dut, "link_cut", 120000)
    link = 3

    def cut():
        env.pcs_ok = [mask & ~(1 << link) for mask in env.pcs_ok]
        env.log.info("cycle %d: link %d cut in both directions", env.cycle, link)

    def restore():
        env.pcs_ok = [mask | 1 << link for mask in env.pcs_ok]

    lost = await link_fault(env, link, cut, restore)
    assert len(lost) <= 24, f"{len(lost)} packets lost for one link cut"


@cocotb.test()
async def link_words_lost(dut):
    env = await setup(dut, "link_words_lost", 120000)
    link = 5

    # Stop the words from A to B only, so that A learns of the fault from its reach row alone
    def cut():
        env.rx_valid[1] &= ~(1 << link)
        env.log.info("cycle %d: words on link %d from A to B lost", env.cycle, link)

    def restore():
        env.rx_valid[1] |= 1 << link

    await link_fault(env, link, cut, restore)


@cocotb.test()
async def slow_egress(dut):
    env = await setup(dut, "slow_egress", 60000)
    b = env.adapters[1]
    b.sink.set_pause_generator(random_pause(env, 80))
    rng = env.rng

    dropped_before = await env.adapters[0].read(regs.PKT_IN_DROP_RESERVE)

    # Offer about 370 cells to one port of B, which drains at a fifth of a beat a cycle. That is
    # well past PORT_THRESHOLD (128) at the egress but inside the ingress buffer above RESERVE.
    for index in range(80):
        env.send(env.packet(0, 1, 0, rng.randrange(CLASSES), rng.randint(800, 1500)))
        if index % 40 == 39:
            env.log.info("cycle %d: %d packets offered toward a slow port", env.cycle, index + 1)
    for _ in range(4):
        if not env.outstanding():
            break
        await env.cycles(1000)
        free = await b.read(regs.EBUF_FREE_BUFFERS)
        env.log.info("cycle %d: %d packets outstanding, %d egress buffers free at B", env.cycle,
                     env.outstanding(), free)
    dropped = await env.adapters[0].read(regs.PKT_IN_DROP_RESERVE) - dropped_before
    assert dropped == 0, f"{dropped} packets dropped at the ingress reserve, offer fewer"
    await env.finish(20000)


@cocotb.test()
async def multicast(dut):
    env = await setup(dut, "multicast", 30000)
    for index, size in enumerate((60, 256, 700, 2500, 9216, 130)):
        source = index % 2
        env.send(env.multicast(source, 1 - source, index, (5 * index) % CLASSES, size))
    await env.finish(8000)


@cocotb.test()
async def ingress_overload(dut):
    env = await setup(dut, "ingress_overload", 60000)
    a, b = env.adapters
    b.sink.set_pause_generator(random_pause(env, 80))
    env.loss_allowed = True
    rng = env.rng

    before = {address: await a.read(address)
              for address in (regs.PKT_IN_DROP_RESERVE, regs.PKT_IN_DROP_DEPTH)}

    # Offer about 1,200 cells, more than the 512 ingress buffers, so that admission drops some
    for index in range(120):
        env.send(env.packet(0, 1, 0, rng.randrange(CLASSES), rng.randint(1000, 4000)))
    env.log.info("cycle %d: 120 packets offered toward a slow port", env.cycle)
    await env.drain(30000)
    dropped = 0
    for name, address in (("DROP_RESERVE", regs.PKT_IN_DROP_RESERVE),
                          ("DROP_DEPTH", regs.PKT_IN_DROP_DEPTH)):
        count = await a.read(address) - before[address]
        env.log.info("%s %d", name, count)
        dropped += count
    lost = env.lost
    env.log.info("%d packets not delivered, %d dropped at admission", len(lost), dropped)
    assert dropped > 0, "the offer never reached the ingress reserve"
    assert len(lost) == dropped, f"{len(lost)} packets missing but {dropped} dropped at admission"
    await env.finish(2000)


@cocotb.test()
async def peer_reset(dut):
    env = await setup(dut, "peer_reset", 80000)
    env.loss_allowed = True
    b = env.adapters[1]
    await offer(env, 30, "before the reset of B")
    before = env.sent

    # Reset the core of B alone, then program it again as software would
    b.rst_n.value = 0
    await env.cycles(20)
    b.rst_n.value = 1
    env.log.info("cycle %d: core of B reset", env.cycle)
    await env.cycles(20)
    await b.write_tables()
    await b.write(regs.CSR_CONTROL, regs.CONTROL_ENABLE | regs.CONTROL_MESH)
    await env.wait_running()
    resumed = env.sent
    env.log.info("cycle %d: B running again", env.cycle)

    await offer(env, 60, "after the reset of B")
    await env.drain(30000)
    lost = env.lost
    env.log.info("%d packets lost around the reset: %s", len(lost), [p.ident for p in lost])
    late = [p for p in lost if p.ident > resumed or p.ident <= before - 20]
    assert not late, f"packets lost away from the reset: {late}"
    await env.finish(2000)

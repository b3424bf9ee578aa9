"""Reachability table, peer generation and mesh beacon tests."""

import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

LINKS = 8
ADAPTERS = 16
REACH_TIMEOUT = 600
REFRESH = 200


def reach_payload(bitmap, sender=0, from_adapter=False):
    """afa_reach_payload_t in the low bits of the 512-bit payload."""
    return bitmap | (sender << 256) | (int(from_adapter) << 264)


def link_masks(dut):
    value = int(dut.link_mask.value)
    return [(value >> (24 * d)) & 0xFFFFFF for d in range(256)]


class ReachBench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random("reach")

    async def start(self, mesh=False, adapter=3, active=0xFF, up=0xFF):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.mesh_mode.value = int(mesh)
        dut.adapter_id.value = adapter
        dut.active_links.value = active
        dut.refresh_cycles.value = REFRESH
        dut.reach_timeout_cycles.value = REACH_TIMEOUT
        dut.rx_valid.value = 0
        dut.rx_payload.value = 0
        dut.rx_link.value = 0
        dut.tx_ready.value = 1
        dut.links_up.value = up
        dut.seen_valid.value = 0
        dut.seen_source.value = 0
        dut.seen_epoch.value = 0
        dut.reg_req.value = 0
        dut.reg_addr.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def send_row(self, link, bitmap, sender=0, from_adapter=False):
        dut = self.dut
        dut.rx_valid.value = 1
        dut.rx_link.value = link
        dut.rx_payload.value = reach_payload(bitmap, sender, from_adapter)
        await RisingEdge(dut.clk)
        dut.rx_valid.value = 0

    async def seen(self, source, epoch):
        dut = self.dut
        dut.seen_valid.value = 1
        dut.seen_source.value = source
        dut.seen_epoch.value = epoch
        await RisingEdge(dut.clk)
        dut.seen_valid.value = 0

    async def read_register(self, address):
        dut = self.dut
        dut.reg_req.value = 1
        dut.reg_addr.value = address
        for _ in range(10):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.reg_ack.value):
                value = int(dut.reg_rdata.value)
                await RisingEdge(dut.clk)
                dut.reg_req.value = 0
                return value
        raise AssertionError("register read not acknowledged")


def expected_masks(rows):
    return [sum(1 << link for link, row in rows.items() if (row >> d) & 1) for d in range(256)]


@cocotb.test()
async def row_replace_and_timeout(dut):
    """Rows are replaced whole, cleared when not refreshed, and reachable needs an up, active link."""
    bench = ReachBench(dut)
    await bench.start(active=0x7F, up=0xFB)
    rows = {}
    for link in range(LINKS):
        rows[link] = bench.rng.getrandbits(ADAPTERS)
        await bench.send_row(link, rows[link])
    await bench.cycles(2)
    await ReadOnly()
    assert link_masks(dut) == expected_masks(rows), "link masks after learning"
    usable = 0x7F & 0xFB
    reach = int(dut.reachable.value)
    for d in range(ADAPTERS):
        want = any((rows[link] >> d) & 1 for link in range(LINKS) if (usable >> link) & 1)
        assert bool((reach >> d) & 1) == want, f"destination {d} reachable {bool((reach >> d) & 1)}"
    dut._log.info("learned %d rows, reachable 0x%04x", LINKS, reach & 0xFFFF)

    # Replace one row and read it back through the register window
    await RisingEdge(dut.clk)
    rows[4] = 0b1010_0000_0000_0101
    await bench.send_row(4, rows[4])
    await ReadOnly()
    assert link_masks(dut) == expected_masks(rows), "row 4 not replaced whole"
    await RisingEdge(dut.clk)
    word = await bench.read_register(0x1000 + 8 * 4)
    assert word == rows[4], f"REACH_ROW link 4 word 0 reads 0x{word:08x}"

    # Keep refreshing link 1 only, every other row times out
    for _ in range(REACH_TIMEOUT // 100 + 2):
        await bench.send_row(1, rows[1])
        await bench.cycles(100)
    await ReadOnly()
    masks = link_masks(dut)
    assert masks == expected_masks({1: rows[1]}), "rows not refreshed must be cleared"
    dut._log.info("only link 1 kept its row after the timeout")


@cocotb.test()
async def generation_bump(dut):
    """A changed epoch bumps the peer generation once, the first cell after reset only records it."""
    bench = ReachBench(dut)
    await bench.start()
    await bench.seen(5, 1)
    await bench.seen(5, 1)
    await bench.seen(9, 0)
    await bench.cycles(2)
    await ReadOnly()
    generation = int(dut.peer_generation.value)
    assert (generation >> 15) & 7 == 0, "first epoch seen must not bump the generation"
    await RisingEdge(dut.clk)
    await bench.seen(5, 0)
    await bench.seen(5, 0)
    await bench.seen(5, 1)
    await bench.seen(9, 0)
    await bench.cycles(2)
    await ReadOnly()
    generation = int(dut.peer_generation.value)
    assert (generation >> 15) & 7 == 2, f"peer 5 generation {(generation >> 15) & 7}, want 2"
    assert (generation >> 27) & 7 == 0, "peer 9 generation moved"
    await RisingEdge(dut.clk)
    resets = await bench.read_register(0x000)
    assert resets == 2, f"PEER_RESETS {resets}"
    dut._log.info("peer 5 generation 2, PEER_RESETS %d", resets)


@cocotb.test()
async def mesh_beacons(dut):
    """In mesh mode each up, active link gets one beacon naming this adapter per refresh period."""
    bench = ReachBench(dut)
    await bench.start(mesh=True, adapter=6, active=0xF7, up=0x7F)
    sent = []
    for cycle in range(3 * REFRESH + 10):
        await RisingEdge(dut.clk)
        dut.tx_ready.value = int(bench.rng.random() < 0.7)
        await ReadOnly()
        if int(dut.tx_valid.value) and int(dut.tx_ready.value):
            sent.append((cycle, int(dut.tx_link.value), int(dut.tx_payload.value),
                         int(dut.tx_header.value)))
    usable = [link for link in range(LINKS) if (0xF7 & 0x7F) >> link & 1]
    by_link = {}
    for cycle, link, _, _ in sent:
        by_link.setdefault(link, []).append(cycle)
    dut._log.info("%d beacons, per link %s", len(sent), {k: len(v) for k, v in by_link.items()})
    assert sorted(by_link) == usable, f"beacons on links {sorted(by_link)}, want {usable}"
    for link, cycles in by_link.items():
        assert len(cycles) >= 2, f"link {link} got {len(cycles)} beacons"
        gaps = [b - a for a, b in zip(cycles, cycles[1:])]
        assert all(abs(gap - REFRESH) <= 12 for gap in gaps), f"link {link} beacon spacing {gaps}"
    payload = reach_payload(1 << 6, 6, True)
    for _, link, data, header in sent:
        assert data == payload, f"beacon payload on link {link}"
        crc = zlib.crc32(payload.to_bytes(64, "little"))
        assert (header >> 16) & 0xFFFFFFFF == crc, f"beacon CRC 0x{(header >> 16) & 0xFFFFFFFF:08x}, want 0x{crc:08x}"
        assert header >> 125 == 5, "beacon cell type"
        assert (header >> 117) & 0xFF == 6, "beacon source"
        assert (header >> 82) & 3 == 3, "beacon sop and eop"


@cocotb.test()
async def reset_clears(dut):
    """A core reset clears the rows, the reachable bits and the peer state, and stops beacons."""
    bench = ReachBench(dut)
    await bench.start(mesh=True)
    await bench.send_row(2, 0x00F0)
    await bench.seen(7, 1)
    await bench.seen(7, 0)
    await bench.cycles(3)
    await ReadOnly()
    assert int(dut.link_mask.value) != 0 and int(dut.peer_generation.value) != 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.tx_valid.value), "beacon offered in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.link_mask.value) == 0, "rows survived reset"
    assert int(dut.reachable.value) == 0, "reachable bits survived reset"
    assert int(dut.peer_generation.value) == 0, "generations survived reset"
    await RisingEdge(dut.clk)
    resets = await bench.read_register(0x000)
    assert resets == 0, f"PEER_RESETS {resets} after reset"
    dut._log.info("reset cleared the table and the peer state")


@cocotb.test()
async def row_timeout_exact(dut):
    """A row lasts the cycle it is written plus REACH_TIMEOUT cycles without a cell, then clears."""
    bench = ReachBench(dut)
    await bench.start()
    await bench.send_row(2, 0x0120)

    # Watch the row from its first cycle until it clears
    present = 0
    for _ in range(REACH_TIMEOUT + 8):
        await ReadOnly()
        if not link_masks(dut)[5] & (1 << 2):
            break
        present += 1
        await RisingEdge(dut.clk)
    dut._log.info("row of link 2 held for %d cycles with REACH_TIMEOUT %d", present, REACH_TIMEOUT)
    assert present == REACH_TIMEOUT + 1, f"row held {present} cycles, want {REACH_TIMEOUT + 1}"

    # Refresh exactly at the last cycle of the row, the cell wins over the timeout
    await RisingEdge(dut.clk)
    await bench.send_row(3, 0x0040)
    await bench.cycles(REACH_TIMEOUT)
    await bench.send_row(3, 0x0040)
    await ReadOnly()
    assert link_masks(dut)[6] == 1 << 3, "row lost although refreshed in its last cycle"
    dut._log.info("refresh in the last cycle kept the row of link 3")

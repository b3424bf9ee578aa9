"""Drivers and monitors around the egress buffer testbench wrapper."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from ebuf_model import REL_DELIVER, EgressModel, pack_meta, unpack_meta

# WIN_EBUF word offsets
FREE_BUFFERS = 0x000
RESERVE = 0x001
PORT_THRESHOLD = 0x002
CLASS_WEIGHT = 0x003
FULL_LEVEL = 0x004
TX_PACKETS_LO = 0x010
TX_PACKETS_HI = 0x011
POISON_DROPS = 0x012
ECC_DROPS = 0x013
ADMIT_DROPS = 0x014
ECC_CORRECTED = 0x015
MC_UNMAPPED_DROPS = 0x016
POLICE_START = 0x005
POLICE_CEILING = 0x006
POLICE_DROPS = 0x017
MC_PORT = 0x1000

INJECT_EBUF_DATA = 4
INJECT_EBUF_PTR_A = 5
INJECT_EBUF_PTR_B = 6

EBUFS = 2048
WATCHDOG_CYCLES = 200_000


def cell_meta(cell):
    return pack_meta({
        "mcast": int(cell.mcast), "source": cell.source,
        "mc_group": cell.group if cell.mcast else 0, "port": cell.port, "tclass": cell.tclass,
        "seq": cell.seq, "sop": int(cell.sop), "eop": int(cell.eop), "poison": int(cell.poison),
        "length": cell.length, "offset2": cell.offset2, "offset3": cell.offset3,
    })


class EbufEnv:
    """Holds the clock, the link side, a stand-in reorder unit and the output monitor."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = EgressModel()
        self.cycle = 0
        self.stored_cells = deque()
        self.releases = deque()
        self.output = []
        self.ready_probability = 1.0
        self.auto_release = True
        self.held = []
        self.admit_pending = {}
        self.last_release = 0
        self.eop_releases = []
        self.ebufs = EBUFS

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("rx_valid", "rel_valid", "reg_req", "inject_arm", "m_axis_tready",
                     "police_grant", "police_adopt", "police_config"):
            getattr(dut, name).value = 0
        dut.rdesc_ready.value = 1
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.count_cycles())
        cocotb.start_soon(self.take_descriptors())
        cocotb.start_soon(self.drive_releases())
        cocotb.start_soon(self.drive_ready())
        cocotb.start_soon(self.collect_output())
        await self.wait_rel_ready()
        self.ebufs = await self.reg_read(FREE_BUFFERS)
        dut._log.info("%d egress buffers free after reset", self.ebufs)

    async def wait_rel_ready(self, limit=20_000):
        """Wait for rel.ready to rise after reset."""
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rel_ready.value):
                break
        await RisingEdge(dut.clk)
        assert int(dut.rel_ready.value), "rel.ready never rose after reset"

    async def reset(self, cycles=5):
        """Pulse the core reset and forget everything in flight."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.rx_valid.value = 0
        dut.rel_valid.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert not int(dut.rx_ready.value), "rx_data ready during reset"
            assert not int(dut.rel_ready.value), "rel ready during reset"
            assert not int(dut.m_axis_tvalid.value), "m_axis valid during reset"
            assert not int(dut.rdesc_valid.value), "rdesc valid during reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.stored_cells.clear()
        self.releases.clear()
        self.held = []
        self.model = EgressModel()
        self.output = []
        self.partial = b""

    async def count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog: test hung"

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # Link side
    async def send(self, cell, gap=0):
        dut = self.dut
        dut.rx_valid.value = 1
        dut.rx_header.value = cell.header()
        dut.rx_payload.value = cell.payload_int()
        while True:
            await ReadOnly()
            accepted = int(dut.rx_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.rx_valid.value = 0
        self.stored_cells.append(cell)
        for _ in range(gap):
            await RisingEdge(dut.clk)

    async def send_all(self, cells):
        for cell in cells:
            await self.send(cell)

    # Stand-in reorder unit: takes every stored cell and releases it in arrival order
    async def take_descriptors(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rdesc_valid.value) and int(dut.rdesc_ready.value):
                buffer = int(dut.rdesc_buffer.value)
                meta = unpack_meta(int(dut.rdesc_meta.value))
                cell = self.stored_cells.popleft()
                for name in ("source", "tclass", "sop", "eop", "poison", "length"):
                    assert meta[name] == int(getattr(cell, name)), f"descriptor {name} wrong"
                if self.auto_release:
                    self.release(REL_DELIVER, buffer, cell)
                else:
                    self.held.append((buffer, cell))

    def release(self, op, buffer, cell, context=None, has_buffer=True):
        if context is None:
            context = cell.entry if cell.mcast else cell.context()
        self.releases.append((op, buffer, cell, context, has_buffer))

    async def drive_releases(self):
        dut = self.dut
        while True:
            if not self.releases:
                dut.rel_valid.value = 0
                await RisingEdge(dut.clk)
                continue
            op, buffer, cell, context, has_buffer = self.releases[0]
            dut.rel_valid.value = 1
            dut.rel_op.value = op
            dut.rel_has_buffer.value = int(has_buffer)
            dut.rel_buffer.value = buffer
            dut.rel_context.value = context
            dut.rel_meta.value = cell_meta(cell) if cell else 0
            await ReadOnly()
            accepted = int(dut.rel_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                self.releases.popleft()
                self.apply(op, context, cell)
                if cell is not None and cell.eop:
                    self.last_release = self.cycle
                    self.eop_releases.append(self.cycle)

    def apply(self, op, context, cell):
        # The admission outcome of a start of packet is checked by counts, not predicted
        mcast_context = cell is not None and cell.mcast
        key = ("mc", context & 7) if mcast_context else context
        self.model.release(op, key, cell, admit=self.admit_pending.get(key, True))

    # Output side
    async def drive_ready(self):
        dut = self.dut
        while True:
            dut.m_axis_tready.value = int(self.rng.random() < self.ready_probability)
            await RisingEdge(dut.clk)

    async def collect_output(self):
        dut = self.dut
        self.partial = b""
        first_cycle = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not (int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value)):
                continue
            keep = int(dut.m_axis_tkeep.value)
            count = bin(keep).count("1")
            assert keep == (1 << count) - 1, "tkeep is not contiguous from byte 0"
            data = int(dut.m_axis_tdata.value).to_bytes(256, "little")
            last = int(dut.m_axis_tlast.value)
            if not last:
                assert count == 256, "a beat before the last is not full"
            if not self.partial:
                first_cycle = self.cycle
            self.partial += data[:count]
            if last:
                user = int(dut.m_axis_tuser.value)
                self.output.append({
                    "data": self.partial, "error": user >> 31, "group": (user >> 18) & 0x1FFF,
                    "mcast": (user >> 17) & 1, "tclass": (user >> 14) & 7,
                    "source": (user >> 6) & 0xFF, "port": (user >> 1) & 0x1F,
                    "cycle": self.cycle, "first": first_cycle,
                })
                self.partial = b""

    # Register window
    async def reg_write(self, addr, value):
        dut = self.dut
        dut.reg_req.value = 1
        dut.reg_write.value = 1
        dut.reg_addr.value = addr
        dut.reg_wdata.value = value
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.reg_ack.value):
                break
        value = int(dut.reg_rdata.value)
        await RisingEdge(dut.clk)
        dut.reg_req.value = 0
        return value

    async def reg_read(self, addr):
        dut = self.dut
        dut.reg_req.value = 1
        dut.reg_write.value = 0
        dut.reg_addr.value = addr
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.reg_ack.value):
                break
        value = int(dut.reg_rdata.value)
        await RisingEdge(dut.clk)
        dut.reg_req.value = 0
        return value

    async def inject(self, target, double):
        dut = self.dut
        dut.inject_target.value = target
        dut.inject_double.value = int(double)
        dut.inject_arm.value = 1
        await RisingEdge(dut.clk)
        dut.inject_arm.value = 0

    # Checks
    async def drain(self, limit=20_000):
        """Wait until every buffer is free again and the output has gone quiet."""
        quiet = 0
        for _ in range(limit // 64):
            await self.clocks(64)
            free = await self.reg_read(FREE_BUFFERS)
            busy = self.releases or int(self.dut.m_axis_tvalid.value)
            if free == self.ebufs and not busy:
                quiet += 1
                if quiet >= 2:
                    return
            else:
                quiet = 0
        raise AssertionError(f"buffers not returned: FREE_BUFFERS={free}")

    def compare(self, allow_missing=0):
        """Match the output against the model queue by queue, in order."""
        seen = {}
        for packet in self.output:
            assert packet["error"] == 0, "packet left with the error bit"
            seen.setdefault((packet["port"], packet["tclass"]), []).append(packet)
        missing = 0
        for key, expected in self.model.queues.items():
            actual = seen.pop(key, [])
            index = 0
            for want in expected:
                if index < len(actual) and actual[index]["data"] == want.data:
                    got = actual[index]
                    assert got["source"] == want.source, f"queue {key}: wrong source"
                    assert got["mcast"] == int(want.mcast), f"queue {key}: wrong mcast"
                    assert got["group"] == want.group, f"queue {key}: wrong group"
                    index += 1
                else:
                    missing += 1
            assert index == len(actual), f"queue {key}: unexpected or reordered packet"
        assert not seen, f"packets on unexpected queues: {list(seen)}"
        assert missing <= allow_missing, f"{missing} packets missing"
        return missing

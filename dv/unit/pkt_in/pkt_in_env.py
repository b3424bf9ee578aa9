"""Drivers and monitors around the packet ingress testbench wrapper."""

import bisect
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from pkt_in_model import Beat, IngressConfig, IngressModel

# WIN_PKT_IN word offsets
CLASS_MAP = 0x000
RX_PACKETS_LO = 0x010
RX_PACKETS_HI = 0x011
DROP_UNMAPPED = 0x012
DROP_DEPTH = 0x013
DROP_RESERVE = 0x014
TRUNCATED = 0x015
ABORTED = 0x016
DROP_AGED = 0x017
RX_BYTES_LO = 0x018
RX_BYTES_HI = 0x019
DROP_CLASS = 0x01A
SYSPORT = 0x1000

ADM_LATENCY = 2
# A cell accepted on enq in cycle t is counted in free_low and free_spare from cycle t + 3
ADM_COUNT_LAG = 3
# free_spare while a level set by the test is high, far above any count of cells on their way
SPARE_ABOVE_LEVEL = 1000
WATCHDOG_CYCLES = 400_000


def tuser_value(beat):
    return ((int(beat.abort and beat.last) << 31) | (beat.mc_group << 18)
            | (int(beat.mcast) << 17) | (beat.tclass << 14) | (beat.adapter << 6)
            | (beat.port << 1))


def packet_beats(payload, **sideband):
    """Split a packet into 256-byte beats, abort only on the last beat."""
    beats = []
    for start in range(0, len(payload), 256):
        chunk = payload[start:start + 256]
        beats.append(Beat(data=chunk, last=start + 256 >= len(payload), **sideband))
    return beats


class SeenCell:
    def __init__(self, dut):
        self.data = dut.enq_data.value.to_unsigned()
        self.mcast = bool(dut.enq_mcast.value)
        self.voq = dut.enq_voq.value.to_unsigned()
        self.dest = dut.enq_dest.value.to_unsigned()
        self.mc_group = dut.enq_mc_group.value.to_unsigned()
        self.port = dut.enq_port.value.to_unsigned()
        self.tclass = dut.enq_tclass.value.to_unsigned()
        self.sop = bool(dut.enq_sop.value)
        self.eop = bool(dut.enq_eop.value)
        self.poison = bool(dut.enq_poison.value)
        self.length = dut.enq_length.value.to_unsigned()
        self.offset2 = dut.enq_offset2.value.to_unsigned()
        self.offset3 = dut.enq_offset3.value.to_unsigned()
        self.crc32 = dut.enq_crc32.value.to_unsigned()
        self.pkt_units = dut.enq_pkt_units.value.to_unsigned()

    def describe(self):
        return (f"len={self.length} voq={self.voq} dest={self.dest} port={self.port} "
                f"class={self.tclass} mcast={int(self.mcast)} group={self.mc_group} "
                f"sop={int(self.sop)} eop={int(self.eop)} poison={int(self.poison)} "
                f"off2={self.offset2} off3={self.offset3} units={self.pkt_units} "
                f"crc={self.crc32:08x}")


class IngressEnv:
    """Clock, reset, beat driver, admission responder, register host and cell monitor."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.config = IngressConfig()
        self.full_voqs = set()
        self.free_low_level = False
        self.free_low_log = []            # (cycle, level) changes
        self.pool_log = []                # (cycle, free buffers, RESERVE) from which a pool counts
        self.enq_cycles = []              # cycles of the cells taken on enq
        self.reserve_log = []             # (cycle, buffers above RESERVE, cells before) by the rule
        self.hold_log = []                # (cycle, pack hold) changes
        self.class_log = []               # (cycle, class count) changes
        self.aged_log = []                # (cycle, aged-out adapters) from the test's timing
        self.cycle = 0
        self.slots = deque()              # Beat or None per cycle
        self.accepted = []                # (cycle, Beat)
        self.seen = []
        self.pending_answers = deque([None] * ADM_LATENCY)
        self.errors = []

    async def start(self, pack_hold=2):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.running.value = 0
        self.set_pack_hold(pack_hold)
        self.set_class_count(8)
        dut.aged_adapters.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tkeep.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tuser.value = 0
        dut.answer_valid.value = 0
        dut.answer_over_limit.value = 0
        dut.free_low.value = 0
        dut.free_spare.value = SPARE_ABOVE_LEVEL
        dut.enq_ready.value = 1
        dut.reg_req.value = 0
        dut.reg_write.value = 0
        dut.reg_addr.value = 0
        dut.reg_wdata.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await self.wait_cycles(2)

    async def core_reset(self, cycles):
        """Reset the core in mid-traffic. The source abandons its packet and starts afresh."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        self.slots.clear()
        self.current = None
        await self.wait_cycles(cycles)
        self.accepted.clear()
        self.seen.clear()
        self.enq_cycles.clear()
        self.pool_log.clear()
        self.config = IngressConfig()
        dut.rst_n.value = 1

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def set_running(self, running):
        self.dut.running.value = int(running)

    def set_free_low(self, level):
        """Drive free_low as a level, with free_spare far above it while low is clear."""
        self.free_low_level = level
        self.dut.free_low.value = int(level)
        self.dut.free_spare.value = 0 if level else SPARE_ABOVE_LEVEL
        self.free_low_log.append((self.cycle, level))
        self.pool_log.append((self.cycle, None, None))

    def set_pool(self, free, reserve):
        """Stand in for the buffer from this cycle on: free buffers less every cell taken on enq,
        counted ADM_COUNT_LAG cycles after the enqueue, against RESERVE. Set it with the unit
        idle, so that no cell is on its way."""
        self.pool_log.append((self.cycle, free, reserve))

    def pool_at(self, cycle):
        pool = None
        for entry in self.pool_log:
            if entry[0] <= cycle:
                pool = entry
        return pool if pool is not None and pool[1] is not None else None

    def drive_pool(self):
        pool = self.pool_at(self.cycle)
        if pool is None:
            return
        start, free, reserve = pool
        counted = (bisect.bisect_right(self.enq_cycles, self.cycle - ADM_COUNT_LAG)
                   - bisect.bisect_left(self.enq_cycles, start))
        left = free - max(0, counted)
        self.dut.free_low.value = int(left < reserve)
        self.dut.free_spare.value = max(0, left - reserve)

    def reserve_short(self, cycle, cells):
        """The rule: refuse when the free buffers, less every cell of the earlier packets, are
        below RESERVE. cells holds the cells started before the first beat in cycle."""
        pool = self.pool_at(cycle)
        if pool is None:
            return self.free_low_at(cycle)
        start, free, reserve = pool
        taken = 0
        for cell in reversed(cells):
            if cell.cycle < start:
                break
            taken += 1
        self.reserve_log.append((cycle, free - taken - reserve, len(cells)))
        return free - taken < reserve

    def set_class_count(self, count):
        self.dut.class_count.value = count
        self.class_log.append((self.cycle, count))

    def mark_aged(self, adapters):
        """Age out the given adapters from this cycle on, as the scheduler reports them."""
        self.dut.aged_adapters.value = sum(1 << adapter for adapter in adapters)
        self.aged_log.append((self.cycle, frozenset(adapters)))

    def set_pack_hold(self, hold):
        self.dut.pack_hold_cycles.value = hold
        self.hold_log.append((self.cycle, hold))

    @staticmethod
    def level_at(log, cycle, default):
        level = default
        for change_cycle, value in log:
            if change_cycle <= cycle:
                level = value
        return level

    def free_low_at(self, cycle):
        return self.level_at(self.free_low_log, cycle, False)

    def pack_hold_at(self, cycle):
        return self.level_at(self.hold_log, cycle, 0)

    def send(self, beats, gap=0):
        for beat in beats:
            self.slots.append(beat)
        for _ in range(gap):
            self.slots.append(None)

    def idle(self, cycles):
        for _ in range(cycles):
            self.slots.append(None)

    async def drain(self, extra=40):
        while self.slots:
            await RisingEdge(self.dut.clk)
        await self.wait_cycles(extra)

    # Cycle loop: drive inputs at the edge, sample in the read-only phase
    async def run(self):
        dut = self.dut
        self.current = None
        while True:
            await RisingEdge(dut.clk)
            answer = self.pending_answers.popleft()
            if answer is None:
                dut.answer_valid.value = 0
                dut.answer_over_limit.value = 0
            else:
                dut.answer_valid.value = 1
                dut.answer_over_limit.value = int(answer)

            self.drive_pool()
            if self.current is None and self.slots:
                self.current = self.slots.popleft()
            current = self.current
            if current is None:
                dut.s_axis_tvalid.value = 0
            else:
                dut.s_axis_tvalid.value = 1
                dut.s_axis_tdata.value = int.from_bytes(current.data, "little")
                dut.s_axis_tkeep.value = (1 << len(current.data)) - 1
                dut.s_axis_tlast.value = int(current.last)
                dut.s_axis_tuser.value = tuser_value(current)

            await ReadOnly()
            if dut.query_valid.value:
                key = (bool(dut.query_mcast.value), dut.query_voq.value.to_unsigned())
                self.pending_answers.append(key in self.full_voqs)
            else:
                self.pending_answers.append(None)
            if dut.enq_valid.value:
                self.seen.append(SeenCell(dut))
                self.seen[-1].cycle = self.cycle
                if dut.enq_ready.value:
                    self.enq_cycles.append(self.cycle)
            if current is not None and dut.s_axis_tready.value:
                self.accepted.append((self.cycle, current))
                self.current = None
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise RuntimeError("watchdog: test ran past its cycle limit")

    # Register host
    async def reg_access(self, write, addr, data=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.reg_req.value = 1
        dut.reg_write.value = int(write)
        dut.reg_addr.value = addr
        dut.reg_wdata.value = data
        for _ in range(1000):
            await ReadOnly()
            if dut.reg_ack.value:
                value = dut.reg_rdata.value.to_unsigned()
                await RisingEdge(dut.clk)
                dut.reg_req.value = 0
                return value
            await RisingEdge(dut.clk)
        raise RuntimeError(f"register access to 0x{addr:04x} not acknowledged")

    async def reg_write(self, addr, data):
        await self.reg_access(True, addr, data)

    async def reg_read(self, addr):
        return await self.reg_access(False, addr)

    async def map_sysport(self, index, base, valid=True):
        await self.reg_write(SYSPORT + index, (int(valid) << 11) | base)
        self.config.sysport_table[index] = (valid, base)

    async def set_class_map(self, class_map):
        value = 0
        for tclass, offset in enumerate(class_map):
            value |= offset << (3 * tclass)
        await self.reg_write(CLASS_MAP, value)
        self.config.class_map = list(class_map)

    # Checking
    def expected(self):
        self.reserve_log.clear()
        model = IngressModel(self.config, lambda mcast, voq: (mcast, voq) in self.full_voqs,
                             self.reserve_short, self.pack_hold_at,
                             aged=lambda cycle: self.level_at(self.aged_log, cycle, frozenset()),
                             class_count=lambda cycle: self.level_at(self.class_log, cycle, 8))
        for cycle, beat in self.accepted:
            model.beat(cycle, beat)
        return model.finish(), model.counters

    def compare_cells(self, log):
        expected, counters = self.expected()
        failures = list(self.errors)
        if len(expected) != len(self.seen):
            failures.append(f"expected {len(expected)} cells, saw {len(self.seen)}")
        for index, (want, got) in enumerate(zip(expected, self.seen)):
            fields = ["mcast", "voq", "dest", "mc_group", "port", "tclass", "sop", "eop",
                      "poison", "length", "offset2", "offset3", "pkt_units", "crc32", "data"]
            bad = [name for name in fields if getattr(want, name) != getattr(got, name)]
            if bad:
                failures.append(f"cell {index}: fields {bad} differ\n  expected {want.describe()}"
                                f"\n  seen     {got.describe()}")
            if len(failures) > 8:
                break
        log.info("compared %d cells against the model, %d packed with two packets and %d "
                 "with three", len(expected), sum(1 for c in expected if c.offset2 and not c.offset3),
                 sum(1 for c in expected if c.offset3))
        if failures and os.environ.get("PKT_IN_TRACE"):
            for cycle, beat in self.accepted[:60]:
                log.info("beat cycle %d len %d last %d voq-key %s", cycle, len(beat.data),
                         beat.last, (beat.adapter, beat.port, beat.tclass, beat.mcast))
            for cell in self.seen[:30]:
                log.info("cell cycle %d %s", cell.cycle, cell.describe())
        return failures, counters

    async def read_counters(self):
        values = {}
        values["rx_packets"] = await self.reg_read(RX_PACKETS_LO)
        values["rx_packets"] |= (await self.reg_read(RX_PACKETS_HI)) << 32
        values["rx_bytes"] = await self.reg_read(RX_BYTES_LO)
        values["rx_bytes"] |= (await self.reg_read(RX_BYTES_HI)) << 32
        values["drop_unmapped"] = await self.reg_read(DROP_UNMAPPED)
        values["drop_depth"] = await self.reg_read(DROP_DEPTH)
        values["drop_reserve"] = await self.reg_read(DROP_RESERVE)
        values["truncated"] = await self.reg_read(TRUNCATED)
        values["aborted"] = await self.reg_read(ABORTED)
        values["drop_aged"] = await self.reg_read(DROP_AGED)
        values["drop_class"] = await self.reg_read(DROP_CLASS)
        return values

    async def check(self, log):
        failures, counters = self.compare_cells(log)
        values = await self.read_counters()
        for name, value in values.items():
            want = getattr(counters, name)
            if value != want:
                failures.append(f"counter {name}: expected {want}, read {value}")
        log.info("counters %s", values)
        assert not failures, "\n".join(failures)

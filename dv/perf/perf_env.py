"""Full-size performance environment"""

import collections
import logging
import pathlib
import random
import sys
import zlib

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import afa_regs as regs  # noqa: E402
from adapter_model import AdapterModel, Packet  # noqa: E402
from cell_codec import (  # noqa: E402
    CELL_MCAST, CELL_REACH, CELL_UNICAST, CONTROL_TYPES, CREDIT_UNITS, MAX_PKT_UNITS, control_cell,
    count_diff, count_newer, join_payload, parse_m_tuser, reach_payload, s_tuser,
)
from clos_fabric import ClosFabric  # noqa: E402
from system_config import SystemConfig  # noqa: E402

CLK_PS = 2352
PCLK_PS = 4000
CLOCK_HZ = 425e6
RTL_IDS = (0, 1)
SLOTS = 4
WORD_MASK = (1 << 128) - 1
LINKS = 24
ALL_LINKS = (1 << LINKS) - 1

# Full-size table sizes, with the port count the tests configure
FULL = {
    "links": 24, "adapters": 256, "ports": 32, "classes": 8, "voqs": 2048, "ibufs": 16384,
    "ebufs": 6144, "contexts": 2048, "flows": 2048, "sysports": 8192, "mc_groups": 8192,
}

# 800 Gb/s in bytes a cycle, and the most the 256-byte packet interface carries
LINE_BYTES = 800e9 / 8 / CLOCK_HZ
BEAT_BYTES = 256

# Credits per 65,536 cycles that earn 256 bytes a cycle, the egress interface's maximum
EGRESS_CREDITS = 65536 * BEAT_BYTES // (CREDIT_UNITS * 64)

# Receive arbiter counters of the testbench adapter, in the order of rx_probe
# Names ending in _peak or _total are values at the sample, not counts over the window
RX_PROBES = ("data_taken", "data_stage_stalled", "status_stage_stalled", "credit_stage_stalled",
             "data_held", "control_presented", "control_taken", "cells_offered",
             "data_without_grant", "control_cells_waiting", "control_presented_peak",
             "control_waiting_peak", "control_drops_total", "status_queue_peak",
             "credit_queue_peak", "reach_queue_peak", "status_drops_total", "credit_drops_total",
             "first_credit_drop_total", "cycles_total", "first_status_drop_total",
             "last_status_drop_total", "last_credit_drop_total")

# Receive stage counters behind the arbiter, in the order of stage_probe
STAGE_PROBES = ("reorder_taken", "reorder_intake_stalled", "release_stalled", "reorder_hold",
                "output_stalled", "no_data_presented")

FAST_TIMERS = {
    regs.CSR_LINK_UP_CYCLES: 300,
    regs.CSR_QUIET_CYCLES: 300,
}

MARK = 0xA5F0
_MIX = (np.uint64(0x9E3779B97F4A7C15), np.uint64(0xBF58476D1CE4E5B9),
        np.uint64(0x94D049BB133111EB))


def pattern_bytes(ident, length):
    """Packet bytes of one ident, the same function as pattern_beat in afa_tb_pattern_pkg."""
    count = (length + 7) // 8
    x = np.arange(count, dtype=np.uint64) | np.uint64((ident & 0xFFFFFFFF) << 32)
    with np.errstate(over="ignore"):
        x = x + _MIX[0]
        x = (x ^ (x >> np.uint64(30))) * _MIX[1]
        x = (x ^ (x >> np.uint64(27))) * _MIX[2]
        x = x ^ (x >> np.uint64(31))
    x[0] = np.uint64((ident & 0xFFFFFFFF) | (length & 0xFFFF) << 32 | MARK << 48)
    return x.astype("<u8").tobytes()[:length]


def gbps(bytes_per_cycle):
    return bytes_per_cycle * 8 * CLOCK_HZ / 1e9


class PerfPeer(AdapterModel):
    """Reference adapter as a peer, granting over the flows it has heard from, with slower reorder
    timers."""

    timer_period = 64

    def reset(self, now):
        super().reset(now)
        self.last_timers = now

    def run_timers(self, now):
        # Walk the reorder contexts every timer_period cycles, far below the microsecond timeouts
        if now - self.last_timers >= self.timer_period:
            self.last_timers = now
            super().run_timers(now)

    def grant(self, now, elapsed):
        # Apply the rule of AdapterModel.grant to the flows that have had a status
        rate = self.config.port_rate
        for port in range(self.config.ports_used):
            self.earn(port, rate * elapsed)
            while self.shaper[port] >= 65536:
                backlog = [flow_id for flow_id, flow in self.flows.items()
                           if self.flow_table[flow_id].port == port and flow.synced
                           and count_newer(flow.requested, flow.granted)]
                if not backlog:
                    self.shaper[port] = min(self.shaper[port], 65536)
                    break
                start = self.flow_rr[port]
                backlog.sort(key=lambda f: (f - start - 1) % 4096)
                flow_id = backlog[0]
                if not self.port_may_pick(port):
                    break
                self.flow_rr[port] = flow_id
                flow = self.flows[flow_id]
                new_grant = self.next_grant(port, flow)
                if new_grant is None:
                    self.token_wait.add(port)
                    continue
                self.shaper[port] -= self.grant_charge(flow)
                flow.granted = new_grant
                flow.grant_time = now
                if flow.probe is None:
                    flow.probe = (new_grant, now)
                entry = self.flow_table[flow_id]
                self.pending_credit[(entry.source, flow.session)][entry.source_voq] = new_grant
                self.counters["credits_sent"] += 1


class CellFabric(ClosFabric):
    """Clos fabric model that exchanges whole cells with the RTL adapters."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.busy_ports = set()
        self.tamper_hook = None
        self.control_words = collections.Counter()
        self.data_words = collections.Counter()
        self.control_cells = collections.Counter()
        self.control_by_link = collections.Counter()
        self.bytes_in = collections.Counter()
        self.bytes_out = collections.Counter()
        self.bytes_lost = collections.Counter()
        self.mc_cells = collections.Counter()
        self.mc_flow_links = collections.defaultdict(set)
        self.rows = {}
        self.last_rows = {}
        self.unnamed = collections.Counter()
        self.rtl_cell_listeners.append(self.count_multicast)

    def count_multicast(self, adapter, link, cell):
        if cell.cell_type == CELL_MCAST:
            self.mc_cells[(adapter, link)] += 1
            self.mc_flow_links[(adapter, cell.dest, cell.tclass)].add(link)

    def fail_link(self, adapter, link, line="pcs", now=0):
        port = self.ports[(adapter, link)]
        for _, _, cell in port.queue:
            if adapter in self.rtl_ports and cell.is_data:
                self.bytes_lost[adapter] += cell.length
        super().fail_link(adapter, link, line, now)

    def route(self, source, dest, cell, now):
        # Count the data bytes that enter the fabric toward an RTL adapter
        if dest in self.rtl_ports and cell.is_data:
            self.bytes_in[(dest, cell.source)] += cell.length
        super().route(source, dest, cell, now)
        for link in range(source.plane, self.links, self.planes):
            port = self.ports.get((dest, link))
            if port is not None and port.queue:
                self.busy_ports.add(port)

    def inject(self, adapter, link, cell, now):
        # Count unicast cells sent on a link whose last two rows did not name their destination
        if cell.cell_type == CELL_UNICAST and self.rows:
            named = self.rows.get((adapter, link), 0) | self.last_rows.get((adapter, link), 0)
            if not named >> cell.dest & 1:
                self.unnamed[(adapter, link, cell.dest)] += 1
        super().inject(adapter, link, cell, now)

    def send_reach(self, now):
        # Write the rows straight into the peers' tables, and send cells to the RTL adapters only
        rows = self.reach_rows()
        self.last_rows, self.rows = self.rows, rows
        for (adapter, link), port in self.ports.items():
            if not port.up:
                continue
            if adapter in self.models:
                self.models[adapter].reach_rows[link] = (rows[(adapter, link)], now)
            elif adapter in self.rtl_ports:
                payload = reach_payload(rows[(adapter, link)], sender=port.element)
                port.control.append(control_cell(CELL_REACH, 0, port.adapter, payload))

    def step(self, now, tick_models=True):
        if now >= self.next_reach:
            self.next_reach = now + self.reach_period
            self.send_reach(now)
        for port in list(self.busy_ports):
            model = self.models.get(port.adapter)
            if model is None:
                self.busy_ports.discard(port)
                continue
            self.deliver_model(port, model, now)
            if not port.queue:
                self.busy_ports.discard(port)
        if tick_models:
            period = self.model_period
            for adapter, model in self.models.items():
                if (now + adapter) % period == 0:
                    model.tick(now, self.xoff)

    def cell_from_rtl(self, adapter, link, header, words, now):
        """One whole cell from an RTL adapter: check it and route it."""
        port = self.ports[(adapter, link)]
        if not port.up:
            self.stats["rtl_cells_on_down_link"] += 1
            return
        port.rx_header = header
        port.rx_words = words
        port.rx_start = now - len(words)
        kind = header >> 125
        size = 1 + len(words)
        if kind in CONTROL_TYPES:
            self.control_words[("tx", adapter)] += size
            self.control_cells[("tx", adapter)] += 1
        else:
            self.data_words[("tx", adapter)] += size
        self.rtl_cell(port, now)

    def cell_to_rtl(self, port, now):
        """The next cell for one RTL link as a slot value, or None."""
        cell = self.next_for(port, now, port.adapter_xoff)
        if cell is None:
            return None
        words = cell.words(fc=0)
        if "raw" in cell.meta:
            words[1:] = cell.meta["raw"][1]
        if self.corrupt_hook and self.corrupt_hook(port.adapter, port.link, cell):
            index = self.rng.randrange(1, len(words))
            words[index] ^= 1 << self.rng.randrange(128)
            self.stats["cells_corrupted"] += 1
        if self.tamper_hook and self.tamper_hook(port.adapter, port.link, cell):
            # Change a payload bit under a matching CRC-32, so only the packet check can see it
            words[1] ^= 1 << 64
            crc = zlib.crc32(join_payload(words[1:]))
            words[0] = words[0] & ~(0xFFFFFFFF << 16) | crc << 16
            self.stats["cells_tampered"] += 1
        if cell.cell_type in CONTROL_TYPES:
            self.control_words[("rx", port.adapter)] += len(words)
            self.control_cells[("rx", port.adapter)] += 1
            self.control_by_link[(port.adapter, port.link, cell.cell_type)] += 1
        else:
            self.data_words[("rx", port.adapter)] += len(words)
            self.bytes_out[port.adapter] += cell.length
        payload = 0
        for index, word in enumerate(words[1:]):
            payload |= word << (128 * index)
        return (1 | port.link << 1 | (len(words) - 1) << 6 | words[0] << 11 | payload << 139)


def stage_probes(rtl):
    """Receive stage counters of one adapter by name."""
    value = rtl.stage_probe.value.to_unsigned()
    return {name: value >> (32 * index) & 0xFFFFFFFF for index, name in enumerate(STAGE_PROBES)}


def rx_probes(rtl):
    """Receive arbiter counters of one adapter by name."""
    value = rtl.rx_probe.value.to_unsigned()
    return {name: value >> (32 * index) & 0xFFFFFFFF for index, name in enumerate(RX_PROBES)}


class RtlAdapter:
    """Handles of one full-size adapter and its testbench link adapter."""

    def __init__(self, dut, prefix, adapter_id):
        logging.getLogger(f"cocotb.apb_host.{prefix}").setLevel(logging.WARNING)
        self.prefix = prefix
        self.adapter_id = adapter_id
        self.rst_n = getattr(dut, f"{prefix}_rst_n")
        self.presetn = getattr(dut, f"{prefix}_presetn")
        self.summary = getattr(dut, f"{prefix}_summary")
        self.cell_out = [getattr(dut, f"{prefix}_cell_out{s}") for s in range(SLOTS)]
        self.cell_in = [getattr(dut, f"{prefix}_cell_in{s}") for s in range(SLOTS)]
        self.desc = getattr(dut, f"{prefix}_desc")
        self.desc_level = getattr(dut, f"{prefix}_desc_level")
        self.record = getattr(dut, f"{prefix}_record")
        self.link_up = getattr(dut, f"{prefix}_link_up")
        self.fabric_xoff = getattr(dut, f"{prefix}_fabric_xoff")
        self.line_silent = getattr(dut, f"{prefix}_line_silent")
        self.line_idle = getattr(dut, f"{prefix}_line_idle")
        self.cut_allowed = getattr(dut, f"{prefix}_cut_allowed")
        self.tx_start = getattr(dut, f"{prefix}_tx_start")
        self.line_pcs_ok = getattr(dut, f"{prefix}_line_pcs_ok")
        self.m_tready = getattr(dut, f"{prefix}_m_axis_tready")
        self.errors = getattr(dut, f"{prefix}_errors")
        self.error_info = getattr(dut, f"{prefix}_error_info")
        self.rx_probe = getattr(dut, f"{prefix}_rx_probe")
        self.stage_probe = getattr(dut, f"{prefix}_stage_probe")
        self.bytes_accepted = getattr(dut, f"{prefix}_bytes_accepted")
        self.bytes_delivered = getattr(dut, f"{prefix}_bytes_delivered")
        self.apb = ApbMaster(ApbBus.from_prefix(dut, prefix), dut.pclk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        self.in_reset = True
        self.pending = collections.deque()
        self.slots_valid = [False] * SLOTS
        self.xoff_written = -1
        self.up_written = -1
        self.desc_written = False
        self.error_seen = False

    async def read(self, addr):
        return await self.apb.read(addr)

    async def write(self, addr, value):
        await self.apb.write(addr, value)


class Stream:
    __slots__ = ("owed", "delivered")

    def __init__(self):
        self.owed = collections.deque()
        self.delivered = 0


class PerfScoreboard:
    """Packets owed per (destination, source, port, class) stream, in offer order. A multicast
    copy is owed on a stream whose port is (port, group), because only the cells of one (group,
    class) flow keep their order."""

    def __init__(self, log):
        self.log = log
        self.streams = collections.defaultdict(Stream)
        self.errors = []
        self.lost = []
        self.offered_packets = 0
        self.offered_bytes = 0
        self.delivered_packets = 0
        self.delivered_bytes = 0
        self.delivered_to = collections.Counter()
        self.offered_to = collections.Counter()
        self.offered_by = collections.Counter()
        self.offered_pair = collections.Counter()
        self.groups = {}
        self.copies_offered = 0
        self.copies_delivered = 0

    def offer_copies(self, packet, members):
        """Owe one copy of a multicast packet at every member of its group."""
        self.groups[packet.ident] = packet.mc_group
        length = len(packet.data)
        for member, port in members.items():
            key = (member, packet.source, (port, packet.mc_group), packet.tclass)
            self.streams[key].owed.append((packet.ident, length, packet.time))
            self.offered_packets += 1
            self.offered_bytes += length
            self.offered_to[member] += length
            self.offered_pair[(packet.source, member)] += length
            self.copies_offered += 1
        self.offered_by[packet.source] += length

    def offer(self, packet):
        key = (packet.dest, packet.source, packet.port, packet.tclass)
        self.streams[key].owed.append((packet.ident, len(packet.data), packet.time))
        self.offered_packets += 1
        self.offered_bytes += len(packet.data)
        self.offered_to[packet.dest] += len(packet.data)
        self.offered_by[packet.source] += len(packet.data)
        self.offered_pair[(packet.source, packet.dest)] += len(packet.data)

    def deliver(self, dest, source, port, tclass, ident, length, faults, now):
        if faults:
            self.errors.append(f"cycle {now}: packet {ident} from {source} to {dest}: {faults}")
            return
        group = self.groups.get(ident)
        if group is not None:
            port = (port, group)
        owed = self.streams[(dest, source, port, tclass)].owed
        position = next((i for i, item in enumerate(owed) if item[0] == ident), None)
        if position is None:
            self.errors.append(f"cycle {now}: packet {ident} from {source} to {dest} port {port} "
                               f"class {tclass} not owed (duplicate, misrouted or out of order)")
            return
        for _ in range(position):
            self.lost.append(((dest, source, port, tclass), owed.popleft()))
        _, owed_length, _ = owed.popleft()
        if owed_length != length:
            self.errors.append(f"cycle {now}: packet {ident} delivered with {length} bytes, "
                               f"offered with {owed_length}")
        self.delivered_packets += 1
        self.copies_delivered += group is not None
        self.delivered_bytes += length
        self.delivered_to[dest] += length

    def outstanding(self):
        return sum(len(s.owed) for s in self.streams.values())


class PerfEnv:
    """Two full-size RTL adapters and reference peers joined by the Clos fabric model."""

    def __init__(self, dut, name, system_size=16, plane_count=4, ports=4, seed=None,
                 fabric_args=None, model_period=16, shaper_rate=None, max_cycles=400000,
                 fabric_class=CellFabric):
        self.dut = dut
        self.name = name
        for signal in (dut.clk, dut.pclk, dut.a_rst_n, dut.b_rst_n, dut.a_presetn,
                       dut.b_presetn):
            signal.value = Immediate(0)
        self.log = logging.getLogger(f"cocotb.{name}")
        self.log.setLevel(logging.INFO)
        size = dict(FULL)
        size["ports"] = ports
        self.config = SystemConfig(system_size=system_size, size=size, plane_count=plane_count)
        ports_used = self.config.ports_used
        self.config.shaper_rate = shaper_rate or EGRESS_CREDITS // ports_used
        self.rtl = [RtlAdapter(dut, "a", RTL_IDS[0]), RtlAdapter(dut, "b", RTL_IDS[1])]
        args = {"element_ports": 6, "middles": 3, "model_period": model_period}
        args.update(fabric_args or {})
        self.fabric = fabric_class(self.config, seed=seed or f"{name}-fabric",
                                   rtl_adapters=RTL_IDS, **args)
        self.peers = {}
        for adapter in range(len(RTL_IDS), system_size):
            model = PerfPeer(adapter, self.config)
            self.fabric.attach(model)
            self.peers[adapter] = model
        self.scoreboard = PerfScoreboard(self.log.info)
        self.mcast_idents = {}
        self.mc_sources = {}
        self.now = 0
        self.max_cycles = max_cycles
        self.ident = 0
        self.errors = []
        self.cycle_hooks = []
        self.samples = []
        self.queue_samples = []
        self.link_waits = collections.defaultdict(lambda: [0, 0, 0, 0])
        self.xoff_cycles = collections.Counter()
        self.baseline = None

    # Clocks, pump and bring-up
    async def start(self):
        dut = self.dut
        for rtl in self.rtl:
            rtl.rst_n.value = 0
            rtl.presetn.value = 0
            rtl.m_tready.value = 1
            rtl.link_up.value = ALL_LINKS
            rtl.fabric_xoff.value = 0
            rtl.line_silent.value = 0
            rtl.line_idle.value = 0
            rtl.cut_allowed.value = 0
            rtl.desc.value = 0
            for handle in rtl.cell_in:
                handle.value = 0
        Clock(dut.clk, CLK_PS, unit="ps").start()
        self.pclk_clock = Clock(dut.pclk, PCLK_PS, unit="ps")
        self.pclk_clock.start()
        cocotb.start_soon(self.pump())
        await ClockCycles(dut.clk, 8)

    async def set_pclk(self, period_ps):
        """Run pclk at another period from its next falling edge."""
        await FallingEdge(self.dut.pclk)
        self.pclk_clock.stop()
        self.pclk_clock = Clock(self.dut.pclk, period_ps, unit="ps")
        self.pclk_clock.start(start_high=False)

    async def bring_up(self):
        await self.start()
        for rtl in self.rtl:
            rtl.presetn.value = 1
        await ClockCycles(self.dut.clk, 4)
        for rtl in self.rtl:
            rtl.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        for rtl in self.rtl:
            rtl.in_reset = False
        self.log.info("resets released, configuring both adapters")
        await cocotb.triggers.gather(*(self.configure(rtl) for rtl in self.rtl))
        self.log.info(f"tables written at cycle {self.now}")
        for rtl in self.rtl:
            await rtl.write(regs.CSR_CONTROL, regs.CONTROL_ENABLE)
        await cocotb.triggers.gather(*(self.wait_running(rtl) for rtl in self.rtl))
        self.log.info(f"bring-up done at cycle {self.now}")

    async def configure(self, rtl):
        config = self.config
        await rtl.write(regs.CSR_ADAPTER, rtl.adapter_id | config.system_size << 8)
        await rtl.write(regs.CSR_PLANES, config.plane_count | config.size["classes"] << 8)
        await rtl.write(regs.CSR_ACTIVE_LINKS, ALL_LINKS)
        for addr, value in FAST_TIMERS.items():
            await rtl.write(addr, value)
        for table, index, word in config.table_writes(rtl.adapter_id):
            await rtl.write(regs.TABLE_ADDRESS[table](index), word)

    async def wait_running(self, rtl, limit=20000):
        start = self.now
        status = links = 0
        while self.now - start < limit:
            status = await rtl.read(regs.CSR_STATUS)
            links = await rtl.read(regs.LINK_UP)
            if status & regs.STATUS_RUNNING and links & ALL_LINKS == ALL_LINKS:
                self.log.info(f"adapter {rtl.adapter_id} running at cycle {self.now}")
                return
            await ClockCycles(self.dut.clk, 64)
        raise AssertionError(f"adapter {rtl.adapter_id} not running with every link up after "
                             f"{limit} cycles (STATUS {status:#x}, LINK_UP {links:#x})")

    def fail_link(self, adapter, link):
        self.fabric.fail_link(adapter, link)
        self.log.info(f"cycle {self.now}: link {link} of adapter {adapter} failed")

    async def pump(self):
        """Exchange whole cells, packet records and descriptors with the testbench each cycle."""
        clock_edge = RisingEdge(self.dut.clk)
        fabric = self.fabric
        ports = fabric.rtl_ports
        while True:
            await clock_edge
            self.now += 1
            now = self.now
            if now > self.max_cycles:
                raise AssertionError(f"{self.name}: watchdog expired after {now} cycles")
            summaries = []
            for rtl in self.rtl:
                if rtl.in_reset:
                    summaries.append(0)
                    continue
                summary = rtl.summary.value.to_unsigned()
                summaries.append(summary)
                xoff = summary >> 24 & ALL_LINKS
                if xoff:
                    self.xoff_cycles[("adapter", rtl.adapter_id)] += bin(xoff).count("1")
                if rtl.xoff_written > 0:
                    self.xoff_cycles[("fabric", rtl.adapter_id)] += bin(rtl.xoff_written).count("1")
                for port in ports[rtl.adapter_id]:
                    port.adapter_xoff = xoff >> port.link & 1
                valid = summary >> 48 & 0xF
                for slot in range(SLOTS):
                    if valid >> slot & 1:
                        value = rtl.cell_out[slot].value.to_unsigned()
                        link = value >> 1 & 31
                        count = value >> 6 & 31
                        header = value >> 11 & WORD_MASK
                        payload = value >> 139
                        words = [payload >> (128 * i) & WORD_MASK for i in range(count)]
                        fabric.cell_from_rtl(rtl.adapter_id, link, header, words, now)
                if summary >> 54 & 1:
                    self.on_record(rtl, rtl.record.value.to_unsigned(), now)
                if summary >> 55 & 1 and not rtl.error_seen:
                    rtl.error_seen = True
                    self.errors.append(f"cycle {now}: adapter {rtl.adapter_id} link check "
                                       f"{rtl.errors.value.to_unsigned():#x}, info "
                                       f"{rtl.error_info.value.to_unsigned():#x}")

            fabric.step(now)

            for rtl, summary in zip(self.rtl, summaries):
                if rtl.in_reset:
                    continue
                self.feed_links(rtl, summary & ALL_LINKS, now)
                self.feed_descriptors(rtl)
            for hook in self.cycle_hooks:
                hook(now)

    def feed_links(self, rtl, ready, now):
        fabric = self.fabric
        up = 0
        xoff = 0
        slot = 0
        start = now % LINKS
        for step in range(LINKS):
            port = fabric.rtl_ports[rtl.adapter_id][(start + step) % LINKS]
            if not port.up:
                continue
            up |= 1 << port.link
            xoff |= fabric.fabric_xoff(port) << port.link

            # Count why a link with a cell ready for the adapter did not take it
            if port.queue and port.queue[0][0] <= now:
                waiting = self.link_waits[(rtl.adapter_id, port.link)]
                waiting[0] += 1
                if port.adapter_xoff:
                    waiting[1] += 1
                elif not ready >> port.link & 1:
                    waiting[2] += 1
                elif slot >= SLOTS:
                    waiting[3] += 1
            if slot < SLOTS and ready >> port.link & 1 and (port.control or port.queue):
                value = fabric.cell_to_rtl(port, now)
                if value is not None:
                    rtl.cell_in[slot].value = value
                    rtl.slots_valid[slot] = True
                    slot += 1
        for index in range(slot, SLOTS):
            if rtl.slots_valid[index]:
                rtl.cell_in[index].value = 0
                rtl.slots_valid[index] = False
        if up != rtl.up_written:
            rtl.link_up.value = up
            rtl.up_written = up
        if xoff != rtl.xoff_written:
            rtl.fabric_xoff.value = xoff
            rtl.xoff_written = xoff

    def feed_descriptors(self, rtl):
        if rtl.pending:
            level = rtl.desc_level.value.to_unsigned()
            room = min(SLOTS, 48 - level)
            value = 0
            for slot in range(max(0, room)):
                if not rtl.pending:
                    break
                packet = rtl.pending.popleft()
                tuser = s_tuser(adapter=packet.dest, port=packet.port, tclass=packet.tclass,
                                mcast=packet.mcast, mc_group=packet.mc_group)
                desc = 1 | (packet.ident & 0xFFFFFFFF) << 1 | tuser << 33 | len(packet.data) << 65
                value |= desc << (81 * slot)
            rtl.desc.value = value
            rtl.desc_written = value != 0
        elif rtl.desc_written:
            rtl.desc.value = 0
            rtl.desc_written = False

    # Packets
    def offer(self, packet):
        """Send a packet from its source, RTL or peer, and record what it owes."""
        self.ident += 1
        packet.ident = self.ident
        packet.time = self.now
        if packet.mcast:
            self.mcast_idents[packet.ident] = packet.mc_group
            self.scoreboard.offer_copies(packet, self.config.mc_groups[packet.mc_group])
        else:
            self.scoreboard.offer(packet)
        if packet.source in RTL_IDS:
            self.rtl[RTL_IDS.index(packet.source)].pending.append(packet)
        else:
            packet.data = pattern_bytes(packet.ident, len(packet.data))
            self.peers[packet.source].offer(packet, self.now)

    def make_packet(self, source, dest, length, port=0, tclass=0):
        return Packet(data=bytes(length), dest=dest, port=port, tclass=tclass, source=source)

    def on_record(self, rtl, record, now):
        ident = record >> 1 & 0xFFFFFFFF
        length = record >> 33 & 0xFFFF
        first = record >> 49 & 0xFFFFFFFF
        last = record >> 81 & 0xFFFFFFFF
        mismatch = record >> 113 & 1
        keep_error = record >> 114 & 1
        fields = parse_m_tuser(first)
        faults = []
        if mismatch:
            faults.append("data differs from its pattern")
        if keep_error:
            faults.append("tkeep not contiguous from byte 0")
        if parse_m_tuser(last)["error"]:
            faults.append("tuser.error set")
        self.scoreboard.deliver(rtl.adapter_id, fields["source"], fields["port"], fields["tclass"],
                                ident, length, faults, now)

    def collect_peers(self):
        for adapter, model in self.peers.items():
            for item in model.delivered:
                data = item.data
                ident = int.from_bytes(data[:4], "little") if len(data) >= 8 else -1
                faults = []
                if item.error:
                    faults.append("error flag")
                if data != pattern_bytes(ident, len(data)):
                    faults.append("data differs from its pattern")
                self.scoreboard.deliver(adapter, item.source, item.port, item.tclass, ident,
                                        len(data), faults, item.time)
            model.delivered.clear()

    def peer_summary(self):
        """Credit counters of the peers and what their VOQs toward A and B hold and may send."""
        totals = collections.Counter()
        for model in self.peers.values():
            for name in ("credits_accepted", "credits_ignored", "status_sent", "drop_depth"):
                totals[name] += model.counters[name]
            for voq, queue in model.voqs.items():
                dest = model.groups.get(voq // 8, (None,))[0]
                if dest in RTL_IDS:
                    totals["cells_waiting"] += queue.cells
                    totals["units_credited_unused"] += max(0, count_diff(queue.credit,
                                                                         queue.dequeued))
            totals["cells_to_send"] += sum(len(fifo) for fifo in model.tx_fifo.values())
        return dict(totals)

    # Counters and checks
    async def counters(self, rtl):
        values = {}
        for name, addr in regs.COUNTERS.items():
            values[name] = await rtl.read(addr)
        values["mc_unmapped_drops"] = await rtl.read(regs.EBUF_MC_UNMAPPED_DROPS)
        values["crc_errors"] = 0
        values["down_count"] = 0
        for link in range(LINKS):
            values["crc_errors"] += await rtl.read(regs.link_counter_address(link, 2))
            values["down_count"] += await rtl.read(regs.link_counter_address(link, 3))
        return values

    async def mark_traffic_start(self):
        """Keep the counters that bring-up and failed links may move before the traffic."""
        self.baseline = {}
        for rtl in self.rtl:
            values = await self.counters(rtl)
            self.baseline[rtl.adapter_id] = {name: values[name] for name in RTL_SINCE_TRAFFIC}
            shown = {k: v for k, v in values.items() if v}
            self.log.info(f"cycle {self.now}: adapter {rtl.adapter_id} counters before traffic "
                          f"{shown}")
        self.fabric_baseline = {name: self.fabric.stats[name] for name in FABRIC_SINCE_TRAFFIC}

    async def finish(self, expected=(), audited=False):
        """Read the counters and fail on any fault, loss or counted drop, anywhere, except the
        counters named in expected. Lost packets are left to the caller when audited."""
        assert self.baseline is not None, "counters were not kept at the start of traffic"
        problems = list(self.errors) + list(self.fabric.errors) + list(self.scoreboard.errors)
        counts = {}
        for rtl in self.rtl:
            adapter = rtl.adapter_id
            counts[adapter] = await self.counters(rtl)
            shown = {k: v for k, v in counts[adapter].items() if v}
            self.log.info(f"adapter {adapter} counters: {shown}")
            for name in RTL_DROPS:
                if counts[adapter][name] and name not in expected:
                    problems.append(f"adapter {adapter} counted {name} {counts[adapter][name]}")
            for name in RTL_SINCE_TRAFFIC:
                moved = counts[adapter][name] - self.baseline[adapter][name]
                if moved and name not in expected:
                    problems.append(f"adapter {adapter} counted {name} {moved} during traffic")

            # Every context starts once after reset, and any further start lost cells
            contexts = {(source, tclass) for dest, source, _, tclass in self.scoreboard.streams
                        if dest == adapter}
            if counts[adapter]["resyncs"] > len(contexts):
                problems.append(f"adapter {adapter} counted resyncs {counts[adapter]['resyncs']} "
                                f"for {len(contexts)} contexts")
        self.log.info(f"fabric: {dict(self.fabric.stats)}")
        self.log.info(f"peers: {self.peer_summary()}")
        for adapter, model in self.peers.items():
            for name in PEER_DROPS:
                if model.counters[name] and name not in expected:
                    problems.append(f"peer {adapter} counted {name} {model.counters[name]}")
        unnamed = self.fabric.unnamed
        if unnamed:
            by_source = collections.Counter()
            for (adapter, _, _), count in unnamed.items():
                by_source[adapter] += count
            self.log.info(f"unicast cells on links whose rows do not name the destination, by "
                          f"source: {dict(by_source)}, first {unnamed.most_common(5)}")
            for adapter in RTL_IDS:
                if by_source[adapter]:
                    problems.append(f"adapter {adapter} sent {by_source[adapter]} unicast cells "
                                    f"on links whose rows do not name the destination")
        for name in FABRIC_DROPS:
            if self.fabric.stats[name] and name not in expected:
                problems.append(f"fabric {name} {self.fabric.stats[name]}")
        for name in FABRIC_SINCE_TRAFFIC:
            moved = self.fabric.stats[name] - self.fabric_baseline[name]
            if moved and name not in expected:
                problems.append(f"fabric {name} {moved} during traffic")
        lost = self.scoreboard.lost
        if lost and not audited:
            key, (ident, length, time) = lost[0]
            problems.append(f"{len(lost)} packets never delivered, first {ident} from {key[1]} "
                            f"to {key[0]}, {length} bytes, offered at cycle {time}")
        for text in problems[:20]:
            self.log.error(text)
        return problems, counts


# Drop and loss counters of the RTL adapters, none of which may count in a throughput case. No
# flush may count either, because nothing ages before STATUS.running however long bring-up takes.
RTL_DROPS = regs.PACKET_DROPS + (
    "mc_unmapped_drops", "ibuf_ecc_uncorrectable", "abandoned_cells", "duplicates",
    "gap_timeouts", "open_timeouts", "mc_table_drops", "flushes")

# Counters that bring-up and links failed before the traffic may move, so only their change is
# checked
RTL_SINCE_TRAFFIC = ("dropped_link_down", "crc_errors", "down_count", "peer_resets")
FABRIC_SINCE_TRAFFIC = ("cells_lost_link_down", "cells_in_on_down_link", "rtl_cells_on_down_link")

# Drops of the reference peers and of the fabric model
PEER_DROPS = (
    "drop_unmapped", "drop_depth", "drop_reserve", "truncated", "aborted", "duplicates",
    "out_of_window", "open_discards", "resyncs", "dropped_cells", "poison_drops", "mc_discards",
    "mc_unmapped", "gap_timeouts", "open_timeouts", "peer_resets")
FABRIC_DROPS = ("cells_unreachable", "cells_dropped", "cells_corrupted", "cells_cut")


class Traffic:
    """Admissible packet streams of the RTL adapters and the peers that feed them."""

    def __init__(self, env, pattern, sizes, seed, load=1.0, start=0, low_rate_peers=0,
                 low_rate=0.0, low_sizes=(200, 200), low_flows=None, classes=(0, 3),
                 multicast=None):
        self.env = env
        self.rng = random.Random(seed)
        self.pattern = pattern
        size = env.config.system_size
        self.main = list(range(size - low_rate_peers))
        self.low_peers = list(range(size - low_rate_peers, size))
        self.ports = env.config.ports_used
        low, high = sizes
        mean = (low + high) / 2
        beats = sum((s + BEAT_BYTES - 1) // BEAT_BYTES for s in range(low, high + 1))
        beats /= high - low + 1

        # Offer 800 Gb/s, or the interface maximum where one beat a packet limits it
        self.line = min(LINE_BYTES, mean / beats)
        self.limited = mean / beats < LINE_BYTES

        # Streams keyed by (source, destination, kind), each with its rate, sizes and classes
        self.streams = {}
        for key, rate in self.matrix(load).items():
            self.streams[key + ("main",)] = (rate, sizes, tuple(classes))
        for peer in self.low_peers:
            for adapter in RTL_IDS:
                for key in ((peer, adapter), (adapter, peer)):
                    self.streams[key + ("low",)] = (low_rate, low_sizes, (0, 3))

        # Low-rate flows between the main peers and A and B, on classes of their own
        if low_flows:
            peers = [p for p in self.main if p not in RTL_IDS]
            rate = low_flows["rate"] / len(peers)
            for peer in peers:
                for adapter in RTL_IDS:
                    for key in ((peer, adapter), (adapter, peer)):
                        self.streams[key + ("flows",)] = (rate, tuple(low_flows["sizes"]),
                                                          tuple(low_flows["classes"]))
        # Multicast flows of the RTL adapters, each group's share of its source's load
        if multicast:
            owners = collections.Counter(env.mc_sources.values())
            for group, source in env.mc_sources.items():
                rate = multicast["load"] / owners[source]
                self.streams[(source, ("mc", group), "mc")] = (rate, sizes,
                                                               tuple(multicast["classes"]))
        self.streams = {key: value for key, value in self.streams.items() if value[0] > 0}
        self.check_admissible()
        self.next_time = {}
        self.port_cycle = collections.Counter()
        for key, (rate, (first, last), _) in self.streams.items():
            mean_gap = (first + last) / 2 / (rate * self.line)
            self.next_time[key] = start + self.rng.random() * mean_gap

    def matrix(self, load):
        """Rates as fractions of line rate, for the pairs that touch an RTL adapter."""
        size = len(self.main)
        a, b = RTL_IDS
        peers = [p for p in self.main if p not in RTL_IDS]
        rates = {}
        if self.pattern == "uniform":
            for source in self.main:
                for dest in self.main:
                    if source != dest and (source in RTL_IDS or dest in RTL_IDS):
                        rates[(source, dest)] = load / (size - 1)
        elif self.pattern == "permutation":
            # A to B, B to the first peer, the second peer to A, the other peers among themselves
            rates = {(a, b): load, (b, peers[0]): load, (peers[1], a): load}
        elif self.pattern == "hotspot":
            # A is hot: half of B's load goes to A, and the peers fill A's column to line rate
            for dest in self.main:
                if dest != a:
                    rates[(a, dest)] = load / (size - 1)
            rates[(b, a)] = load / 2
            for dest in peers:
                rates[(b, dest)] = load / 2 / len(peers)
            for source in peers:
                rates[(source, a)] = load / 2 / len(peers)
                rates[(source, b)] = load / 2 / len(peers) / (size - 2)
        else:
            raise ValueError(self.pattern)
        return rates

    def check_admissible(self):
        """Condition (1): no row and no column of the rate matrix above line rate, and no egress
        port offered more than its shaper earns."""
        rows = collections.Counter()
        columns = collections.Counter()
        for (source, dest, _), (rate, _, _) in self.streams.items():
            rows[source] += rate
            for member in self.members(dest):
                columns[member] += rate
        worst = max(list(rows.values()) + list(columns.values()))
        assert worst <= 1.0 + 1e-9, f"traffic not admissible, a row or column at {worst:.3f}"

        # Ports are taken in turn, so each gets an equal share of every stream
        port_bytes = self.env.config.port_rate * CREDIT_UNITS * 64 / 65536
        port_load = max(columns.values()) * self.line / self.ports / port_bytes
        assert port_load <= 1.0 + 1e-9, f"an egress port offered {port_load:.3f} of its shaper"

    def members(self, dest):
        """Adapters that receive a stream, every member for a multicast group."""
        if isinstance(dest, tuple):
            return list(self.env.config.mc_groups[dest[1]])
        return [dest]

    @property
    def rates(self):
        """Rate of every unicast (source, destination) pair, its streams added."""
        pairs = collections.Counter()
        for (source, dest, _), (rate, _, _) in self.streams.items():
            if not isinstance(dest, tuple):
                pairs[(source, dest)] += rate
        return dict(pairs)

    def multicast_rate(self, adapter):
        """Bytes a cycle of multicast offered from one adapter."""
        return sum(rate for (source, dest, _), (rate, _, _) in self.streams.items()
                   if source == adapter and isinstance(dest, tuple)) * self.line

    def offered_rate(self, adapter):
        """Bytes a cycle the streams offer from one adapter."""
        return sum(rate for (source, _, _), (rate, _, _) in self.streams.items()
                   if source == adapter) * self.line

    def offered_toward(self, adapter):
        """Bytes a cycle the streams offer toward one adapter."""
        return sum(rate for (_, dest, _), (rate, _, _) in self.streams.items()
                   if adapter in self.members(dest)) * self.line

    def largest_packets(self, adapter, toward):
        """Largest packet of each stream toward or from one adapter."""
        return [sizes[1] for (source, dest, _), (_, sizes, _) in self.streams.items()
                if (adapter in self.members(dest) if toward else source == adapter)]

    def due(self, now):
        """Packets whose offer time has come."""
        packets = []
        for key, when in self.next_time.items():
            if when > now:
                continue
            source, dest, _ = key
            fraction, (low, high), (first_class, last_class) = self.streams[key]
            rate = fraction * self.line
            while when <= now:
                length = self.rng.randint(low, high)
                port = self.port_cycle[key] % self.ports
                self.port_cycle[key] += 1
                tclass = self.rng.randint(first_class, last_class)
                if isinstance(dest, tuple):
                    packets.append(Packet(data=bytes(length), tclass=tclass, source=source,
                                          mcast=1, mc_group=dest[1]))
                else:
                    packets.append(self.env.make_packet(source, dest, length, port, tclass))
                when += length / rate
            self.next_time[key] = when
        return packets

"""Two-adapter mesh environment"""

import collections
import logging
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import afa_regs as regs  # noqa: E402
from cell_codec import (  # noqa: E402
    CELL_MCAST, CELL_UNICAST, parse_m_tuser, payload_words, s_tuser, unpack_header,
)

CLK_PS = 2352
PCLK_PS = 4000
LINKS = 8
ALL_LINKS = (1 << LINKS) - 1
PORTS = 4
CLASSES = 8
VOQS_PER_GROUP = 8
SYSTEM_SIZE = 2
WORD_BITS = 128
WORD_MASK = (1 << WORD_BITS) - 1
QUIET_DRAIN_CYCLES = 4000

# Whether the adapters were left running with nothing in flight by a passing test
SYSTEM_STATE = {"clean": False}

# Shorten the timers so that bring-up and recovery fit the run time
TIMERS = {
    regs.CSR_REFRESH_CYCLES: 200,
    regs.CSR_LINK_UP_CYCLES: 200,
    regs.CSR_QUIET_CYCLES: 200,
    regs.CSR_REACH_TIMEOUT: 1000,
    regs.CSR_SKEW_HOLD: 100,
    regs.CSR_GAP_TIMEOUT: 600,
}

# Give each unit its own class weights to expose a class mix-up between units
ISCHED_WEIGHTS = 0x87654321
EBUF_WEIGHTS = 0x12345678
ESCHED_WEIGHTS = 0x21436587


class WatchdogError(Exception):
    pass


def voq_base(dest, port):
    return (dest * PORTS + port) * VOQS_PER_GROUP


def flow_base(source, port):
    return (source * PORTS + port) * VOQS_PER_GROUP


def mc_port_of(group):
    return group % PORTS


class WideSink(AxiStreamSink):
    """AxiStreamSink that reads each wide bus once a beat and stamps the first beat's cycle."""

    def __init__(self, bus, clock, env):
        super().__init__(bus, clock)
        self.env = env
        self.tkeep_errors = []
        self.tuser_errors = []
        self.reset_errors = []

    async def _run(self):
        frame = None
        bus = self.bus
        clock_edge = RisingEdge(self.clock)
        while True:
            pause_sample = bool(self.pause)
            await clock_edge

            # Drop a packet cut by a core reset, and record a beat offered in reset apart
            in_reset = not self.adapter.rst_n.value
            if in_reset and frame is not None:
                self.env.log.info("adapter %d: %d beats of a packet cut by its core reset "
                                  "dropped", self.adapter.adapter_id, len(frame.tuser))
                frame = None
            if in_reset and bus.tready.value and bus.tvalid.value:
                self.reset_errors.append(f"m_axis beat at cycle {self.env.cycle} with rst_n low")
            elif bus.tready.value and bus.tvalid.value:
                tuser = bus.tuser.value.to_unsigned()
                if frame is None:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.first_cycle = self.env.cycle
                    frame.first_tuser = tuser
                    self.active = True
                elif tuser != frame.first_tuser and not bus.tlast.value:
                    self.tuser_errors.append(f"tuser changed to {tuser:#x} mid-packet")
                keep = bus.tkeep.value.to_unsigned()
                lanes = keep.bit_length()
                if keep & (keep + 1) or (not bus.tlast.value and lanes != self.byte_lanes):
                    self.tkeep_errors.append(f"tkeep {keep:#x} on a beat with tlast "
                                             f"{int(bus.tlast.value)}")
                data = bus.tdata.value.to_unsigned().to_bytes(self.byte_lanes, "little")
                frame.tdata.extend(data[:lanes])
                frame.tuser.append(tuser)
                if bus.tlast.value:
                    frame.last_cycle = self.env.cycle
                    self.queue_occupancy_bytes += len(frame.tdata)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    self.env.on_delivery(self, frame)
                    frame = None
            else:
                self.active = frame is not None
            bus.tready.value = not (self.full() or pause_sample)


class Adapter:
    """Ports and registers of one afa_top instance."""

    def __init__(self, env, prefix, adapter_id):
        dut = env.dut
        self.env = env
        self.prefix = prefix
        self.adapter_id = adapter_id
        self.rst_n = getattr(dut, f"{prefix}_rst_n")
        self.presetn = getattr(dut, f"{prefix}_presetn")
        self.tx_data = getattr(dut, f"{prefix}_link_tx_data")
        self.tx_header = getattr(dut, f"{prefix}_link_tx_header")
        self.rx_valid = getattr(dut, f"{prefix}_link_rx_valid")
        self.pcs_ok = getattr(dut, f"{prefix}_link_pcs_ok")
        self.s_tvalid = getattr(dut, f"{prefix}_s_axis_tvalid")
        self.s_tready = getattr(dut, f"{prefix}_s_axis_tready")
        self.s_tlast = getattr(dut, f"{prefix}_s_axis_tlast")
        self.m_tready = getattr(dut, f"{prefix}_m_axis_tready")
        self.apb = ApbMaster(ApbBus.from_prefix(dut, prefix), dut.pclk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"{prefix}_s_axis"), dut.clk)
        self.source.log.setLevel(logging.WARNING)
        self.sink = WideSink(AxiStreamBus.from_prefix(dut, f"{prefix}_m_axis"), dut.clk, env)
        self.sink.log.setLevel(logging.WARNING)
        self.sink.adapter = self
        self.in_packet = False

    async def read(self, address):
        return await self.apb.read(address)

    async def write(self, address, value):
        await self.apb.write(address, value)

    async def write_tables(self):
        """Program the mesh tables and weights of this adapter."""
        me = self.adapter_id
        for address, value in TIMERS.items():
            await self.write(address, value)
        await self.write(regs.CSR_ADAPTER, me | SYSTEM_SIZE << 8)

        # Map the system ports of both adapters
        for dest in range(SYSTEM_SIZE):
            for port in range(PORTS):
                await self.write(regs.sysport_address(dest << 5 | port),
                                 1 << 11 | voq_base(dest, port))

        # Point groups at both adapters and flows back at both sources
        for dest in range(SYSTEM_SIZE):
            for port in range(PORTS):
                group = voq_base(dest, port) // VOQS_PER_GROUP
                await self.write(regs.group_address(group),
                                 1 | dest << 1 | flow_base(me, port) << 9)
        for source in range(SYSTEM_SIZE):
            for port in range(PORTS):
                for tclass in range(CLASSES):
                    flow = flow_base(source, port) + tclass
                    word = (1 | source << 1 | (voq_base(me, port) + tclass) << 9
                            | port << 20 | tclass << 25)
                    await self.write(regs.flow_address(flow), word)

        # Set multicast ports and weights
        for group in range(8):
            await self.write(regs.mc_port_address(group), 1 << 5 | mc_port_of(group))
        await self.write(regs.ISCHED_CLASS_WEIGHT, ISCHED_WEIGHTS)
        await self.write(regs.EBUF_CLASS_WEIGHT, EBUF_WEIGHTS)
        await self.write(regs.ESCHED_CLASS_WEIGHT, ESCHED_WEIGHTS)

    def send(self, packet):
        frame = AxiStreamFrame(packet.data, tuser=packet.tuser)
        self.source.send_nowait(frame)


class Packet:
    def __init__(self, ident, source, dest, port, tclass, data, mcast=0, mc_group=0):
        self.ident = ident
        self.source = source
        self.dest = dest
        self.port = port
        self.tclass = tclass
        self.data = bytes(data)
        self.mcast = mcast
        self.mc_group = mc_group
        if mcast:
            self.tuser = s_tuser(tclass=tclass, mcast=1, mc_group=mc_group)
        else:
            self.tuser = s_tuser(adapter=dest, port=port, tclass=tclass)

    def stream(self):
        return (self.source, self.dest, self.port, self.tclass)

    def __repr__(self):
        return (f"packet {self.ident} {self.source}->{self.dest} port {self.port} "
                f"class {self.tclass} {len(self.data)} B")


class MeshEnv:
    """Adapters 0 and 1 joined link for link."""

    def __init__(self, dut, name, max_cycles):
        self.dut = dut
        self.name = name
        self.log = logging.getLogger(f"cocotb.{name}")
        self.log.setLevel(logging.INFO)
        self.rng = random.Random(name)

        # Reuse adapters that the previous test left running and clean, and reset them otherwise
        self.reused = SYSTEM_STATE["clean"]
        SYSTEM_STATE["clean"] = False

        # Hold resets and clocks low before the drivers first touch the bus, because the
        # checkers are only disabled by a reset that is already low at the first evaluation
        if not self.reused:
            for signal in (dut.clk, dut.pclk, dut.a_rst_n, dut.b_rst_n, dut.a_presetn,
                           dut.b_presetn):
                signal.value = Immediate(0)
        self.adapters = [Adapter(self, "a", 0), Adapter(self, "b", 1)]
        self.cycle = 0
        self.max_cycles = max_cycles
        self.rx_valid = [ALL_LINKS, ALL_LINKS]
        self.pcs_ok = [ALL_LINKS, ALL_LINKS]
        self.expected = collections.defaultdict(collections.deque)
        self.delivered = []
        self.errors = []
        self.sent = 0
        self.ident = 0
        self.first_beats = [collections.deque(), collections.deque()]
        self.cell_starts = []
        self.cell_ends = []
        self.link_cells = [[0] * LINKS, [0] * LINKS]
        self.tracing = False
        self.loss_allowed = False
        self.skipped = []
        self.crc_baseline = [[0] * LINKS, [0] * LINKS]

    # Start clocks and monitors
    async def start(self):
        dut = self.dut
        for adapter in self.adapters:
            adapter.m_tready.value = 1
            if not self.reused:
                adapter.rst_n.value = 0
                adapter.presetn.value = 0
                adapter.rx_valid.value = 0
                adapter.pcs_ok.value = 0
        if self.reused:
            self.drive_links()
        await Timer(1, "ns")

        Clock(dut.clk, CLK_PS, unit="ps").start()
        Clock(dut.pclk, PCLK_PS, unit="ps").start()
        cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, 10)

    async def monitor(self):
        """Count cycles, enforce the watchdog and record headers on every link."""
        clock_edge = RisingEdge(self.dut.clk)
        remaining = [[0] * LINKS, [0] * LINKS]
        while True:
            await clock_edge
            self.cycle += 1
            if self.cycle > self.max_cycles:
                raise WatchdogError(f"{self.name}: watchdog after {self.cycle} cycles")
            for side, adapter in enumerate(self.adapters):
                if self.tracing and adapter.s_tvalid.value and adapter.s_tready.value:
                    if not adapter.in_packet:
                        self.first_beats[side].append(self.cycle)
                    adapter.in_packet = not adapter.s_tlast.value
                left = remaining[side]
                for link in range(LINKS):
                    if left[link]:
                        left[link] -= 1
                        if not left[link]:
                            self.cell_ends.append((self.cycle, side, link))
                headers = adapter.tx_header.value.to_unsigned()
                if not headers:
                    continue
                words = adapter.tx_data.value.to_unsigned()
                for link in range(LINKS):
                    if headers >> link & 1:
                        cell = unpack_header(words >> (WORD_BITS * link) & WORD_MASK)
                        if cell.cell_type in (CELL_UNICAST, CELL_MCAST):
                            self.link_cells[side][link] += 1
                            left[link] = payload_words(cell.length)
                            if self.tracing:
                                self.cell_starts.append((self.cycle, side, link, cell))

    def drive_links(self):
        for side, adapter in enumerate(self.adapters):
            adapter.rx_valid.value = self.rx_valid[side]
            adapter.pcs_ok.value = self.pcs_ok[side]

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"{what} not reached within {limit} cycles")
            await self.cycles(16)

    # Bring both adapters up
    async def bring_up(self, fresh=False):
        if self.reused and not fresh:
            await self.wait_running()
            self.crc_baseline = [await self.crc_errors(side) for side in (0, 1)]
            self.log.info("adapters left running by the previous test, reused at cycle %d",
                          self.cycle)
            return
        if self.reused:
            await self.reset()
        for adapter in self.adapters:
            adapter.presetn.value = 1
        await self.cycles(10)
        for adapter in self.adapters:
            adapter.rst_n.value = 1
        self.drive_links()
        await self.cycles(20)
        self.log.info("writing tables")
        first = cocotb.start_soon(self.adapters[0].write_tables())
        await self.adapters[1].write_tables()
        await first
        for adapter in self.adapters:
            await adapter.write(regs.CSR_CONTROL, regs.CONTROL_ENABLE | regs.CONTROL_MESH)
        await self.wait_running()
        self.log.info("both adapters running with every link up at cycle %d", self.cycle)

    async def reset(self):
        """Reset both cores and APB sides of adapters that were left running."""
        for adapter in self.adapters:
            adapter.rst_n.value = 0
            adapter.presetn.value = 0
        await self.cycles(20)

    async def crc_errors(self, side):
        adapter = self.adapters[side]
        return [await adapter.read(regs.link_counter_address(link, 2)) for link in range(LINKS)]

    async def wait_running(self, links=ALL_LINKS, limit=20000):
        start = self.cycle
        for adapter in self.adapters:
            peer = 1 - adapter.adapter_id
            while True:
                status = await adapter.read(regs.CSR_STATUS)
                up = await adapter.read(regs.LINK_UP)
                rows = [await adapter.read(regs.reach_row_address(link, 0)) for link in range(LINKS)
                        if links >> link & 1]
                if status & regs.STATUS_RUNNING and up & links == links and all(
                        row >> peer & 1 for row in rows):
                    break
                if self.cycle - start > limit:
                    raise AssertionError(f"adapter {adapter.adapter_id}: status {status:#x} "
                                         f"LINK_UP {up:#x} reach rows {rows} after {limit} cycles")
                await self.cycles(50)

    # Offer and check packets
    def packet(self, source, dest, port, tclass, size):
        self.ident += 1
        data = self.rng.randbytes(size)
        return Packet(self.ident, source, dest, port, tclass, data)

    def multicast(self, source, dest, group, tclass, size):
        """Multicast packet from source, expected only at dest on the group's MC_PORT port."""
        self.ident += 1
        data = self.rng.randbytes(size)
        return Packet(self.ident, source, dest, mc_port_of(group), tclass, data, mcast=1,
                      mc_group=group)

    def send(self, packet):
        self.expected[packet.stream()].append(packet)
        self.sent += 1
        self.adapters[packet.source].send(packet)

    def on_delivery(self, sink, frame):
        dest = sink.adapter.adapter_id
        user = parse_m_tuser(frame.first_tuser)
        stream = (user["source"], dest, user["port"], user["tclass"])
        queue = self.expected.get(stream)
        record = (self.cycle, dest, frame)
        self.delivered.append(record)
        if not queue:
            self.errors.append(f"unexpected packet at adapter {dest}: tuser {user}, "
                               f"{len(frame.tdata)} B")
            return
        packet = queue[0]
        if bytes(frame.tdata) != packet.data:
            match = [p for p in queue if p.data == bytes(frame.tdata)]
            if match and self.loss_allowed:
                while queue[0] is not match[0]:
                    self.skipped.append(queue.popleft())
                queue.popleft()
            elif match:
                self.errors.append(f"{match[0]} delivered ahead of {packet}")
                queue.remove(match[0])
            else:
                self.errors.append(f"{packet}: got {len(frame.tdata)} B "
                                   f"{self.first_difference(packet.data, bytes(frame.tdata))}")
                queue.popleft()
            return
        queue.popleft()
        if user["error"] or user["mcast"] != packet.mcast or user["mc_group"] != packet.mc_group:
            self.errors.append(f"{packet}: tuser {user}")
        packet.delivered_cycle = self.cycle
        packet.first_cycle = frame.first_cycle

    @staticmethod
    def first_difference(want, got):
        for index, (a, b) in enumerate(zip(want, got)):
            if a != b:
                return f"first difference at byte {index}: sent {a:#04x} got {b:#04x}"
        return f"lengths {len(want)} sent, {len(got)} received"

    @property
    def lost(self):
        return self.skipped + [p for queue in self.expected.values() for p in queue]

    def outstanding(self):
        return sum(len(queue) for queue in self.expected.values())

    async def drain(self, limit):
        """Wait until every packet sent has been delivered or the limit passes."""
        start = self.cycle
        last = -1
        delivered = len(self.delivered)
        quiet_since = self.cycle
        while self.outstanding():
            if self.cycle - start > limit:
                break

            # Stop early where losses are allowed and nothing has arrived for a while
            if len(self.delivered) != delivered:
                delivered = len(self.delivered)
                quiet_since = self.cycle
            elif self.loss_allowed and self.cycle - quiet_since > QUIET_DRAIN_CYCLES:
                break
            count = self.outstanding()
            if count != last and (self.cycle - start) % 2000 < 64:
                self.log.info("cycle %d: %d packets outstanding", self.cycle, count)
                last = count
            await self.cycles(64)

    async def counters(self, adapter):
        names = {
            "RX_PACKETS": regs.PKT_IN_RX_PACKETS, "DROP_UNMAPPED": regs.PKT_IN_DROP_UNMAPPED,
            "DROP_DEPTH": regs.PKT_IN_DROP_DEPTH, "DROP_RESERVE": regs.PKT_IN_DROP_RESERVE,
            "CELLS_SENT": regs.ISCHED_CELLS_SENT, "CREDITS_ACCEPTED": regs.ISCHED_CREDITS_ACCEPTED,
            "CREDITS_IGNORED": regs.ISCHED_CREDITS_IGNORED, "DATA_CELLS": regs.SPRAY_DATA_CELLS,
            "CTRL_CELLS": regs.SPRAY_CTRL_CELLS, "DROPPED_LINK_DOWN": regs.SPRAY_DROPPED_LINK_DOWN,
            "RELEASED": regs.REORDER_RELEASED, "DUPLICATES": regs.REORDER_DUPLICATES,
            "GAP_TIMEOUTS": regs.REORDER_GAP_TIMEOUTS, "TX_PACKETS": regs.EBUF_TX_PACKETS,
            "POISON_DROPS": regs.EBUF_POISON_DROPS, "ADMIT_DROPS": regs.EBUF_ADMIT_DROPS,
            "CREDITS_SENT": regs.ESCHED_CREDITS_SENT, "ADOPTIONS": regs.ESCHED_ADOPTIONS,
            "STATUS_SENT": regs.REQ_STATUS_SENT,
        }
        values = {}
        for name, address in names.items():
            values[name] = await self.adapters[adapter].read(address)
        crc = [await self.adapters[adapter].read(regs.link_counter_address(link, 2))
               for link in range(LINKS)]
        values["CRC_ERRORS"] = crc
        return values

    async def report_counters(self):
        for adapter in range(SYSTEM_SIZE):
            values = await self.counters(adapter)
            self.log.info("adapter %d counters: %s", adapter,
                          ", ".join(f"{name} {value}" for name, value in values.items()))

    async def finish(self, limit=20000):
        await self.drain(limit)
        missing = [] if self.loss_allowed else self.lost
        for adapter in self.adapters:
            sink = adapter.sink
            self.errors += sink.reset_errors + sink.tkeep_errors + sink.tuser_errors
        if missing or self.errors:
            await self.report_counters()
        for error in self.errors[:20]:
            self.log.error("%s", error)
        for packet in missing[:20]:
            self.log.error("not delivered: %s", packet)
        assert not self.errors, f"{len(self.errors)} delivery errors, first: {self.errors[0]}"
        assert not missing, f"{len(missing)} of {self.sent} packets not delivered"
        # Allow CRC errors only after a link cut, which can frame a partial cell
        for side in (0, 1):
            errors = [count - base for count, base in zip(await self.crc_errors(side),
                                                          self.crc_baseline[side])]
            assert self.loss_allowed or not any(errors), f"adapter {side} CRC_ERRORS {errors}"
        self.log.info("%d packets sent, %d delivered whole and in order by cycle %d", self.sent,
                      self.sent - len(self.lost), self.cycle)

        # Let the APB host close its last access before the test ends and its task is killed
        await self.cycles(20)
        SYSTEM_STATE["clean"] = True

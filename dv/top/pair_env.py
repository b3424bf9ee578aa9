"""Two-adapter testbench environment"""

import collections
import logging
import pathlib
import random
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import afa_regs as regs  # noqa: E402
from adapter_model import AdapterModel, Packet  # noqa: E402
from cell_codec import CELL_UNICAST, parse_m_tuser, s_tuser  # noqa: E402
from clos_fabric import ClosFabric  # noqa: E402
from delivery_scoreboard import Scoreboard  # noqa: E402
from system_config import SIZES, SystemConfig  # noqa: E402

CLK_PS = 2352
PCLK_PS = 4000
RTL_IDS = (0, 1)

# Links of the SIZE_SMALL build, which the test modules that import them run at
LINKS = 8
ALL_LINKS = (1 << LINKS) - 1

# Timers shortened from their defaults to keep bring-up short
FAST_TIMERS = {
    regs.CSR_LINK_UP_CYCLES: 300,
    regs.CSR_QUIET_CYCLES: 300,
}

# Timers that a test sets are given to the Python peers too
PEER_TIMERS = {
    regs.CSR_REFRESH_CYCLES: "refresh",
    regs.CSR_GAP_TIMEOUT: "gap_timeout",
    regs.CSR_OPEN_TIMEOUT: "open_timeout",
    regs.CSR_SKEW_HOLD: "skew_hold",
    regs.CSR_REACH_TIMEOUT: "reach_timeout",
}


class WatchdogError(Exception):
    pass


def size_of(dut):
    """Return the size set of the build, found from the width of its link ports."""
    links = len(dut.a_link_tx_ctrl)
    for size in SIZES.values():
        if size["links"] == links:
            return size
    raise AssertionError(f"no size set has {links} links")


class WideAxiStreamSink(AxiStreamSink):
    """AxiStreamSink that samples each wide signal once per beat instead of once per byte lane."""

    reset_n = None

    def flush(self):
        """Forget the frame in progress and every frame received so far."""
        self.drop_partial = True
        self.keep_errors.clear()
        self.clear()

    async def _run(self):
        frame = None
        self.active = False
        self.drop_partial = False
        bus = self.bus
        clock_edge = RisingEdge(self.clock)
        while True:
            pause_sample = bool(self.pause)
            await clock_edge
            # Drop a packet cut by a core reset, and take no beat during the reset
            in_reset = self.reset_n is not None and not self.reset_n.value
            if self.drop_partial or in_reset:
                frame = None
                self.drop_partial = False
            if not in_reset and bus.tready.value and bus.tvalid.value:
                if frame is None:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.sim_time_start = get_sim_time()
                    self.active = True
                keep = bus.tkeep.value.to_unsigned()
                lanes = keep.bit_length()
                if keep & (keep + 1):
                    self.keep_errors.append(f"tkeep {keep:#x} not contiguous from byte 0")
                frame.tdata.extend(bus.tdata.value.to_unsigned().to_bytes(self.byte_lanes,
                                                                          "little")[:lanes])
                frame.tuser.append(bus.tuser.value.to_unsigned())
                if bus.tlast.value:
                    frame.sim_time_end = get_sim_time()
                    self.queue_occupancy_bytes += len(frame.tdata)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    frame = None
            else:
                self.active = frame is not None
            paused = self.full() or pause_sample
            bus.tready.value = not paused


class RtlAdapter:
    """Handles of one afa_top instance."""

    def __init__(self, dut, prefix, adapter_id):
        logging.getLogger(f"cocotb.apb_host.{prefix}").setLevel(logging.WARNING)
        self.prefix = prefix
        self.adapter_id = adapter_id
        self.dut = dut
        self.rst_n = getattr(dut, f"{prefix}_rst_n")
        self.presetn = getattr(dut, f"{prefix}_presetn")
        self.tx_data = getattr(dut, f"{prefix}_link_tx_data")
        self.tx_ctrl = getattr(dut, f"{prefix}_link_tx_ctrl")
        self.tx_summary = getattr(dut, f"{prefix}_link_tx_summary")
        self.rx_data = getattr(dut, f"{prefix}_link_rx_data")
        self.rx_ctrl = getattr(dut, f"{prefix}_link_rx_ctrl")
        self.rx_valid = getattr(dut, f"{prefix}_link_rx_valid")
        self.pcs_ok = getattr(dut, f"{prefix}_link_pcs_ok")
        self.s_tvalid = getattr(dut, f"{prefix}_s_axis_tvalid")
        self.s_tready = getattr(dut, f"{prefix}_s_axis_tready")
        self.m_tvalid = getattr(dut, f"{prefix}_m_axis_tvalid")
        self.m_tready = getattr(dut, f"{prefix}_m_axis_tready")
        self.apb = ApbMaster(ApbBus.from_prefix(dut, prefix), dut.pclk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"{prefix}_s_axis"), dut.clk)
        self.sink = WideAxiStreamSink(AxiStreamBus.from_prefix(dut, f"{prefix}_m_axis"), dut.clk)
        self.sink.keep_errors = []
        self.sink.reset_n = self.rst_n
        self.source.log.setLevel(logging.WARNING)
        self.sink.log.setLevel(logging.WARNING)
        self.in_reset = True

    async def read(self, addr, error_expected=False):
        return await self.apb.read(addr, error_expected=error_expected)

    async def write(self, addr, value, error_expected=False):
        await self.apb.write(addr, value, error_expected=error_expected)


class PairEnv:
    """Two RTL adapters and Python peers joined by the Clos fabric model."""

    def __init__(self, dut, name, system_size=4, plane_count=2, seed=None, max_cycles=60000,
                 fabric_args=None, mc_groups=None, timers=None):
        self.dut = dut
        self.name = name
        size = size_of(dut)
        self.links = size["links"]
        self.all_links = (1 << self.links) - 1

        # Hold clocks and resets low before any driver touches the bus, because the checkers
        # are only disabled by a reset that is already low at the first evaluation
        for signal in (dut.clk, dut.pclk, dut.a_rst_n, dut.b_rst_n, dut.a_presetn,
                       dut.b_presetn):
            signal.value = Immediate(0)
        self.log = logging.getLogger(f"cocotb.{name}")
        self.log.setLevel(logging.INFO)
        self.config = SystemConfig(system_size=system_size, size=dict(size),
                                   plane_count=plane_count, mc_groups=mc_groups or {})
        for addr, value in (timers or {}).items():
            if addr in PEER_TIMERS:
                self.config.timers[PEER_TIMERS[addr]] = value
        self.rtl = [RtlAdapter(dut, "a", RTL_IDS[0]), RtlAdapter(dut, "b", RTL_IDS[1])]
        self.fabric = ClosFabric(self.config, seed=seed or f"{name}-fabric", rtl_adapters=RTL_IDS,
                                 **(fabric_args or {}))
        self.peers = {}
        for adapter in range(len(RTL_IDS), system_size):
            model = AdapterModel(adapter, self.config)
            self.fabric.attach(model)
            self.peers[adapter] = model
        self.scoreboard = Scoreboard(log=self.log.info)
        self.timers = dict(FAST_TIMERS)
        self.timers.update(timers or {})
        self.table_pause = 0
        self.now = 0
        self.max_cycles = max_cycles
        self.cycle_hooks = []
        self.ident = 0
        self.tx_seen = collections.defaultdict(set)
        self.first_header = {}
        self.last_word_to_rtl = []
        self.fabric.rtl_cell_listeners.append(self.on_rtl_cell)
        self.fabric.rtl_delivery_listeners.append(self.on_rtl_delivery)

    # Clocks, pump and watchdog
    async def start(self):
        dut = self.dut

        # Hold both resets before the first clock edge, so checkers never see random state
        for rtl in self.rtl:
            rtl.rst_n.value = 0
            rtl.presetn.value = 0
            rtl.m_tready.value = 1
            rtl.rx_data.value = 0
            rtl.rx_ctrl.value = 0
            rtl.rx_valid.value = 0
            rtl.pcs_ok.value = 0
        Clock(dut.clk, CLK_PS, unit="ps").start()
        self.pclk_clock = Clock(dut.pclk, PCLK_PS, unit="ps")
        self.pclk_clock.start()
        cocotb.start_soon(self.pump())
        cocotb.start_soon(self.collect())
        await ClockCycles(dut.clk, 8)

        # Drop beats sampled before the first reset edge, when flops still hold random values
        for rtl in self.rtl:
            rtl.sink.flush()

    async def set_pclk(self, period_ps):
        """Run pclk at another period from its next falling edge."""
        await FallingEdge(self.dut.pclk)
        self.pclk_clock.stop()
        self.pclk_clock = Clock(self.dut.pclk, period_ps, unit="ps")
        self.pclk_clock.start(start_high=False)

    async def pump(self):
        """Move every link word through the fabric model, once per core cycle."""
        clock_edge = RisingEdge(self.dut.clk)
        fabric = self.fabric
        links = self.links
        all_links = self.all_links
        while True:
            await clock_edge
            self.now += 1
            now = self.now
            if now > self.max_cycles:
                raise WatchdogError(f"{self.name}: watchdog expired after {now} cycles")
            for rtl in self.rtl:
                if rtl.in_reset:
                    continue
                summary = rtl.tx_summary.value.to_unsigned()
                idle = summary & all_links
                if idle == all_links:
                    fabric.rtl_idle(rtl.adapter_id, idle, summary >> links, now)
                else:
                    fabric.rtl_tx(rtl.adapter_id, rtl.tx_data.value.to_unsigned(),
                                  rtl.tx_ctrl.value.to_unsigned(), now)
            fabric.step(now)
            for rtl in self.rtl:
                words = fabric.rtl_words(rtl.adapter_id, now)
                if words is not None:
                    data, ctrl, valid, pcs = words
                    rtl.rx_data.value = data
                    rtl.rx_ctrl.value = ctrl
                    rtl.rx_valid.value = valid
                    rtl.pcs_ok.value = pcs
            for hook in self.cycle_hooks:
                hook(now)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # Monitors
    def on_rtl_cell(self, adapter, link, cell):
        if cell.cell_type != CELL_UNICAST:
            return
        key = (adapter, cell.dest, cell.tclass)
        seen = self.tx_seen[key]
        if cell.seq in seen:
            self.fabric.errors.append(f"cycle {self.now}: adapter {adapter} sent sequence "
                                      f"{cell.seq} twice to {cell.dest} class {cell.tclass}")
        seen.add(cell.seq)
        seen.discard((cell.seq - 8192) & 0xFFFF)
        if cell.sop:
            self.first_header.setdefault((adapter, cell.dest, cell.tclass, cell.payload[:16]),
                                         cell.meta["start"])

    def on_rtl_delivery(self, adapter, link, cell, now):
        if cell.is_data:
            self.last_word_to_rtl.append((adapter, cell.source, cell.tclass, now))

    async def collect(self):
        """Feed every output packet of both adapters and the peers to the scoreboard."""
        while True:
            await ClockCycles(self.dut.clk, 16)
            for rtl in self.rtl:
                while not rtl.sink.empty():
                    frame = rtl.sink.recv_nowait()
                    tuser = frame.tuser if isinstance(frame.tuser, int) else frame.tuser[-1]
                    first = frame.tuser if isinstance(frame.tuser, int) else frame.tuser[0]
                    fields = parse_m_tuser(first)
                    error = parse_m_tuser(tuser)["error"]
                    self.scoreboard.deliver(rtl.adapter_id, bytes(frame.tdata), fields["source"],
                                            fields["port"], fields["tclass"], fields["mcast"],
                                            fields["mc_group"], error, self.now)
            for adapter, model in self.peers.items():
                for item in model.delivered:
                    self.scoreboard.deliver(adapter, item.data, item.source, item.port,
                                            item.tclass, item.mcast, item.mc_group, item.error,
                                            item.time)
                model.delivered.clear()

    # Reset and bring-up
    def assert_core_reset(self, rtl):
        rtl.in_reset = True
        rtl.rst_n.value = 0

        # Discard the packet cut by the reset, which ends without tlast
        rtl.sink.drop_partial = True
        for port in self.fabric.rtl_ports[rtl.adapter_id]:
            port.rx_header = None
            port.rx_remaining = 0
            port.adapter_xoff = 0

    async def release_core_reset(self, rtl):
        rtl.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        rtl.in_reset = False

    async def reset_apb(self, rtl, cycles=4):
        """APB reset alone; an access in flight is abandoned and the bus returns to idle."""
        rtl.presetn.value = 0
        rtl.apb._run_coroutine_obj.cancel()
        rtl.apb.clear()
        rtl.apb.bus.psel.value = 0
        rtl.apb.bus.penable.value = 0
        rtl.apb.bus.pwrite.value = 0
        await ClockCycles(self.dut.pclk, cycles)
        rtl.presetn.value = 1
        rtl.apb._run_coroutine_obj = None
        rtl.apb._restart()
        await RisingEdge(self.dut.pclk)

    async def configure(self, rtl):
        config = self.config
        await rtl.write(regs.CSR_ADAPTER, rtl.adapter_id | config.system_size << 8)
        await rtl.write(regs.CSR_PLANES, config.plane_count | config.size["classes"] << 8)
        await rtl.write(regs.CSR_ACTIVE_LINKS, self.all_links)
        for addr, value in self.timers.items():
            await rtl.write(addr, value)
        for table, index, word in config.table_writes(rtl.adapter_id):
            await rtl.write(regs.TABLE_ADDRESS[table](index), word)
            if self.table_pause:
                await self.cycles(self.table_pause)

    async def enable(self, rtl):
        await rtl.write(regs.CSR_CONTROL, regs.CONTROL_ENABLE)

    async def wait_running(self, rtl, limit=20000):
        start = self.now
        while self.now - start < limit:
            status = await rtl.read(regs.CSR_STATUS)
            links = await rtl.read(regs.LINK_UP)
            if status & regs.STATUS_RUNNING and links & self.all_links == self.all_links:
                self.log.info(f"adapter {rtl.adapter_id} running at cycle {self.now}, "
                              f"links up {links:#x}")
                return
            await self.cycles(64)
        raise AssertionError(f"adapter {rtl.adapter_id} not running with every link up after "
                             f"{limit} cycles (STATUS {status:#x}, LINK_UP {links:#x})")

    async def bring_up(self):
        """Bring-up sequence: resets, mode registers, tables, enable, running and links up."""
        await self.start()
        for rtl in self.rtl:
            rtl.presetn.value = 1
        await self.cycles(4)
        for rtl in self.rtl:
            rtl.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        for rtl in self.rtl:
            rtl.in_reset = False
        self.log.info("resets released, configuring both adapters")
        await cocotb.triggers.gather(*(self.configure(rtl) for rtl in self.rtl))
        for rtl in self.rtl:
            await self.enable(rtl)
        await cocotb.triggers.gather(*(self.wait_running(rtl) for rtl in self.rtl))
        self.log.info(f"bring-up done at cycle {self.now}")

    # Traffic
    def rtl_of(self, adapter):
        return self.rtl[RTL_IDS.index(adapter)]

    def offer(self, packet, expect_drop=False):
        """Send a packet from its source adapter, RTL or model, and record what it owes."""
        self.ident += 1
        if packet.ident < 0:
            packet.ident = self.ident
        packet.time = self.now
        if packet.mcast:
            members = self.config.mc_groups.get(packet.mc_group, {})
            self.scoreboard.offer(packet, sorted(members), dict(members), expect_drop)
        else:
            self.scoreboard.offer(packet, [packet.dest], expect_drop=expect_drop)
        if packet.source in RTL_IDS:
            rtl = self.rtl_of(packet.source)
            first = s_tuser(adapter=packet.dest, port=packet.port, tclass=packet.tclass,
                            mcast=packet.mcast, mc_group=packet.mc_group)
            tuser = first
            if packet.abort:
                # The source takes tuser per byte and drives the value of a beat's last byte
                last_beat = (len(packet.data) - 1) % 256 + 1
                tuser = [first] * (len(packet.data) - last_beat) + [first | 1 << 31] * last_beat
            rtl.source.send_nowait(AxiStreamFrame(tdata=packet.data, tuser=tuser))
        else:
            self.peers[packet.source].offer(packet, self.now)

    def packet(self, source, dest, length, port=0, tclass=0, seed=None, **fields):
        rng = random.Random(seed if seed is not None else f"{self.name}-{self.ident}-{length}")
        data = bytes(rng.getrandbits(8) for _ in range(length))
        return Packet(data=data, dest=dest, port=port, tclass=tclass, source=source, **fields)

    async def wait_idle(self, limit=20000, quiet=None):
        """Wait until the sources are empty and nothing is owed, or, with quiet set, until
        nothing has been delivered for that many cycles, because lost packets stay owed."""
        start = self.now
        last_count = -1
        last_change = self.now
        while self.now - start < limit:
            busy = any(not rtl.source.idle() for rtl in self.rtl)
            if not busy and self.scoreboard.outstanding() == 0:
                return True
            if self.scoreboard.delivered != last_count:
                last_count = self.scoreboard.delivered
                last_change = self.now
            elif quiet is not None and not busy and self.now - last_change >= quiet:
                return False
            await self.cycles(128)
        return False

    async def counters(self, rtl):
        values = {}
        for name, addr in regs.COUNTERS.items():
            values[name] = await rtl.read(addr)
        values["crc_errors"] = 0
        for link in range(self.links):
            values["crc_errors"] += await rtl.read(regs.link_counter_address(link, 2))
        return values

    # End of test checks
    async def finish(self, allow_loss=False, expect_drops=0, uncounted_loss=False):
        board = self.scoreboard
        counts = {}
        for rtl in self.rtl:
            counts[rtl.adapter_id] = await self.counters(rtl)
            shown = {k: v for k, v in counts[rtl.adapter_id].items() if v}
            self.log.info(f"adapter {rtl.adapter_id} counters: {shown}")
        self.log.info(board.summary())
        self.log.info(f"fabric: {dict(self.fabric.stats)}")
        problems = list(self.fabric.errors) + list(board.errors)
        for rtl in self.rtl:
            problems += rtl.sink.keep_errors
        lost = board.lost()
        packet_drops = sum(c[name] for c in counts.values() for name in regs.PACKET_DROPS)
        loss_events = sum(c[name] for c in counts.values() for name in regs.LOSS_EVENTS)
        for adapter, model in self.peers.items():
            loss_events += model.counters["gap_timeouts"] + model.counters["open_timeouts"]
            loss_events += model.counters["dropped_cells"]
            loss_events += model.counters["reset_rx_discards"] + model.counters["reset_tx_discards"]
        loss_events += self.fabric.stats["cells_dropped"] + self.fabric.stats["cells_corrupted"]
        loss_events += self.fabric.stats["cells_lost_link_down"]
        for key, packet in lost[:12]:
            self.log.info(f"lost: packet {packet.ident} from {key[1]} to {key[0]} port {key[2]} "
                          f"class {key[3]} mcast {key[4]}, {len(packet.data)} bytes, offered at "
                          f"cycle {packet.time}")
        if lost and not allow_loss:
            problems.append(f"{len(lost)} packets never delivered, first from source "
                            f"{lost[0][1].source} to {lost[0][0][0]} ident {lost[0][1].ident}")
        if lost and allow_loss and loss_events == 0 and not uncounted_loss:
            problems.append(f"{len(lost)} packets lost with no counted drop or loss event")
        if packet_drops < expect_drops:
            problems.append(f"expected at least {expect_drops} counted packet drops, "
                            f"counters show {packet_drops}")
        for text in problems[:20]:
            self.log.error(text)
        assert not problems, f"{len(problems)} problems, first: {problems[0]}"
        return counts

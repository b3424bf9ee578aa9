"""Clocks, APB host, unit stand-ins and event drivers around the CSR testbench wrapper."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import Apb4Bus, ApbHost

UNITS = 10
WATCHDOG_CYCLES = 200_000
CLK_PS = 2352
PCLK_PS = 10_000


def unsigned(signal):
    value = signal.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class UnitStub:
    """Answers one register window after a chosen delay, or never when silent."""

    def __init__(self, window, rng):
        self.window = window
        self.rng = rng
        self.memory = {}
        self.delay = (0, 6)
        self.silent = False
        self.reset_after_ack = None
        self.reads = []
        self.writes = []
        self.request_cycles = []

    def value(self, addr):
        return self.memory.get(addr, (self.window << 24) | addr)


class CsrEnv:
    def __init__(self, dut, seed, pclk_ps=PCLK_PS):
        self.dut = dut
        self.pclk_ps = pclk_ps
        self.rng = random.Random(seed)
        self.units = [UnitStub(window, self.rng) for window in range(1, UNITS + 1)]
        self.core_cycle = 0
        self.errors = []
        self.events = 0
        self.inject_pulses = []
        self.enable_cycle = None
        self.running_cycle = None
        self.reset_edge = None
        self.pready_at_reset = None
        self.apb = None

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
        cocotb.start_soon(Clock(dut.pclk, self.pclk_ps, unit="ps").start())
        dut.rst_n.value = 0
        dut.presetn.value = 0
        dut.unit_ack.value = 0
        dut.unit_rdata.value = 0
        dut.unit_events.value = 0
        self.apb = ApbHost(Apb4Bus.from_prefix(dut, None), dut.pclk)
        self.apb.return_int = True
        for _ in range(4):
            await RisingEdge(dut.pclk)
        dut.presetn.value = 1
        for _ in range(2):
            await RisingEdge(dut.pclk)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.core_loop())
        for _ in range(4):
            await RisingEdge(dut.pclk)

    # Core-clock loop: unit windows, event pulses and observation of cfg pulses
    async def core_loop(self):
        dut = self.dut
        pending = [None] * UNITS     # (remaining delay) per window while a request is served
        acked = [False] * UNITS
        ack_value = 0
        rdata_value = 0
        while True:
            await RisingEdge(dut.clk)
            if self.reset_edge == self.core_cycle + 1:
                dut.rst_n.value = 0
            dut.unit_ack.value = ack_value
            dut.unit_rdata.value = rdata_value
            dut.unit_events.value = self.events
            self.events = 0
            await ReadOnly()
            self.core_cycle += 1
            if self.core_cycle > WATCHDOG_CYCLES:
                raise RuntimeError("watchdog: test ran past its cycle limit")
            if self.reset_edge is not None and self.core_cycle == self.reset_edge + 1:
                self.pready_at_reset = int(dut.pready.value)
            if dut.inject_arm.value:
                self.inject_pulses.append(self.core_cycle)
            if dut.cfg_enable.value and self.enable_cycle is None:
                self.enable_cycle = self.core_cycle
            if dut.cfg_running.value and self.running_cycle is None:
                self.running_cycle = self.core_cycle
            request = dut.unit_req.value.to_unsigned()
            if bin(request).count("1") > 1:
                self.errors.append(f"cycle {self.core_cycle}: several unit requests 0x{request:x}")
            ack_value = 0
            rdata_value = 0
            for index, unit in enumerate(self.units):
                active = request >> index & 1
                if not active:
                    pending[index] = None
                    acked[index] = False
                    continue
                unit.request_cycles.append(self.core_cycle)
                if acked[index]:
                    continue
                if pending[index] is None:
                    pending[index] = self.rng.randint(*unit.delay)
                if unit.silent:
                    continue
                if pending[index] > 0:
                    pending[index] -= 1
                    continue
                write = dut.unit_write.value.to_unsigned() >> index & 1
                addr = (dut.unit_addr.value.to_unsigned() >> (16 * index)) & 0xFFFF
                wdata = (dut.unit_wdata.value.to_unsigned() >> (32 * index)) & 0xFFFFFFFF
                if write:
                    unit.memory[addr] = wdata
                    unit.writes.append((addr, wdata))
                else:
                    unit.reads.append(addr)
                    rdata_value |= unit.value(addr) << (32 * index)
                ack_value |= 1 << index
                acked[index] = True

                # Schedule a core reset, counted from the edge that raises the bridge acknowledge
                if unit.reset_after_ack is not None:
                    self.reset_edge = self.core_cycle + 2 + unit.reset_after_ack
                    unit.reset_after_ack = None

    def pulse_events(self, value):
        self.events |= value

    # APB access by hand, used around resets where a transfer may never complete
    async def apb_start(self, write, addr, data=0, strb=0xF):
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.paddr.value = addr
        dut.pwrite.value = int(write)
        dut.pwdata.value = data
        dut.pstrb.value = strb if write else 0
        await RisingEdge(dut.pclk)
        dut.penable.value = 1

    async def apb_finish(self, limit=2000):
        dut = self.dut
        for _ in range(limit):
            await ReadOnly()
            if dut.pready.value:
                result = (dut.prdata.value.to_unsigned(), bool(dut.pslverr.value))
                await RisingEdge(dut.pclk)
                self.apb_idle()
                return result
            await RisingEdge(dut.pclk)
        raise RuntimeError("APB access not completed")

    def apb_idle(self):
        dut = self.dut
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.pstrb.value = 0

    async def apb_access(self, write, addr, data=0, strb=0xF):
        await self.apb_start(write, addr, data, strb)
        return await self.apb_finish()

    async def core_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def apb_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.pclk)

    def check_errors(self):
        assert not self.errors, "\n".join(self.errors[:10])

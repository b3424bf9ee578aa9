"""Unit tests of the status request unit."""

import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

VOQS = 128
GROUPS = VOQS // 8
ADAPTER = 9
SESSION = 0x37
GROUP_TABLE = 0x1000
STATUS_SENT = 0x000
PRIORITY_SENT = 0x001
WATCHDOG_CYCLES = 40_000
LATENCY = 16
MASK24 = (1 << 24) - 1


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


class ReqEnv:
    def __init__(self, dut, seed, refresh):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.refresh = refresh
        self.cycle = 0
        self.enqueued = [[(0, 0)] for _ in range(VOQS)]
        self.credit = [[(0, 0)] for _ in range(VOQS)]
        self.group_dest = [g + 1 for g in range(GROUPS)]
        self.group_valid = [True] * GROUPS
        self.reachable = (1 << 256) - 1
        self.running = 1
        self.ready_probability = 1.0
        self.cells = []
        self.errors = []
        self.pending_enqueue = []
        self.pending_credit = []
        self.reg_request = None
        self.reg_result = None
        self.in_reset = False

    async def program_groups(self):
        for g in range(GROUPS):
            value = int(self.group_valid[g]) | (self.group_dest[g] << 1) | ((100 + 8 * g) << 9)
            await self.reg_access(GROUP_TABLE + g, True, value)

    async def core_reset(self, cycles=4):
        """Reset the core in mid-traffic, checking that nothing is offered meanwhile."""
        dut = self.dut
        dut.rst_n.value = 0
        self.pending_enqueue.clear()
        self.pending_credit.clear()
        await FallingEdge(dut.clk)
        self.in_reset = True
        await self.wait_cycles(cycles)
        self.enqueued = [[(self.cycle, 0)] for _ in range(VOQS)]
        self.credit = [[(self.cycle, 0)] for _ in range(VOQS)]
        self.cells.clear()
        dut.rst_n.value = 1
        self.in_reset = False

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.adapter_id.value = ADAPTER
        dut.session.value = SESSION
        dut.refresh_cycles.value = self.refresh
        dut.running.value = 0
        for name in ("qevt_valid", "qevt_mcast", "cevt_valid", "cevt_flushed", "reg_req"):
            getattr(dut, name).value = 0
        dut.reachable.value = self.reachable
        dut.status_ready.value = 1
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.loop())
        self.log.info("programming the group table")
        await self.program_groups()
        for g in range(GROUPS):
            value = await self.reg_access(GROUP_TABLE + g)
            assert field(value, 1, 8) == self.group_dest[g], f"GROUP[{g}] reads {value:#x}"

    async def wait_cycles(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def reg_access(self, addr, write=False, data=0):
        self.reg_request = (addr, write, data)
        self.reg_result = None
        for _ in range(100):
            await FallingEdge(self.dut.clk)
            if self.reg_result is not None:
                return self.reg_result
        raise AssertionError(f"register {addr:#x} never acknowledged")

    def enqueue(self, voq, units=4):
        self.pending_enqueue.append((voq, units))

    def give_credit(self, voq, value):
        self.pending_credit.append((voq, value))

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError("watchdog: test ran past its cycle limit")
            if self.in_reset:
                if int(dut.status_valid.value):
                    self.error("status offered during reset")
                dut.qevt_valid.value = 0
                dut.cevt_valid.value = 0
                dut.reg_req.value = 0
                continue
            ready = int(self.rng.random() < self.ready_probability)
            dut.status_ready.value = ready
            if int(dut.status_valid.value) and ready:
                self.check_cell(int(dut.status_header.value), int(dut.status_payload.value))
            if self.reg_request is not None and int(dut.reg_ack.value):
                self.reg_result = int(dut.reg_rdata.value)
                self.reg_request = None
                dut.reg_req.value = 0
            elif self.reg_request is not None:
                addr, write, data = self.reg_request
                dut.reg_req.value = 1
                dut.reg_write.value = int(write)
                dut.reg_addr.value = addr
                dut.reg_wdata.value = data
            dut.running.value = self.running
            dut.reachable.value = self.reachable
            dut.qevt_valid.value = 0
            if self.pending_enqueue:
                voq, units = self.pending_enqueue.pop(0)
                value = (self.enqueued[voq][-1][1] + units) & MASK24
                self.enqueued[voq].append((self.cycle + 1, value))
                dut.qevt_valid.value = 1
                dut.qevt_voq.value = voq
                dut.qevt_enqueued.value = value
            dut.cevt_valid.value = 0
            if self.pending_credit:
                voq, value = self.pending_credit.pop(0)
                self.credit[voq].append((self.cycle + 1, value))
                dut.cevt_valid.value = 1
                dut.cevt_voq.value = voq
                dut.cevt_credit.value = value

    @staticmethod
    def held_within(history, value, start, end):
        """True if the count held value at some cycle in [start, end]."""
        for i, (since, held) in enumerate(history):
            until = history[i + 1][0] if i + 1 < len(history) else end + 1
            if held == value and since <= end and until > start:
                return True
        return False

    def check_cell(self, header, payload):
        cycle = self.cycle
        group = field(payload, 11, 11) // 8
        self.cells.append((cycle, group, payload))
        checks = {
            "cell_type": (field(header, 125, 3), 3),
            "source": (field(header, 117, 8), ADAPTER),
            "epoch": (field(header, 84, 1), SESSION & 1),
            "length": (field(header, 70, 9), 64),
            "crc32": (field(header, 16, 32), zlib.crc32(payload.to_bytes(64, "little"))),
            "first_flow": (field(payload, 0, 11), 100 + 8 * group),
            "session": (field(payload, 22, 8), SESSION),
            "reserved": (payload >> 416, 0),
        }
        if group < GROUPS:
            checks["dest"] = (field(header, 104, 13), self.group_dest[group])
        for name, (got, want) in checks.items():
            if got != want:
                self.error(f"status for group {group}: {name} {got:#x}, expected {want:#x}")
        if not self.running or not self.group_valid[group]:
            self.error(f"status for group {group} while it must not be sent")
        if not (self.reachable >> self.group_dest[group]) & 1:
            self.error(f"status for group {group} to an unreachable destination")
        for i in range(8):
            voq = 8 * group + i
            e = field(payload, 32 + 48 * i, 24)
            c = field(payload, 32 + 48 * i + 24, 24)
            if not self.held_within(self.enqueued[voq], e, cycle - LATENCY, cycle):
                self.error(f"status E of VOQ {voq} is {e}, never held recently")
            if not self.held_within(self.credit[voq], c, cycle - LATENCY, cycle):
                self.error(f"status C of VOQ {voq} is {c}, never held recently")

    def cells_of(self, group):
        return [c for c, g, _ in self.cells if g == group]

    def check(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


@cocotb.test()
async def status_content(dut):
    """Status cells carry the group's E and C, the session and a zlib CRC-32."""
    env = ReqEnv(dut, "status-content", 425)
    env.group_valid[5] = False
    await env.start()
    env.running = 1
    rng = env.rng
    env.ready_probability = 0.7
    for step in range(1200):
        voq = rng.randrange(VOQS)
        if rng.random() < 0.5:
            env.enqueue(voq, rng.randint(1, 4))
        else:
            env.give_credit(voq, (env.credit[voq][-1][1] + rng.randint(1, 40)) & MASK24)
        if step % 300 == 0:
            env.log.info(f"{len(env.cells)} status cells so far")
        await env.wait_cycles(1)
    env.ready_probability = 1.0
    await env.wait_cycles(2 * 425)
    env.log.info(f"{len(env.cells)} status cells checked")
    for g in range(GROUPS):
        if g == 5:
            assert not env.cells_of(g)
            continue
        last = [p for _, grp, p in env.cells if grp == g][-1]
        for i in range(8):
            voq = 8 * g + i
            assert field(last, 32 + 48 * i, 24) == env.enqueued[voq][-1][1]
            assert field(last, 56 + 48 * i, 24) == env.credit[voq][-1][1]
    assert await env.reg_access(STATUS_SENT) == len(env.cells)
    env.check()


@cocotb.test()
async def refresh_under_load(dut):
    """Under an enqueue every cycle, every group is refreshed within REFRESH_CYCLES."""
    refresh = 425
    env = ReqEnv(dut, "refresh-load", refresh)
    await env.start()
    await env.wait_cycles(refresh)
    start = env.cycle
    for step in range(5 * refresh):
        env.enqueue(env.rng.randrange(VOQS))
        await env.wait_cycles(1)
    end = env.cycle
    worst = 0
    for g in range(GROUPS):
        times = [c for c in env.cells_of(g) if start <= c <= end]
        assert len(times) >= 4, f"group {g} sent {len(times)} times in five periods"
        worst = max([worst] + [b - a for a, b in zip(times, times[1:])])
    env.log.info(f"longest refresh interval {worst} cycles for REFRESH_CYCLES {refresh}")
    assert worst <= refresh
    env.check()


@cocotb.test()
async def priority_queue(dut):
    """An idle VOQ that becomes backlogged is sent at once, once per group and period."""
    refresh = 2000
    env = ReqEnv(dut, "priority", refresh)
    await env.start()
    await env.wait_cycles(refresh + 50)
    baseline = await env.reg_access(PRIORITY_SENT)
    before = len(env.cells_of(2))
    env.enqueue(17)
    await env.wait_cycles(12)
    assert len(env.cells_of(2)) == before + 1, "no prompt status after the VOQ became backlogged"
    assert await env.reg_access(PRIORITY_SENT) == baseline + 1
    env.log.info("a second VOQ of the group in the same period is left to the scanner")
    env.enqueue(18)
    await env.wait_cycles(20)
    assert await env.reg_access(PRIORITY_SENT) == baseline + 1
    env.give_credit(17, 4)
    env.give_credit(18, 4)
    await env.wait_cycles(2 * refresh + 20)
    sent = len(env.cells_of(2))
    env.enqueue(17)
    await env.wait_cycles(12)
    assert len(env.cells_of(2)) == sent + 1, "idle VOQ in a new period not sent at once"
    assert await env.reg_access(PRIORITY_SENT) == baseline + 2
    env.check()


@cocotb.test()
async def unreachable_and_stopped(dut):
    """Nothing is sent while stopped or toward an unreachable destination."""
    refresh = 300
    env = ReqEnv(dut, "stopped", refresh)
    await env.start()
    env.running = 0
    for voq in range(0, VOQS, 5):
        env.enqueue(voq)
    await env.wait_cycles(2 * refresh)
    assert not env.cells, "status sent while not running"
    env.reachable &= ~(1 << env.group_dest[3])
    env.running = 1
    await env.wait_cycles(2 * refresh)
    assert not env.cells_of(3)
    assert env.cells_of(4)
    env.reachable = (1 << 256) - 1
    await env.wait_cycles(refresh + 20)
    assert env.cells_of(3), "group not sent once reachable again"
    env.check()


@cocotb.test()
async def reset_in_traffic(dut):
    """A core reset in mid-traffic clears the tables, and status resumes once reprogrammed."""
    refresh = 200
    env = ReqEnv(dut, "reset-in-traffic", refresh)
    await env.start()
    for step in range(300):
        env.enqueue(env.rng.randrange(VOQS))
        await env.wait_cycles(1)
    env.log.info(f"core reset after {len(env.cells)} status cells")
    await env.core_reset()
    assert await env.reg_access(STATUS_SENT) == 0
    assert await env.reg_access(GROUP_TABLE + 4) == 0, "group table survived the reset"
    await env.program_groups()
    for voq in range(0, VOQS, 3):
        env.enqueue(voq)
    await env.wait_cycles(2 * refresh)
    env.log.info(f"{len(env.cells)} status cells after reset")
    for g in range(GROUPS):
        assert env.cells_of(g), f"group {g} not sent after reset"
    assert await env.reg_access(STATUS_SENT) == len(env.cells)
    env.check()

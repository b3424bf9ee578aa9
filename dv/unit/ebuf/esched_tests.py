"""Egress credit scheduler unit tests."""

import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from esched_scoreboard import ShaperScoreboard

CELL_STATUS = 3
CELL_CREDIT = 4
COUNT_MASK = (1 << 24) - 1
CREDIT_UNITS = 32
WATCHDOG_CYCLES = 100_000

# WIN_ESCHED word offsets
IDLE_BUDGET = 0x000
RESEND_WAIT = 0x002
CREDITS_SENT = 0x010
CREDIT_CELLS = 0x011
RESENDS = 0x012
ADOPTIONS = 0x013
IDLE_TOTAL = 0x014
IDLE_PEAK = 0x015
BUDGET_CUTS = 0x016
CREDIT_DROPS = 0x017
FLOW = 0x1000
SHAPER_RATE = 0x2000

ADAPTER_ID = 7
SESSION = 0x35
REFRESH = 425
TICK = (REFRESH + 1) // 2
STEP = (REFRESH + 7) // 8
RESEND_WAIT_DEFAULT = 72
MAX_PKT_UNITS = 144


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def status_header(source):
    return CELL_STATUS << 125 | (source & 0xFF) << 117 | 64 << 70


def status_payload(first_flow, session, entries, first_voq=0):
    value = first_flow | first_voq << 11 | session << 22
    for index, (enqueued, credit) in enumerate(entries):
        base = 32 + 48 * index
        value |= (enqueued & COUNT_MASK) << base | (credit & COUNT_MASK) << (base + 24)
    return value


class EschedEnv:
    """Status source, credit monitor and register access around the scheduler."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.cells = []
        self.ready_probability = 1.0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.running.value = 0
        dut.adapter_id.value = ADAPTER_ID
        dut.session.value = SESSION
        dut.refresh_cycles.value = REFRESH
        dut.status_valid.value = 0
        dut.credit_ready.value = 1
        dut.port_full.value = 0
        dut.out_beat.value = 0
        dut.out_last.value = 0
        dut.out_keep.value = 0
        dut.out_user.value = 0
        dut.reachable.value = (1 << 256) - 1
        dut.reg_req.value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.count_cycles())
        cocotb.start_soon(self.collect_credits())
        cocotb.start_soon(self.drive_ready())
        self.scoreboard = ShaperScoreboard(self, dut._log)
        await self.clocks(40)

    async def count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog: test hung"

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def drive_ready(self):
        while True:
            self.dut.credit_ready.value = int(self.rng.random() < self.ready_probability)
            await RisingEdge(self.dut.clk)

    async def collect_credits(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not (int(dut.credit_valid.value) and int(dut.credit_ready.value)):
                continue
            header = int(dut.credit_header.value)
            payload = int(dut.credit_payload.value)
            data = payload.to_bytes(64, "little")
            assert field(header, 125, 3) == CELL_CREDIT, "not a credit cell"
            assert field(header, 117, 8) == ADAPTER_ID, "wrong source adapter"
            assert field(header, 84, 1) == SESSION & 1, "wrong epoch"
            assert field(header, 70, 9) == 64, "wrong length"
            assert field(header, 16, 32) == zlib.crc32(data), "payload CRC-32 wrong"
            valid = field(payload, 8, 8)
            entries = []
            for index in range(8):
                if valid >> index & 1:
                    base = 32 + 40 * index
                    entries.append((field(payload, base, 11), field(payload, base + 16, 24)))
            self.cells.append({"dest": field(header, 104, 13), "session": field(payload, 0, 8),
                               "entries": entries, "cycle": self.cycle})

    async def send_status(self, source, first_flow, session, entries):
        dut = self.dut
        dut.status_valid.value = 1
        dut.status_header.value = status_header(source)
        dut.status_payload.value = status_payload(first_flow, session, entries)
        while True:
            await ReadOnly()
            accepted = int(dut.status_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
        dut.status_valid.value = 0

    async def reg_access(self, addr, value=None):
        dut = self.dut
        dut.reg_req.value = 1
        dut.reg_write.value = int(value is not None)
        dut.reg_addr.value = addr
        dut.reg_wdata.value = value or 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.reg_ack.value):
                break
        result = int(dut.reg_rdata.value)
        await RisingEdge(dut.clk)
        dut.reg_req.value = 0
        return result

    async def add_flow(self, flow, source, voq, port, tclass):
        value = 1 | source << 1 | voq << 9 | port << 20 | tclass << 25
        await self.reg_access(FLOW + flow, value)
        assert await self.reg_access(FLOW + flow) == value, "FLOW read back differs"

    def grants(self, voq):
        """Every G sent for a VOQ, in order."""
        return [(cell["cycle"], g) for cell in self.cells for v, g in cell["entries"] if v == voq]

    async def learn_round_trip(self, source, session, cycles):
        """Show the scheduler one credit of a spare flow of source acknowledged after cycles.

        The flow is 40 (VOQ 400, port 0). The adapter is stopped again afterwards, which empties
        the shapers, so a test starts its own grants from a known point.
        """
        await self.add_flow(40, source, 400, 0, 0)
        await self.send_status(source, 40, session, [(9032, 9000)] + [(0, 0)] * 7)
        self.dut.running.value = 1
        while not self.grants(400):
            await self.clocks(1)
        sent_at = self.grants(400)[0][0]
        await self.clocks(sent_at + cycles - self.cycle)
        await self.send_status(source, 40, session, [(9032, 9032)] + [(0, 0)] * 7)
        self.dut.running.value = 0
        await self.clocks(10)
        self.dut._log.info("round trip of %d cycles shown for source %d", cycles, source)


@cocotb.test()
async def adoption_and_grants(dut):
    """A first status adopts R and G, grants follow only once running, and stop at R."""
    env = EschedEnv(dut, "adopt-grant")
    await env.start()
    for index in range(8):
        await env.add_flow(8 + index, 3, 40 + index, 1, index)
    await env.reg_access(SHAPER_RATE + 1, 32768)
    entries = [(1000 + 64 * index, 1000) for index in range(8)]
    await env.send_status(3, 8, 0x21, entries)
    await env.clocks(300)
    assert not env.cells, "credit sent while not running"
    dut._log.info("no credit while not running")
    adoptions = await env.reg_access(ADOPTIONS)
    assert adoptions == 8, f"ADOPTIONS {adoptions}"

    dut.running.value = 1
    await env.clocks(1500)
    expected_total = 0
    for index in range(8):
        sent = [g for _, g in env.grants(40 + index)]
        want = [1000 + CREDIT_UNITS * (k + 1) for k in range(2 * index)]
        assert sent == want, f"VOQ {40 + index}: sent {sent}, want {want}"
        expected_total += 2 * index
    for cell in env.cells:
        assert cell["dest"] == 3 and cell["session"] == 0x21, "credit cell addressed wrongly"
    credits = await env.reg_access(CREDITS_SENT)
    cells = await env.reg_access(CREDIT_CELLS)
    dut._log.info("%d credits in %d cells", credits, cells)
    assert credits == expected_total
    assert cells == len(env.cells)

    # A second status with the same session adopts nothing and moves R only forward
    await env.send_status(3, 8, 0x21, [(1000 + 64 * i + 32, 1000 + 64 * i) for i in range(8)])
    await env.clocks(300)
    assert await env.reg_access(ADOPTIONS) == 8
    for index in range(8):
        assert env.grants(40 + index)[-1][1] == 1000 + 64 * index + 32


@cocotb.test()
async def grant_at_shaped_rate(dut):
    """A backlogged flow receives credits at the port's SHAPER_RATE."""
    env = EschedEnv(dut, "shaped-rate")
    await env.start()
    rate = 6554
    await env.add_flow(0, 5, 100, 0, 0)
    await env.reg_access(SHAPER_RATE + 0, rate)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)
    await env.send_status(5, 0, 0x11, [(500_000, 0)] + [(0, 0)] * 7)
    dut.running.value = 1
    await env.clocks(200)
    first = len(env.grants(100))
    window = 4000
    await env.clocks(window)
    count = len(env.grants(100)) - first
    expected = window * rate / 65536
    dut._log.info("%d credits in %d cycles, expected %.1f", count, window, expected)
    assert abs(count - expected) <= 3
    values = [g for _, g in env.grants(100)]
    assert all(b - a == CREDIT_UNITS for a, b in zip(values, values[1:])), "G not raised by 32"

    # A full output port earns nothing, apart from the credits it already held
    dut.port_full.value = 1
    await env.clocks(20)
    before = len(env.grants(100))
    await env.clocks(1000)
    stalled = len(env.grants(100)) - before
    dut.port_full.value = 0
    dut._log.info("%d credits in 1000 cycles with port_full set", stalled)
    assert stalled <= 2


@cocotb.test()
async def idle_budget_cuts(dut):
    """Grants past the idle budget are cut to R - G."""
    env = EschedEnv(dut, "idle-budget")
    await env.start()
    for index in range(4):
        await env.add_flow(16 + index, 9, 200 + index, 2, index)
    await env.reg_access(SHAPER_RATE + 2, 4096)
    await env.reg_access(IDLE_BUDGET, 400)
    await env.send_status(9, 16, 0x44, [(5000 + 8, 5000)] * 4 + [(0, 0)] * 4)
    dut.running.value = 1
    await env.clocks(600)
    final = sorted(env.grants(200 + i)[-1][1] - 5000 for i in range(4))
    dut._log.info("credit over the last status per flow: %s", final)
    assert final == [8, 8, 32, 32], "budget not applied: two flows of 168 units fit in 400"


@cocotb.test()
async def resend_after_lost_credit(dut):
    """A credit is resent only when a status older than a refresh period still lacks it."""
    env = EschedEnv(dut, "resend-lost")
    await env.start()
    await env.learn_round_trip(2, 0x50, 40)
    adopted = await env.reg_access(ADOPTIONS)
    await env.add_flow(24, 2, 300, 3, 1)
    await env.reg_access(SHAPER_RATE + 3, 20000)
    entries = [(7000 + 32, 7000)] + [(0, 0)] * 7
    await env.send_status(2, 24, 0x50, entries)
    dut.running.value = 1
    await env.clocks(100)
    assert [g for _, g in env.grants(300)] == [7032]
    sent_at = env.grants(300)[0][0]

    # A status that crossed the credit in flight
    await env.send_status(2, 24, 0x50, entries)
    await env.clocks(100)
    assert len(env.grants(300)) == 1, "resent a credit still in flight"
    assert await env.reg_access(RESENDS) == 0

    # The credit was lost: a status one and a half refresh periods later still shows the old C
    while env.cycle < sent_at + 3 * TICK + 50:
        await env.clocks(10)
    await env.send_status(2, 24, 0x50, entries)
    await env.clocks(100)
    sent = [g for _, g in env.grants(300)]
    dut._log.info("G sent: %s", sent)
    assert sent == [7032, 7032], "lost credit not resent"
    assert await env.reg_access(RESENDS) == 1

    # Once C shows the credit, nothing more is sent
    await env.clocks(REFRESH + 50)
    await env.send_status(2, 24, 0x50, [(7032, 7032)] + [(0, 0)] * 7)
    await env.clocks(100)
    assert len(env.grants(300)) == 2
    assert await env.reg_access(ADOPTIONS) == adopted + 1


@cocotb.test()
async def statuses_during_grants(dut):
    """Statuses from four sources keep arriving while grants flow: no resend, G ends at R."""
    env = EschedEnv(dut, "status-storm")
    await env.start()
    env.ready_probability = 0.8
    flows = {}
    for source in range(1, 5):
        for index in range(8):
            flow = 8 * source + index
            voq = 16 * source + index
            await env.add_flow(flow, source, voq, (source + index) % 4, index)
            flows[flow] = {"source": source, "voq": voq, "enqueued": 3000 * source}
    for port in range(4):
        await env.reg_access(SHAPER_RATE + port, 30000)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)
    dut.running.value = 1

    def credit_seen(voq, start):
        sent = env.grants(voq)
        return sent[-1][1] if sent else start

    # Raise E as the sources would and report the credit they have received
    for step in range(60):
        source = 1 + step % 4
        entries = []
        for index in range(8):
            flow = flows[8 * source + index]
            flow["enqueued"] += env.rng.choice((0, 32, 64, 100))
            entries.append((flow["enqueued"], credit_seen(flow["voq"], 3000 * source)))
        await env.send_status(source, 8 * source, 0x70, entries)
        await env.clocks(env.rng.randint(5, 40))
    await env.clocks(3000)
    for source in range(1, 5):
        entries = [(flows[8 * source + i]["enqueued"],
                    credit_seen(flows[8 * source + i]["voq"], 3000 * source)) for i in range(8)]
        await env.send_status(source, 8 * source, 0x70, entries)
    await env.clocks(2000)

    for flow in flows.values():
        sent = [g for _, g in env.grants(flow["voq"])]
        steps = [b - a for a, b in zip(sent, sent[1:])]
        assert all(0 < step <= CREDIT_UNITS for step in steps), f"VOQ {flow['voq']}: {steps}"
        start = 3000 * flow["source"]
        want = start + CREDIT_UNITS * -(-(flow["enqueued"] - start) // CREDIT_UNITS)
        assert sent and sent[-1] == want, f"VOQ {flow['voq']} ended at {sent[-1]}, want {want}"
    resends = await env.reg_access(RESENDS)
    adoptions = await env.reg_access(ADOPTIONS)
    dut._log.info("%d credit cells, %d resends, %d adoptions", len(env.cells), resends, adoptions)
    assert resends == 0, "credit resent without loss"
    assert adoptions == 32


@cocotb.test()
async def idle_budget_many_flows(dut):
    """Sixteen flows whose last grants fall in consecutive cycles stay within the idle budget."""
    env = EschedEnv(dut, "idle-many")
    await env.start()
    flows = list(range(32, 48))
    for index, flow in enumerate(flows):
        await env.add_flow(flow, 9, 200 + index, index % 4, index // 4)
    for port in range(4):
        await env.reg_access(SHAPER_RATE + port, 65535)
    budget = 400
    await env.reg_access(IDLE_BUDGET, budget)

    # Every flow asks for 8 units, so each full credit leaves 24 + 144 units of idle credit
    await env.send_status(9, 32, 0x44, [(5000 + 8, 5000)] * 8)
    await env.send_status(9, 40, 0x44, [(5000 + 8, 5000)] * 8)
    await env.clocks(20)
    dut.running.value = 1
    await env.clocks(200)

    # Check how many flows kept idle credit and that the sum never passed the budget
    cycles = sorted(env.grants(200 + i)[-1][0] for i in range(len(flows)))
    final = [env.grants(200 + i)[-1][1] - 5000 for i in range(len(flows))]
    dut._log.info("credit cells at cycles %s", cycles)
    dut._log.info("credit over the last status per flow: %s", final)
    per_flow = 24 + MAX_PKT_UNITS
    fits = budget // per_flow
    assert sorted(final) == [8] * (len(flows) - fits) + [32] * fits, \
        f"{final.count(32)} flows kept idle credit, {fits} fit in {budget}"
    total = await env.reg_access(IDLE_TOTAL)
    peak = await env.reg_access(IDLE_PEAK)
    cuts = await env.reg_access(BUDGET_CUTS)
    dut._log.info("IDLE_TOTAL %d, IDLE_PEAK %d, BUDGET_CUTS %d", total, peak, cuts)
    assert total == fits * per_flow
    assert peak <= budget, f"idle credit reached {peak} against a budget of {budget}"
    assert cuts == len(flows) - fits


@cocotb.test()
async def cell_queue_under_backpressure(dut):
    """Grants to sixteen sources in consecutive cycles fill the credit cell queue while the lane
    is held: no cell is lost or repeated, so each VOQ sees G rise one credit at a time to R."""
    env = EschedEnv(dut, "queue-backpressure")
    await env.start()
    credits = 40
    sources = list(range(16))
    for index, source in enumerate(sources):
        await env.add_flow(48 + index, source, 500 + index, index % 4, index // 4)
    for port in range(4):
        await env.reg_access(SHAPER_RATE + port, 65535)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)
    for index, source in enumerate(sources):
        await env.send_status(source, 48 + index, 0x60,
                              [(8000 + credits * CREDIT_UNITS, 8000)] + [(0, 0)] * 7)

    # Hold the lane in long and short stretches so the queue fills at several phases of the picks
    dut.running.value = 1
    for hold in (300, 40, 17, 9, 120, 5, 60):
        env.ready_probability = 0.0
        await env.clocks(hold)
        env.ready_probability = 1.0
        await env.clocks(env.rng.randint(3, 12))
        dut._log.info("lane held %d cycles, %d credit cells so far", hold, len(env.cells))
    env.ready_probability = 0.3
    await env.clocks(400)
    env.ready_probability = 1.0
    await env.clocks(1500)

    for index in range(len(sources)):
        sent = [g for _, g in env.grants(500 + index)]
        steps = {b - a for a, b in zip(sent, sent[1:])}
        assert sent and sent[0] == 8000 + CREDIT_UNITS, f"VOQ {500 + index} began at {sent[:1]}"
        assert steps <= {CREDIT_UNITS}, f"VOQ {500 + index}: G steps {sorted(steps)}"
        assert sent[-1] == 8000 + credits * CREDIT_UNITS, f"VOQ {500 + index} ended at {sent[-1]}"
    cells = await env.reg_access(CREDIT_CELLS)
    dut._log.info("%d credit cells for %d credits, CREDIT_CELLS %d", len(env.cells),
                  len(sources) * credits, cells)
    assert cells == len(env.cells)


@cocotb.test()
async def resend_limits(dut):
    """No resend for a credit sent less than a refresh period ago, always one after 1.5 periods."""
    env = EschedEnv(dut, "resend-limits")
    await env.start()
    await env.learn_round_trip(2, 0x50, 40)
    await env.add_flow(24, 2, 300, 3, 1)
    await env.reg_access(SHAPER_RATE + 3, 20000)
    entries = [(7000 + 32, 7000)] + [(0, 0)] * 7
    await env.send_status(2, 24, 0x50, entries)
    dut.running.value = 1
    await env.clocks(100)
    assert [g for _, g in env.grants(300)] == [7032]
    sent_at = env.grants(300)[0][0]

    # A status just short of one refresh period after the lost credit
    await env.clocks(sent_at + REFRESH - 20 - env.cycle)
    await env.send_status(2, 24, 0x50, entries)
    await env.clocks(20)
    assert len(env.grants(300)) == 1, "resent a credit sent less than a refresh period ago"

    # A status one and a half refresh periods after it
    await env.clocks(sent_at + 3 * TICK + 5 - env.cycle)
    await env.send_status(2, 24, 0x50, entries)
    await env.clocks(50)
    assert [g for _, g in env.grants(300)] == [7032, 7032], "lost credit not resent"
    assert await env.reg_access(RESENDS) == 1


@cocotb.test()
async def resend_after_two_lost_credits(dut):
    """The first of two lost credits is resent on its own age, not on the age of the second."""
    env = EschedEnv(dut, "resend-two-lost")
    await env.start()
    await env.learn_round_trip(2, 0x50, 40)
    await env.add_flow(24, 2, 300, 3, 1)
    await env.reg_access(SHAPER_RATE + 3, 218)
    entries = [(7000 + 64, 7000)] + [(0, 0)] * 7
    await env.send_status(2, 24, 0x50, entries)
    dut.running.value = 1
    while len(env.grants(300)) < 2:
        await env.clocks(10)
    (first, g1), (second, g2) = env.grants(300)
    dut._log.info("credits G %d at cycle %d and G %d at cycle %d, both lost", g1, first, g2, second)
    assert (g1, g2) == (7032, 7064)
    assert REFRESH // 2 + 10 < second - first < REFRESH, "the case needs grants 0.5 to 1 period apart"

    # Within a refresh period of the first credit nothing is resent
    await env.clocks(first + REFRESH - 20 - env.cycle)
    await env.send_status(2, 24, 0x50, entries)
    await env.clocks(20)
    assert len(env.grants(300)) == 2, "resent a credit sent less than a refresh period ago"

    # 1.5 periods after the first credit, still less than one after the second
    await env.clocks(first + 3 * TICK + 5 - env.cycle)
    assert env.cycle < second + REFRESH
    await env.send_status(2, 24, 0x50, entries)
    await env.clocks(50)
    sent = [g for _, g in env.grants(300)]
    dut._log.info("G sent: %s", sent)
    assert sent == [7032, 7064, 7064], "first lost credit not resent within the rule"
    assert await env.reg_access(RESENDS) == 1


@cocotb.test()
async def resend_wait_before_round_trip(dut):
    """With no round trip measured for its source, a credit counts as lost after RESEND_WAIT."""
    env = EschedEnv(dut, "resend-unmeasured")
    await env.start()
    default = await env.reg_access(RESEND_WAIT)
    assert default == RESEND_WAIT_DEFAULT, f"RESEND_WAIT resets to {default}"
    wait = 24
    await env.reg_access(RESEND_WAIT, wait)
    await env.add_flow(24, 2, 300, 3, 1)
    entries = [(7000 + 32, 7000)] + [(0, 0)] * 7
    await env.send_status(2, 24, 0x50, entries)
    dut.running.value = 1
    await env.clocks(100)
    assert [g for _, g in env.grants(300)] == [7032]
    sent_at = env.grants(300)[0][0]

    # One step short of the wait, measured from the grant, nothing is resent
    for offset in (REFRESH, 2 * REFRESH, (wait - 1) * STEP - 10):
        await env.clocks(sent_at + offset - env.cycle)
        await env.send_status(2, 24, 0x50, entries)
        await env.clocks(10)
        dut._log.info("status %d cycles after the credit, %d resends", offset,
                      len(env.grants(300)) - 1)
    assert len(env.grants(300)) == 1, "resent before RESEND_WAIT"

    # One step past it
    await env.clocks(sent_at + (wait + 1) * STEP + 10 - env.cycle)
    await env.send_status(2, 24, 0x50, entries)
    await env.clocks(50)
    assert [g for _, g in env.grants(300)] == [7032, 7032], "lost credit not resent"
    assert await env.reg_access(RESENDS) == 1


@cocotb.test()
async def resend_after_long_round_trip(dut):
    """With 1 us each way, statuses that cross the credit cause no resend; a later one does."""
    env = EschedEnv(dut, "resend-long-trip")
    await env.start()

    # Credit and status each spend one refresh period in the fabric, plus time to the next visit
    round_trip = 2 * REFRESH + 350
    await env.learn_round_trip(2, 0x50, round_trip)
    await env.add_flow(24, 2, 300, 3, 1)
    await env.reg_access(SHAPER_RATE + 3, 20000)
    entries = [(7000 + 32, 7000)] + [(0, 0)] * 7
    await env.send_status(2, 24, 0x50, entries)
    dut.running.value = 1
    await env.clocks(100)
    assert [g for _, g in env.grants(300)] == [7032]
    sent_at = env.grants(300)[0][0]

    # Statuses built before the credit arrived, up to one step short of the round trip
    for offset in (REFRESH, 3 * REFRESH // 2, 2 * REFRESH, round_trip - STEP - 10):
        await env.clocks(sent_at + offset - env.cycle)
        await env.send_status(2, 24, 0x50, entries)
        await env.clocks(10)
        dut._log.info("status %d cycles after the credit, %d resends", offset,
                      len(env.grants(300)) - 1)
    assert len(env.grants(300)) == 1, "resent a credit still within the measured round trip"

    # Two steps past the round trip the credit is lost
    await env.clocks(sent_at + round_trip + 2 * STEP + 10 - env.cycle)
    await env.send_status(2, 24, 0x50, entries)
    await env.clocks(50)
    assert [g for _, g in env.grants(300)] == [7032, 7032], "lost credit not resent"
    assert await env.reg_access(RESENDS) == 1


@cocotb.test()
async def grants_only_to_reachable_sources(dut):
    """No credit is granted toward an unreachable source, and a cell that finds its source gone
    is dropped without being sent and resent once the source is back."""
    env = EschedEnv(dut, "reachable-only")
    await env.start()
    everything = (1 << 256) - 1
    dut.reachable.value = everything & ~(1 << 2)
    await env.add_flow(24, 2, 300, 3, 1)
    await env.reg_access(SHAPER_RATE + 3, 20000)
    entries = [(7000 + 64, 7000)] + [(0, 0)] * 7
    await env.send_status(2, 24, 0x50, entries)
    dut.running.value = 1
    await env.clocks(400)
    assert env.grants(300) == [], "granted toward an unreachable source"
    assert await env.reg_access(CREDITS_SENT) == 0

    # Reachable again: the next status brings the two grants. Hold the lane so the second cell
    # waits behind the first, then take the source away before it can leave.
    env.ready_probability = 0.0
    await env.clocks(2)
    dut.reachable.value = everything
    await env.send_status(2, 24, 0x50, entries)
    for _ in range(50):
        if await env.reg_access(CREDITS_SENT) >= 2:
            break
    await env.clocks(20)
    dut.reachable.value = everything & ~(1 << 2)
    await env.clocks(20)
    dut.reachable.value = everything
    env.ready_probability = 1.0
    await env.clocks(50)
    sent = [g for _, g in env.grants(300)]
    drops = await env.reg_access(CREDIT_DROPS)
    dut._log.info("G sent %s, %d cells dropped", sent, drops)
    assert sent == [7032] and drops == 1, "the cell for the unreachable source was not dropped"

    # The source reports the first credit at once, and the second is resent a refresh period on
    await env.send_status(2, 24, 0x50, [(7064, 7032)] + [(0, 0)] * 7)
    await env.clocks(REFRESH // 2)
    await env.send_status(2, 24, 0x50, [(7064, 7032)] + [(0, 0)] * 7)
    await env.clocks(20)
    assert [g for _, g in env.grants(300)] == [7032], "resent within a refresh period"
    await env.clocks(REFRESH)
    await env.send_status(2, 24, 0x50, [(7064, 7032)] + [(0, 0)] * 7)
    await env.clocks(50)
    assert [g for _, g in env.grants(300)] == [7032, 7064], "dropped credit not resent"
    assert await env.reg_access(RESENDS) == 1


async def grant_rate_run(env, load):
    """Sixteen flows of one source on four ports at SHAPER_RATE 627, statuses once a period.

    Each group's status carries E raised by the units enqueued since the last one and the C the
    source has seen, which trails the grants by a round trip. Returns the units granted and the
    units requested after a settling time of 2,000 cycles, over 20,000 cycles.
    """
    rate = 627
    source = 4
    round_trip = 300
    for flow in range(16):
        await env.add_flow(flow, source, flow, flow % 4, flow // 4)
    for port in range(4):
        await env.reg_access(SHAPER_RATE + port, rate)
    env.dut.running.value = 1

    # Enqueue 1,024-byte packets round robin over the VOQs at the given share of the shapers
    per_cycle = load * 4 * rate * CREDIT_UNITS / 65536
    enqueued = [1000] * 16

    # Start an overloaded run with a backlog, so no flow waits on its first status
    if load > 1:
        enqueued = [1000 + 256] * 16
    state = {"owed": 0.0, "next": 0}

    def enqueue(cycles):
        state["owed"] += cycles * per_cycle
        while state["owed"] >= 16:
            state["owed"] -= 16
            enqueued[state["next"]] += 16
            state["next"] = (state["next"] + 1) % 16

    def credit_seen(voq):
        sent = [g for at, g in env.grants(voq) if at <= env.cycle - round_trip]
        return sent[-1] if sent else 1000

    def granted_total():
        return sum((env.grants(voq) or [(0, 1000)])[-1][1] - 1000 for voq in range(16))

    async def statuses():
        while True:
            for first in (0, 8):
                entries = [(enqueued[flow], credit_seen(flow)) for flow in range(first, first + 8)]
                await env.send_status(source, first, 0x21, entries)
            await env.clocks(REFRESH - 2)
            enqueue(REFRESH)

    cocotb.start_soon(statuses())
    await env.clocks(2000)
    granted_before = granted_total()
    requested_before = sum(enqueued)
    window = 20000
    for step in range(window // 1000):
        await env.clocks(1000)
        env.dut._log.info("cycle %d of %d, %d units granted", 1000 * (step + 1), window,
                          granted_total() - granted_before)
    return granted_total() - granted_before, sum(enqueued) - requested_before, window, rate


@cocotb.test()
async def grant_rate_backlogged_flows(dut):
    """Sixteen backlogged flows on four ports are granted at least 0.99 of the shaper rates."""
    env = EschedEnv(dut, "backlogged-rate")
    await env.start()
    granted, requested, window, rate = await grant_rate_run(env, 1.25)
    expected = 4 * window * rate / 65536 * CREDIT_UNITS
    cuts = await env.reg_access(BUDGET_CUTS)
    resends = await env.reg_access(RESENDS)
    dut._log.info("%d units granted in %d cycles against %.0f from the shapers, %d requested, "
                  "%d cuts, %d resends", granted, window, expected, requested, cuts, resends)
    assert granted >= 0.99 * expected, f"granted {granted / expected:.3f} of the shaper rate"
    assert granted <= expected + 4 * 2 * CREDIT_UNITS, "granted beyond the shaper rate"
    assert cuts == 0 and resends == 0


@cocotb.test()
async def grant_rate_follows_requests(dut):
    """At 0.95 of the shaper rates every unit requested once a period is granted in time."""
    env = EschedEnv(dut, "requested-rate")
    await env.start()
    granted, requested, window, rate = await grant_rate_run(env, 0.95)
    dut._log.info("%d units granted in %d cycles against %d requested", granted, window,
                  requested)
    assert granted >= 0.99 * requested, f"granted {granted / requested:.3f} of the requests"


@cocotb.test()
async def grants_reported_by_flow(dut):
    """Every grant is reported to the egress admission with its flow and units, so the units
    reported for a flow add up to the advance of G in its credit cells, cut grants included.
    Each flow's first status is reported as an adoption in the bank of its flow, and each FLOW
    write as a write."""
    env = EschedEnv(dut, "grant-report")
    await env.start()
    reported = {}
    adopted = {}
    cut = [0]
    writes = [0]
    flow_w = 11

    async def watch_reports():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.police_grant.value):
                flow = int(dut.police_grant_flow.value)
                units = int(dut.police_grant_units.value)
                assert 0 < units <= CREDIT_UNITS, f"grant of {units} units reported"
                reported[flow] = reported.get(flow, 0) + units
                cut[0] += units < CREDIT_UNITS
            lanes = int(dut.police_adopt.value)
            flows = int(dut.police_adopt_flow.value)
            for bank in range(8):
                if lanes >> bank & 1:
                    flow = flows >> (bank * flow_w) & ((1 << flow_w) - 1)
                    assert flow % 8 == bank, f"flow {flow} adopted in bank {bank}"
                    adopted[flow] = adopted.get(flow, 0) + 1
            writes[0] += int(dut.police_config.value)

    cocotb.start_soon(watch_reports())
    for index in range(4):
        await env.add_flow(16 + index, 9, 200 + index, 2, index)
    await env.add_flow(24, 5, 300, 2, 4)
    await env.reg_access(SHAPER_RATE + 2, 8192)
    await env.reg_access(IDLE_BUDGET, 400)
    await env.send_status(9, 16, 0x44, [(5000 + 8, 5000)] * 4 + [(0, 0)] * 4)
    await env.send_status(5, 24, 0x45, [(7000 + 100, 7000)] + [(0, 0)] * 7)
    dut.running.value = 1
    await env.clocks(1500)
    advance = {16 + i: env.grants(200 + i)[-1][1] - 5000 for i in range(4)}
    advance[24] = env.grants(300)[-1][1] - 7000
    dut._log.info("units reported by flow %s, G advanced %s, %d cut grants, adoptions %s",
                  reported, advance, cut[0], adopted)
    assert reported == advance, f"reported {reported}, credit cells show {advance}"
    assert cut[0] > 0, "no cut grant was reported"
    assert adopted == {flow: 1 for flow in advance}, f"adoptions reported {adopted}"
    assert writes[0] == 5, f"{writes[0]} FLOW writes reported"

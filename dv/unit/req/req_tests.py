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
FORFEIT_REQUESTS = 0x002
FORFEITS_DEFERRED = 0x003
WATCHDOG_CYCLES = 40_000
LATENCY = 16
MASK24 = (1 << 24) - 1


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


class ReqEnv:
    def __init__(self, dut, seed, refresh, idle_forfeit=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.refresh = refresh
        self.idle_forfeit = idle_forfeit
        self.answer_forfeits = True
        self.cycle = 0
        self.enqueued = [[(0, 0)] for _ in range(VOQS)]
        self.credit = [[(0, 0)] for _ in range(VOQS)]
        self.forfeited = [0] * VOQS
        self.reported = [[(0, 0)] for _ in range(VOQS)]
        self.requests = []
        self.pending_answer = []
        self.scheduled_enqueue = {}
        self.open_voq = None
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
        self.forfeited = [0] * VOQS
        self.reported = [[(self.cycle, 0)] for _ in range(VOQS)]
        self.requests.clear()
        self.pending_answer.clear()
        self.cells.clear()
        dut.rst_n.value = 1
        self.in_reset = False

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.adapter_id.value = ADAPTER
        dut.session.value = SESSION
        dut.refresh_cycles.value = self.refresh
        dut.idle_forfeit.value = self.idle_forfeit
        dut.running.value = 0
        for name in ("qevt_valid", "qevt_mcast", "cevt_valid", "cevt_flushed", "reg_req",
                     "cevt_forfeited"):
            getattr(dut, name).value = 0
        dut.qevt_eop.value = 1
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

    def enqueue(self, voq, units=4, eop=True):
        self.pending_enqueue.append((voq, units, eop))

    def enqueue_at(self, cycle, voq, units=1):
        """Drive an enqueue in the loop iteration of the given cycle."""
        assert cycle > self.cycle, f"cycle {cycle} already passed"
        self.scheduled_enqueue[cycle] = (voq, units, True)

    def give_credit(self, voq, value):
        self.pending_credit.append((voq, value, None))

    def report(self, voq, cycle):
        value = (self.enqueued[voq][-1][1] + self.forfeited[voq]) & MASK24
        self.reported[voq].append((cycle, value))

    def answer(self, voq, enqueued):
        """Apply a forfeit as afa_isched does, two cycles after the request."""
        credit = self.credit[voq][-1][1]
        usable = (credit - self.forfeited[voq]) & MASK24
        if 0 < (usable - enqueued) & MASK24 < (1 << 23):
            self.pending_answer.append((self.cycle + 2, voq, credit,
                                        (credit - enqueued) & MASK24))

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
            if int(dut.forfeit_valid.value):
                voq = int(dut.forfeit_voq.value)
                enqueued = int(dut.forfeit_enqueued.value)
                self.requests.append((self.cycle, voq, enqueued))
                self.check_request(voq, enqueued)
                self.log.info(f"cycle {self.cycle}: forfeit request VOQ {voq} beyond E {enqueued}")
                if self.answer_forfeits:
                    self.answer(voq, enqueued)
            dut.qevt_valid.value = 0
            event = self.scheduled_enqueue.pop(self.cycle, None)
            if event is None and self.pending_enqueue:
                event = self.pending_enqueue.pop(0)
            if event is not None:
                voq, units, eop = event
                value = (self.enqueued[voq][-1][1] + units) & MASK24
                self.enqueued[voq].append((self.cycle + 1, value))
                self.report(voq, self.cycle + 1)
                dut.qevt_valid.value = 1
                dut.qevt_voq.value = voq
                dut.qevt_enqueued.value = value
                dut.qevt_eop.value = int(eop)
                self.open_voq = None if eop else voq
            dut.cevt_valid.value = 0
            if self.pending_answer and self.pending_answer[0][0] <= self.cycle:
                _, voq, value, forfeited = self.pending_answer.pop(0)
                self.pending_credit.insert(0, (voq, value, forfeited))
            if self.pending_credit:
                voq, value, forfeited = self.pending_credit.pop(0)
                if forfeited is None:
                    forfeited = self.forfeited[voq]
                self.credit[voq].append((self.cycle + 1, value))
                if forfeited != self.forfeited[voq]:
                    self.forfeited[voq] = forfeited
                    self.report(voq, self.cycle + 1)
                dut.cevt_valid.value = 1
                dut.cevt_voq.value = voq
                dut.cevt_credit.value = value
                dut.cevt_forfeited.value = forfeited

    def check_request(self, voq, enqueued):
        """A forfeit names a quiet VOQ with no open packet and its E, below C - F.

        An enqueue that reaches afa_req after the decision, one cycle before the request is seen,
        does not stop it, because afa_isched cancels the forfeit.
        """
        history = [(cycle, value) for cycle, value in self.enqueued[voq] if cycle < self.cycle]
        if history[-1][1] != enqueued:
            self.error(f"forfeit of VOQ {voq} beyond E {enqueued}, E is {history[-1][1]}")
        if len(history) > 1 and history[-1][0] > self.cycle - self.refresh * self.idle_forfeit:
            self.error(f"forfeit of VOQ {voq} enqueued at cycle {history[-1][0]}")
        if self.open_voq == voq and len(history) == len(self.enqueued[voq]):
            self.error(f"forfeit of VOQ {voq} while its packet is open")
        usable = (self.credit[voq][-1][1] - self.forfeited[voq]) & MASK24
        if not 0 < (usable - enqueued) & MASK24 < (1 << 23):
            self.error(f"forfeit of VOQ {voq} with C - F {usable} not beyond E {enqueued}")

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
            if not self.held_within(self.reported[voq], e, cycle - LATENCY, cycle):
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
            assert field(last, 32 + 48 * i, 24) == env.reported[voq][-1][1]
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


def entry(payload, i):
    """(E, C) of entry i of a status payload."""
    return field(payload, 32 + 48 * i, 24), field(payload, 56 + 48 * i, 24)


def statuses_of(env, group):
    return [(cycle, payload) for cycle, g, payload in env.cells if g == group]


@cocotb.test()
async def dormancy_boundary(dut):
    """A VOQ forfeits at the visit where it has been quiet for IDLE_FORFEIT periods, not before."""
    refresh, periods = 200, 3
    env = ReqEnv(dut, "dormancy-boundary", refresh, idle_forfeit=periods)
    await env.start()
    voq, group = 17, 2

    # Give VOQ 17 one unit queued and a 32-unit credit, then leave it quiet
    await env.wait_cycles(refresh // 2)
    last = env.cycle + 5
    env.enqueue_at(last, voq, 1)
    await env.wait_cycles(8)
    env.give_credit(voq, 32)

    # One period short of the forfeit nothing is asked, at it the request carries E 1
    await env.wait_cycles(last + periods * refresh - env.cycle)
    assert not env.requests, f"forfeit asked early: {env.requests}"
    await env.wait_cycles(refresh + 4)
    assert [(v, e) for _, v, e in env.requests] == [(voq, 1)], f"requests {env.requests}"
    delay = env.requests[0][0] - last
    env.log.info(f"forfeit asked {delay} cycles after the last enqueue")
    assert periods * refresh < delay <= (periods + 1) * refresh + 3, f"forfeit after {delay}"

    # The next visit shows the flow settled, E + F equal to C
    await env.wait_cycles(refresh + 20)
    cycle, payload = statuses_of(env, group)[-1]
    assert cycle > env.requests[0][0], "no status after the forfeit"
    assert entry(payload, voq % 8) == (32, 32), f"status entry {entry(payload, voq % 8)}"
    assert await env.reg_access(FORFEIT_REQUESTS) == 1
    env.check()


@cocotb.test()
async def forfeit_races(dut):
    """An enqueue up to the decision keeps the credit, a credit after the forfeit is returned."""
    refresh, periods = 200, 2
    env = ReqEnv(dut, "forfeit-races", refresh, idle_forfeit=periods)
    await env.start()
    first, second = 17, 25

    # Leave 31 units of surplus on two VOQs of different groups and learn their forfeit times
    for voq in (first, second):
        env.enqueue(voq, 1)
        env.give_credit(voq, 32)
    await env.wait_cycles((periods + 2) * refresh)
    times = {v: c for c, v, _ in env.requests}
    assert set(times) == {first, second}, f"requests {env.requests}"

    # Deliver a credit that was in flight, the next dormant visit returns it
    for voq in (first, second):
        env.give_credit(voq, 64)
    await env.wait_cycles(20)

    # Enqueue on the first VOQ in the cycle of its decision, on the second one cycle later
    for voq, lead in ((first, 2), (second, 1)):
        env.enqueue_at(times[voq] + periods * refresh - lead, voq, 1)
    await env.wait_cycles(max(times.values()) + periods * refresh + 20 - env.cycle)
    later = [(c - times[v], v, e) for c, v, e in env.requests if c > times[v]]
    env.log.info(f"requests after the first forfeits: {later}")
    assert [v for _, v, _ in later] == [second], f"requests {later}"
    assert later[0][0] == periods * refresh and later[0][2] == 1, f"requests {later}"

    # The second VOQ's new cell is a request again, the first keeps its credit
    await env.wait_cycles(refresh + 20)
    _, payload = statuses_of(env, first // 8)[-1]
    assert entry(payload, first % 8) == (33, 64), f"first VOQ {entry(payload, first % 8)}"
    _, payload = statuses_of(env, second // 8)[-1]
    assert entry(payload, second % 8) == (65, 64), f"second VOQ {entry(payload, second % 8)}"
    env.check()


@cocotb.test()
async def forfeit_status_repeated(dut):
    """A dormant VOQ sends its group every IDLE_FORFEIT periods or sooner, repeating lost ones."""
    refresh, periods = 200, 2
    env = ReqEnv(dut, "forfeit-repeated", refresh, idle_forfeit=periods)
    await env.start()
    voq, group = 42, 5
    env.enqueue(voq, 1)
    env.give_credit(voq, 32)
    await env.wait_cycles((periods + 3) * refresh)
    assert env.requests, "no forfeit"

    # Count the statuses of the settled group over eight periods
    start = env.cycle
    await env.wait_cycles(8 * refresh)
    sent = [(c, entry(p, voq % 8)) for c, p in statuses_of(env, group) if c > start]
    env.log.info(f"statuses of group {group}: {sent}")
    assert len(sent) >= 8 // periods, f"{len(sent)} statuses in eight periods"
    assert all(e == (32, 32) for _, e in sent), f"statuses {sent}"
    gaps = [b - a for (a, _), (b, _) in zip(sent, sent[1:])]
    assert max(gaps) <= periods * refresh, f"gaps between statuses {gaps}"
    assert len(env.requests) == 1, f"requests {env.requests}"
    env.check()


@cocotb.test()
async def no_forfeit_while_open(dut):
    """A VOQ whose packet is still arriving keeps its credit however long it waits."""
    refresh, periods = 200, 2
    env = ReqEnv(dut, "forfeit-open", refresh, idle_forfeit=periods)
    await env.start()
    env.enqueue(9, 4, eop=False)
    env.give_credit(9, 160)
    await env.wait_cycles((periods + 4) * refresh)
    assert not env.requests, f"forfeit of an open packet: {env.requests}"
    env.enqueue(9, 1, eop=True)
    await env.wait_cycles((periods + 2) * refresh)
    assert [(v, e) for _, v, e in env.requests] == [(9, 5)], f"requests {env.requests}"
    assert await env.reg_access(FORFEIT_REQUESTS) == 1
    env.check()


@cocotb.test()
async def forfeit_random(dut):
    """Random enqueues and credits, then quiet: every surplus is forfeited within N + 9 periods."""
    refresh, periods = 200, 2
    env = ReqEnv(dut, "forfeit-random", refresh, idle_forfeit=periods)
    await env.start()
    rng = env.rng
    voqs = [8 * g + i for g in (1, 2, 6, 9, 13) for i in range(0, 8, 2)] + [19, 21, 23]

    # Drive packets one at a time as the ingress does, and credits at random
    for step in range(10 * refresh):
        if rng.random() < 0.15:
            voq = env.open_voq if env.open_voq is not None else rng.choice(voqs)
            env.enqueue(voq, rng.randint(1, 4), eop=rng.random() < 0.7)
        if rng.random() < 0.1:
            voq = rng.choice(voqs)
            env.give_credit(voq, (env.credit[voq][-1][1] + rng.randint(1, 40)) & MASK24)
        if step % (2 * refresh) == 0:
            env.log.info(f"step {step}: {len(env.requests)} forfeits, {len(env.cells)} statuses")
        await env.wait_cycles(1)
    if env.open_voq is not None:
        env.enqueue(env.open_voq, 1, eop=True)
    quiet = env.cycle + 2

    # Wait out the stated reclaim time and check no VOQ still holds a surplus
    await env.wait_cycles((periods + 9) * refresh + 20)
    env.log.info(f"{len(env.requests)} forfeits, {len(env.cells)} statuses")
    for voq in voqs:
        reported = env.reported[voq][-1][1]
        credit = env.credit[voq][-1][1]
        assert not 0 < (credit - reported) & MASK24 < (1 << 23), \
            f"VOQ {voq} keeps C {credit} beyond E + F {reported} after {env.cycle - quiet} cycles"
        _, payload = statuses_of(env, voq // 8)[-1]
        assert entry(payload, voq % 8) == (reported, credit), f"VOQ {voq} last status"
    assert env.requests, "no forfeit at all"
    assert await env.reg_access(FORFEIT_REQUESTS) == len(env.requests)
    env.check()

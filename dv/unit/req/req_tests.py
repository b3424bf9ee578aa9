"""Unit tests of the status request unit."""

import collections
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

VOQS_BY_SIZE = {0: 128, 1: 64}
VOQS = 128
GROUPS = VOQS // 8
ADAPTER = 9
SESSION = 0x37
GROUP_TABLE = 0x1000
STATUS_SENT = 0x000
PRIORITY_SENT = 0x001
FORFEIT_REQUESTS = 0x002
FORFEITS_DEFERRED = 0x003
EARLY_SENT = 0x004
STATUS_STEP = 0x005
STATUS_STEP_DEFAULT = 16
STATUS_GAP = 0x006
STATUS_GAP_DEFAULT = 32
PRIORITY_FULL_EVENT = 1 << 0
WATCHDOG_CYCLES = 40_000
LATENCY = 16
MASK24 = (1 << 24) - 1


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def use_build_size(dut):
    """Size the tables of the tests for SIZE_SMALL or SIZE_LAYOUT, as the testbench was built."""
    global VOQS, GROUPS
    VOQS = VOQS_BY_SIZE[int(dut.LAYOUT_SIZE.value)]
    GROUPS = VOQS // 8
    dut._log.info(f"testbench built with {VOQS} VOQs in {GROUPS} groups")


class ReqEnv:
    def __init__(self, dut, seed, refresh, idle_forfeit=0):
        use_build_size(dut)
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
        self.event_seen = 0
        self.latency = LATENCY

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
        dut.qevt_cell_units.value = 4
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
            self.event_seen |= int(dut.events.value)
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
                dut.qevt_cell_units.value = units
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
            if not self.held_within(self.reported[voq], e, cycle - self.latency, cycle):
                self.error(f"status E of VOQ {voq} is {e}, never held recently")
            if not self.held_within(self.credit[voq], c, cycle - self.latency, cycle):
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
async def dormancy_consecutive_visits(dut):
    """With the scanner visiting a group every cycle, an enqueue still clears the dormancy count."""
    use_build_size(dut)
    refresh, periods = GROUPS, 6
    quiet = periods * refresh
    env = ReqEnv(dut, "dormancy-consecutive", refresh, idle_forfeit=periods)
    await env.start()
    first, second, third = 17, 18, 25

    # Give three VOQs a surplus and let them forfeit, two of them at one visit
    for voq in (first, second, third):
        env.enqueue(voq, 1)
        env.give_credit(voq, 32)
    await env.wait_cycles((periods + 3) * refresh)
    assert {v for _, v, _ in env.requests} == {first, second, third}, f"requests {env.requests}"

    # Enqueue on each VOQ long after its forfeit, with a fresh surplus
    env.requests.clear()
    for voq in (first, second, third):
        env.give_credit(voq, 64)
    await env.wait_cycles(4)
    for voq in (first, second, third):
        env.enqueue(voq, 1)
    await env.wait_cycles(2)
    last = env.cycle
    await env.wait_cycles(quiet - 8)
    assert not env.requests, f"forfeit {env.cycle - last} cycles after an enqueue: {env.requests}"
    await env.wait_cycles(3 * refresh)
    assert {v for _, v, _ in env.requests} == {first, second, third}, f"requests {env.requests}"

    # Let both VOQs of a group turn dormant at one visit, so the second is held at N, then
    # enqueue on the held VOQ before the group's next visit
    env.requests.clear()
    for voq in (first, second):
        env.give_credit(voq, 96)
    await env.wait_cycles(4)
    for voq in (first, second):
        env.enqueue(voq, 1)
    while not env.requests:
        await env.wait_cycles(1)
    cycle, picked, _ = env.requests[0]
    held = second if picked == first else first
    env.enqueue(held, 1)
    env.log.info(f"VOQ {picked} forfeited at cycle {cycle}, VOQ {held} enqueued while held")
    await env.wait_cycles(quiet + 3 * refresh)
    later = [(c - cycle, v) for c, v, _ in env.requests if v == held]
    env.log.info(f"forfeits of VOQ {held} after its enqueue: {later}")
    assert len(later) == 1 and later[0][0] >= quiet, f"requests {env.requests}"

    # Random enqueues and credits, each forfeit checked against the last enqueue
    rng = env.rng
    voqs = [8, 11, 17, 18, 20, 25, 30, 41]
    for step in range(12 * quiet):
        if rng.random() < 0.02:
            env.enqueue(rng.choice(voqs), rng.randint(1, 4))
        if rng.random() < 0.02:
            voq = rng.choice(voqs)
            env.give_credit(voq, (env.credit[voq][-1][1] + rng.randint(1, 40)) & MASK24)
        await env.wait_cycles(1)
    env.log.info(f"{len(env.requests)} forfeits checked, {len(env.cells)} statuses")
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


# Status pacing

def growth_between(older, newer):
    """Units enqueued into a group between two of its status payloads."""
    return sum((entry(newer, i)[0] - entry(older, i)[0]) & MASK24 for i in range(8))


class PacingWatch:
    """Deadlines for early statuses, from the enqueues driven and the status cells seen.

    A group whose units not yet shown in a status reach the step plus what can be in the build
    pipeline must show them in a status within a bound."""

    def __init__(self, env, step, slack, latency):
        self.env = env
        self.step = step
        self.slack = slack
        self.latency = latency
        self.seen = {}
        self.deadlines = {}
        self.consumed = 0
        self.worst = 0
        self.peak = 0

    def unreported(self, group):
        payload = self.seen.get(group)
        total = 0
        for i in range(8):
            voq = 8 * group + i
            shown = entry(payload, i)[0] if payload is not None else 0
            total += (self.env.enqueued[voq][-1][1] - shown) & MASK24
        return total

    def covered(self, group, target):
        payload = self.seen[group]
        return all(not 0 < (target[i] - entry(payload, i)[0]) & MASK24 < (1 << 23)
                   for i in range(8))

    def update(self):
        env = self.env
        for cycle, group, payload in env.cells[self.consumed:]:
            self.seen[group] = payload
            if group in self.deadlines and self.covered(group, self.deadlines[group][1]):
                self.worst = max(self.worst, cycle - self.deadlines[group][0])
                del self.deadlines[group]
        self.consumed = len(env.cells)
        for group, (start, _) in list(self.deadlines.items()):
            if env.cycle - start > self.latency:
                env.error(f"group {group} grew past the step at cycle {start} and was not sent "
                          f"within {self.latency} cycles")
                del self.deadlines[group]
        for group in range(GROUPS):
            growth = self.unreported(group)
            self.peak = max(self.peak, growth)
            if group not in self.deadlines and growth >= self.step + self.slack:
                target = [env.enqueued[8 * group + i][-1][1] for i in range(8)]
                self.deadlines[group] = (env.cycle, target)


@cocotb.test()
async def early_status_step(dut):
    """A growing group is sent each time it grows by STATUS_STEP units, with no scanner help."""
    refresh, step = 20000, 24
    env = ReqEnv(dut, "early-step", refresh)
    await env.start()
    assert await env.reg_access(STATUS_STEP) == STATUS_STEP_DEFAULT, "STATUS_STEP reset value"
    assert await env.reg_access(STATUS_GAP) == STATUS_GAP_DEFAULT, "STATUS_GAP reset value"
    await env.reg_access(STATUS_STEP, True, step)
    assert await env.reg_access(STATUS_STEP) == step
    await env.reg_access(STATUS_GAP, True, 0)
    group = 2
    rng = env.rng

    # The scanner's first visit to group 2 is three quarters of a refresh period away
    units = 0
    for cycle in range(1200):
        if cycle % 2 == 0:
            amount = rng.randint(1, 4)
            units += amount
            env.enqueue(rng.choice((17, 20, 23)), amount)
        if cycle % 400 == 0:
            env.log.info(f"cycle {cycle}: {len(env.cells_of(group))} statuses of group {group}")
        await env.wait_cycles(1)
    await env.wait_cycles(20)

    # The first status is the idle start, every later one carries one step of growth
    sent = statuses_of(env, group)
    grown = [growth_between(a, b) for (_, a), (_, b) in zip(sent, sent[1:])]
    env.log.info(f"{units} units enqueued, {len(sent)} statuses, growth per status {grown}")
    assert sent and all(g >= step for g in grown), f"a status before the step: {grown}"
    assert all(g < step + 4 + 8 for g in grown), f"a status late by more than two enqueues: {grown}"
    assert len(grown) >= units // (step + 12), f"{len(grown)} early statuses for {units} units"
    assert await env.reg_access(EARLY_SENT) == len(grown)
    assert await env.reg_access(PRIORITY_SENT) == 1
    assert len(env.cells) == len(sent), "a status of another group"

    # A long packet is sent once, at its end, with what the last early status left over
    before = len(sent)
    left = sum((env.enqueued[voq][-1][1] - entry(sent[-1][1], voq % 8)[0]) & MASK24
               for voq in range(8 * group, 8 * group + 8))
    assert left < step, f"{left} units left unsent"
    for cell in range(12):
        env.enqueue(17, 4, eop=False)
        await env.wait_cycles(1)
    await env.wait_cycles(20)
    assert len(statuses_of(env, group)) == before, "early status in the middle of a packet"
    env.enqueue(17, 2, eop=True)
    await env.wait_cycles(20)
    sent = statuses_of(env, group)
    assert len(sent) == before + 1, f"{len(sent) - before} statuses for a 50-unit packet"
    assert growth_between(sent[-2][1], sent[-1][1]) == left + 50
    grown.append(left + 50)

    # With STATUS_GAP 64 the group gets one early status per 64 cycles, with several steps each
    await env.reg_access(STATUS_GAP, True, 64)
    assert await env.reg_access(STATUS_GAP) == 64
    first = len(statuses_of(env, group))
    for cycle in range(1280):
        if cycle % 2 == 0:
            env.enqueue(rng.choice((17, 20, 23)), 4)
        await env.wait_cycles(1)
    await env.wait_cycles(20)
    paced = statuses_of(env, group)[first:]
    limited = [growth_between(a, b) for (_, a), (_, b) in zip(paced, paced[1:])]
    env.log.info(f"{len(paced)} statuses in 1,280 cycles with STATUS_GAP 64, growth {limited}")
    assert 1280 // 64 - 1 <= len(paced) <= 1280 // 64 + 1, f"{len(paced)} statuses"
    assert all(g >= 64 for g in limited), f"statuses closer than the gap: {limited}"
    early = await env.reg_access(EARLY_SENT)
    assert early == len(grown) + len(paced), f"EARLY_SENT {early}"
    grown += limited + [None]

    # Step 0 leaves the group to the scanner
    await env.reg_access(STATUS_STEP, True, 0)
    before = len(env.cells)
    for cycle in range(600):
        if cycle % 2 == 0:
            env.enqueue(rng.choice((17, 20, 23)), 4)
        await env.wait_cycles(1)
    assert len(env.cells) == before, f"{len(env.cells) - before} statuses with STATUS_STEP 0"
    assert await env.reg_access(EARLY_SENT) == len(grown)

    # A core reset restores the default step and gap
    await env.core_reset()
    assert await env.reg_access(STATUS_STEP) == STATUS_STEP_DEFAULT, "STATUS_STEP after reset"
    assert await env.reg_access(STATUS_GAP) == STATUS_GAP_DEFAULT, "STATUS_GAP after reset"
    assert await env.reg_access(EARLY_SENT) == 0
    env.check()


@cocotb.test()
async def early_status_random(dut):
    """Random growth over many groups: every step is sent in time, and never more than one
    early status per step of growth."""
    refresh = 425
    env = ReqEnv(dut, "early-random", refresh)
    await env.start()
    rng = env.rng
    hot = [1, 4, 5, 11, 14]
    units = collections.Counter()

    # With the output always ready a step is shown within a few cycles of the crossing
    watch = PacingWatch(env, STATUS_STEP_DEFAULT, slack=24, latency=40)
    for cycle in range(3000):
        if rng.random() < 0.8:
            group = rng.choice(hot) if rng.random() < 0.9 else rng.randrange(GROUPS)
            amount = rng.randint(1, 4)
            units[group] += amount
            env.enqueue(8 * group + rng.randrange(8), amount)
        if rng.random() < 0.05:
            voq = rng.randrange(VOQS)
            env.give_credit(voq, (env.credit[voq][-1][1] + rng.randint(1, 40)) & MASK24)
        watch.update()
        if cycle % 1000 == 0:
            env.log.info(f"cycle {cycle}: {len(env.cells)} statuses")
        await env.wait_cycles(1)
    env.log.info(f"largest growth not yet shown in a status {watch.peak} units, longest wait "
                 f"past the step and slack {watch.worst} cycles")
    assert not env.event_seen & PRIORITY_FULL_EVENT, "an idle start found the queue full"

    # Under backpressure early statuses wait, but their number stays within the growth
    env.ready_probability = 0.4
    env.latency = 4 * 16
    for cycle in range(3000):
        if rng.random() < 0.8:
            group = rng.choice(hot)
            amount = rng.randint(1, 4)
            units[group] += amount
            env.enqueue(8 * group + rng.randrange(8), amount)
        await env.wait_cycles(1)
    env.ready_probability = 1.0
    await env.wait_cycles(refresh + 40)
    early = await env.reg_access(EARLY_SENT)
    limit = sum(u // STATUS_STEP_DEFAULT for u in units.values())
    env.log.info(f"{early} early statuses for {sum(units.values())} units, at most {limit}")
    assert 0 < early <= limit, f"{early} early statuses against at most {limit}"
    assert await env.reg_access(STATUS_SENT) == len(env.cells)
    for group in hot:
        _, payload = statuses_of(env, group)[-1]
        for i in range(8):
            assert entry(payload, i)[0] == env.reported[8 * group + i][-1][1], \
                f"group {group} last status is not the latest count"
    env.check()


@cocotb.test()
async def early_status_leaves_room(dut):
    """Early statuses never take the last place of the queue, so an idle start still goes out."""
    refresh = 4000
    env = ReqEnv(dut, "early-room", refresh)
    await env.start()
    await env.reg_access(STATUS_STEP, True, 1)
    await env.reg_access(STATUS_GAP, True, 0)

    # Every enqueue asks for an early status while the output takes one cell in ten
    backlogged = list(range(8, 64, 8))
    for voq in backlogged:
        env.enqueue(voq)
        await env.wait_cycles(20)
    idle_starts = await env.reg_access(PRIORITY_SENT)
    assert idle_starts == len(backlogged), f"{idle_starts} idle starts"
    env.event_seen = 0
    env.ready_probability = 0.1
    env.latency = 4 * 10 * 4
    for cycle in range(400):
        env.enqueue(env.rng.choice(backlogged))
        await env.wait_cycles(1)
    early = await env.reg_access(EARLY_SENT)

    # VOQ 100 goes from idle to backlogged behind the flood
    env.enqueue(100)
    await env.wait_cycles(200)
    env.log.info(f"{early} early statuses, idle starts before {idle_starts}, after "
                 f"{await env.reg_access(PRIORITY_SENT)}")
    assert early > 10, f"only {early} early statuses, the queue was never full"
    assert await env.reg_access(PRIORITY_SENT) == idle_starts + 1, "idle start not sent"
    assert not env.event_seen & PRIORITY_FULL_EVENT, "the idle start found the queue full"
    assert statuses_of(env, 100 // 8), "no status of the idle start's group"
    env.ready_probability = 1.0
    await env.wait_cycles(40)
    env.check()

"""Egress credit scheduler tests of the status intake beside grants."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from esched_tests import (CREDIT_UNITS, IDLE_BUDGET, RESEND_WAIT, RESENDS, SHAPER_RATE, EschedEnv,
                          status_header, status_payload)

COUNT_MOD = 1 << 24
HALF = 1 << 23
BASE = 30_000
SESSION_A = 0x52
SESSION_B = 0x53


def count_diff(a, b):
    """Signed serial difference a - b of two 24-bit counts."""
    return (a - b + HALF) % COUNT_MOD - HALF


class FlowReference:
    """R and G of one flow as the credit rule moves them, with an unbounded idle budget."""

    def __init__(self, session, requested, granted):
        self.session = session
        self.requested = requested
        self.granted = granted
        self.credits = []

    def status(self, session, enqueued, credit):
        if session != self.session or count_diff(credit, self.granted) > 0:
            self.session = session
            self.requested = enqueued
            self.granted = credit
        elif count_diff(enqueued, self.requested) > 0:
            self.requested = enqueued

    def decide(self):
        if count_diff(self.requested, self.granted) > 0:
            self.granted = (self.granted + CREDIT_UNITS) % COUNT_MOD
            self.credits.append((self.session, self.granted))

    def drain(self):
        while count_diff(self.requested, self.granted) > 0:
            self.decide()


class StageMonitor:
    """Cycles of grant decisions, status applies and status handshakes."""

    def __init__(self, env):
        self.env = env
        self.decisions = []
        self.applies = []
        self.taken = []
        self.refused = 0
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.cycle
            if int(dut.grant_decide.value):
                self.decisions.append(cycle)
            if int(dut.status_apply.value):
                self.applies.append(cycle)
            if int(dut.status_valid.value):
                if int(dut.status_ready.value):
                    self.taken.append(cycle)
                else:
                    self.refused += 1


def credits_of(env, voq, since):
    """(session, G) of every credit entry sent for a VOQ since a cycle."""
    return [(cell["session"], g) for cell in env.cells if cell["cycle"] >= since
            for v, g in cell["entries"] if v == voq]


async def stop_when_quiet(env, dut):
    """Let the grants drain until no credit cell has left for 300 cycles, then stop the block."""
    quiet = 0
    count = len(env.cells)
    while quiet < 300:
        await env.clocks(10)
        quiet = quiet + 10 if len(env.cells) == count else 0
        count = len(env.cells)
    dut.running.value = 0
    await env.clocks(10)


@cocotb.test()
async def status_intake_under_grants(dut):
    """A status cell offered in every cycle is taken in every cycle while grants are decided.

    Seven groups of eight flows on four ports, from two sources, are adopted and then shown one
    status cell a cycle for 1,500 cycles, each raising the requests of its group by 0 to 5 units,
    while the ports grant about half a credit a cycle in all. Every flow must then be granted in
    steps of one credit from its adopted G up to its last request, as the reference gives, so no
    status was lost or applied out of order beside a grant.
    """
    env = EschedEnv(dut, "intake-under-grants")
    await env.start()
    monitor = StageMonitor(env)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)
    for port in range(4):
        await env.reg_access(SHAPER_RATE + port, 8192)

    groups = list(range(1, 8))
    sources = {group: 3 if group % 2 else 5 for group in groups}
    requests = {}
    references = {}
    for group in groups:
        for index in range(8):
            flow = 8 * group + index
            await env.add_flow(flow, sources[group], flow, index % 4, index % 8)
            requests[flow] = BASE
            references[flow] = FlowReference(SESSION_A, BASE, BASE)
        await env.send_status(sources[group], 8 * group, SESSION_A, [(BASE, BASE)] * 8)
    await env.clocks(20)

    dut._log.info("starting the ports and one status a cycle")
    start = env.cycle
    dut.running.value = 1
    sent = 0
    dut.status_valid.value = 1
    while sent < 1500:
        group = groups[sent % len(groups)]
        entries = []
        for index in range(8):
            flow = 8 * group + index
            requests[flow] = (requests[flow] + env.rng.randrange(6)) % COUNT_MOD
            entries.append((requests[flow], BASE))
        dut.status_header.value = status_header(sources[group])
        dut.status_payload.value = status_payload(8 * group, SESSION_A, entries)
        await ReadOnly()
        accepted = int(dut.status_ready.value)
        await RisingEdge(dut.clk)
        if accepted:
            for index, (enqueued, credit) in enumerate(entries):
                references[8 * group + index].status(SESSION_A, enqueued, credit)
            sent += 1
        if sent % 500 == 0 and accepted:
            dut._log.info("%d status cells taken, %d credit cells so far", sent, len(env.cells))
    dut.status_valid.value = 0
    end_of_statuses = env.cycle

    # Let the grants drain
    await stop_when_quiet(env, dut)

    decided = set(monitor.decisions)
    beside = sum(1 for cycle in monitor.taken if cycle in decided)
    taken = [cycle for cycle in monitor.taken if start <= cycle < end_of_statuses]
    dut._log.info("%d status cells taken in %d cycles, %d beside a grant decision, %d refused",
                  len(taken), end_of_statuses - start, beside, monitor.refused)
    assert monitor.refused == 0, f"{monitor.refused} cycles refused a status cell"
    assert beside >= 200, f"only {beside} statuses were taken beside a grant decision"

    for flow, reference in references.items():
        reference.drain()
        got = credits_of(env, flow, start)
        assert got == reference.credits, \
            f"flow {flow}: credits {got[:4]}... ({len(got)}), reference " \
            f"{reference.credits[:4]}... ({len(reference.credits)})"
    dut._log.info("%d flows granted as the reference, %d credit entries",
                  len(references), sum(len(r.credits) for r in references.values()))


async def race_trial(env, monitor, flow, voq, lead, status):
    """Adopt a flow at R = 110 and G = 100, start its port and offer a status after lead cycles.

    Returns the offset of the status apply from the nearest grant decision, and the credits sent
    and the reference's credits for that order of the two.
    """
    dut = env.dut
    await env.add_flow(flow, 6, voq, 2, 0)
    await env.send_status(6, flow, SESSION_A, [(BASE + 110, BASE + 100)] + [(0, 0)] * 7)
    await env.clocks(10)

    first = env.cycle
    dut.running.value = 1
    await env.clocks(lead)
    session, enqueued, credit = status
    await env.send_status(6, flow, session, [(enqueued, credit)] + [(0, 0)] * 7)
    await env.clocks(700)
    dut.running.value = 0
    await env.clocks(20)

    # Replay the decisions and the status in the order of their stages, the status first
    # within one cycle
    applies = [cycle for cycle in monitor.applies if cycle >= first + lead]
    decisions = [cycle for cycle in monitor.decisions if cycle >= first]
    assert applies and decisions, f"lead {lead}: no status apply or grant decision seen"
    applied = applies[0]
    reference = FlowReference(SESSION_A, BASE + 110, BASE + 100)
    shown = False
    for cycle in decisions:
        if not shown and applied <= cycle:
            reference.status(session, enqueued, credit)
            shown = True
        reference.decide()
    if not shown:
        reference.status(session, enqueued, credit)
    nearest = min(decisions, key=lambda cycle: abs(cycle - applied))
    return applied - nearest, credits_of(env, voq, first), reference.credits


@cocotb.test()
async def status_and_grant_same_cycle(dut):
    """A status applied in the cycle of a grant decision of its flow comes first, and a status
    applied in the cycle of the grant's write comes second.

    Each trial adopts a flow at R = 110 and G = 100 in session A, starts its port at a credit
    every 32 cycles and offers, some cycles later, either a status of session B with E = 400 and
    C = 300, which the flow adopts, or a status of session A with E = 240, which raises R. The
    trials move the status from six cycles before a decision to five after it. The credits sent,
    with the session each echoes, must be those of the reference replaying the decisions and the
    status in the order of their stages.
    """
    env = EschedEnv(dut, "status-grant-race")
    await env.start()
    monitor = StageMonitor(env)
    await env.reg_access(SHAPER_RATE + 2, 2048)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)

    statuses = {
        "adopt": (SESSION_B, BASE + 400, BASE + 300),
        "raise": (SESSION_A, BASE + 240, BASE + 100),
    }
    trial = 0
    for name, status in statuses.items():
        offsets = set()
        for lead in range(26, 42):
            flow = 8 + trial % 48
            voq = 100 + trial
            trial += 1
            offset, got, want = await race_trial(env, monitor, flow, voq, lead, status)
            offsets.add(offset)
            dut._log.info("%s: status %+d cycles from a decision, %d credits, first %s",
                          name, offset, len(got), got[:2])
            assert got == want, f"{name}, status {offset:+d} from a decision: credits {got}, " \
                f"reference {want}"
        missing = {-1, 0, 1, 2} - offsets
        assert not missing, f"{name}: no trial put the status {sorted(missing)} cycles from a " \
            f"decision"


@cocotb.test()
async def status_intake_backlog(dut):
    """Statuses that list more flows than the lists take at once wait in the intake queue.

    Every group of the flow table is shown, in consecutive cycles, a status that makes all eight
    of its flows backlogged, two rounds in a row. The lanes of the lists fill, the intake queue
    holds the cells behind them, and every flow must still be granted up to its request in whole
    credits, as the reference gives.
    """
    env = EschedEnv(dut, "intake-backlog")
    await env.start()
    monitor = StageMonitor(env)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)
    for port in range(4):
        await env.reg_access(SHAPER_RATE + port, 16384)

    flows_total = 64 if int(dut.LAYOUT_SIZE.value) else 128
    groups = list(range(1, flows_total // 8))
    references = {}
    for group in groups:
        for index in range(8):
            flow = 8 * group + index
            await env.add_flow(flow, 3, flow, index % 4, index % 8)
            references[flow] = FlowReference(SESSION_A, BASE, BASE)
        await env.send_status(3, 8 * group, SESSION_A, [(BASE, BASE)] * 8)
    await env.clocks(20)

    dut._log.info("offering %d status cells back to back", 2 * len(groups))
    start = env.cycle
    dut.running.value = 1
    dut.status_valid.value = 1
    for round_index in range(2):
        for group in groups:
            entries = [(BASE + 40 * (round_index + 1) + index, BASE) for index in range(8)]
            dut.status_header.value = status_header(3)
            dut.status_payload.value = status_payload(8 * group, SESSION_A, entries)
            while True:
                await ReadOnly()
                accepted = int(dut.status_ready.value)
                await RisingEdge(dut.clk)
                if accepted:
                    break
            for index, (enqueued, credit) in enumerate(entries):
                references[8 * group + index].status(SESSION_A, enqueued, credit)
    dut.status_valid.value = 0
    offered = env.cycle - start

    await stop_when_quiet(env, dut)

    dut._log.info("%d status cells taken in %d cycles, %d cycles refused", 2 * len(groups),
                  offered, monitor.refused)
    for flow, reference in references.items():
        reference.drain()
        got = credits_of(env, flow, start)
        assert got == reference.credits, f"flow {flow}: credits {got}, reference {reference.credits}"


@cocotb.test()
async def resends_beside_grant_run(dut):
    """Queued resends leave during a run of grants in every cycle, and the intake keeps taking
    statuses.

    Four ports at the highest rate with the idle budget at 0 pick in nearly every cycle, each
    grant cut to a request of one unit, while a status every eight cycles lists eight more flows.
    Two statuses of another source then each show the sixteen credits of their groups missing
    after the resend wait. Every one of those credits must be sent again exactly once, within 40
    cycles, and status_ready must never stay low for more than four cycles.
    """
    env = EschedEnv(dut, "resend-run")
    await env.start()
    monitor = StageMonitor(env)
    await env.reg_access(IDLE_BUDGET, 0)
    await env.reg_access(RESEND_WAIT, 1)
    for port in range(4):
        await env.reg_access(SHAPER_RATE + port, 0xFFFF)

    flows_total = 64 if int(dut.LAYOUT_SIZE.value) else 128
    resend_groups = [1, 2]
    load_groups = list(range(3, flows_total // 8))
    for group in resend_groups + load_groups:
        source = 5 if group in resend_groups else 3
        for index in range(8):
            flow = 8 * group + index
            await env.add_flow(flow, source, flow, flow % 4, (flow // 4) % 8)
        await env.send_status(source, 8 * group, SESSION_A, [(BASE, BASE)] * 8)

    # One cut grant of one unit to each flow of the resend groups arms its probe
    dut.running.value = 1
    for group in resend_groups:
        await env.send_status(5, 8 * group, SESSION_A, [(BASE + 1, BASE)] * 8)
    resend_voqs = [8 * group + index for group in resend_groups for index in range(8)]
    while any(not env.grants(voq) for voq in resend_voqs):
        await env.clocks(1)
    await env.clocks(300)

    dut._log.info("starting the grant run")
    start = env.cycle
    requests = {group: BASE for group in load_groups}
    resend_sent = None
    longest_refusal = 0
    refusal = 0
    dut.status_valid.value = 1
    for step in range(600):
        if step % 8 == 0:
            group = load_groups[(step // 8) % len(load_groups)]
            requests[group] += 1
            entries = [(requests[group], requests[group] - 1)] * 8
            header, payload = status_header(3), status_payload(8 * group, SESSION_A, entries)
        elif step in (81, 82):
            group = resend_groups[step - 81]
            header, payload = status_header(5), status_payload(8 * group, SESSION_A,
                                                              [(BASE + 1, BASE)] * 8)
        else:
            dut.status_valid.value = 0
            await RisingEdge(dut.clk)
            dut.status_valid.value = 1
            continue
        dut.status_header.value = header
        dut.status_payload.value = payload
        while True:
            await ReadOnly()
            accepted = int(dut.status_ready.value)
            await RisingEdge(dut.clk)
            if accepted:
                break
            refusal += 1
            longest_refusal = max(longest_refusal, refusal)
        refusal = 0
        if step == 82:
            resend_sent = env.cycle
    dut.status_valid.value = 0
    end = env.cycle
    await env.clocks(100)
    dut.running.value = 0
    await env.clocks(20)

    decisions = sum(1 for cycle in monitor.decisions if start <= cycle < end)
    dut._log.info("%d grant decisions in %d cycles, longest refusal %d cycles", decisions,
                  end - start, longest_refusal)
    assert decisions > 0.8 * (end - start), f"only {decisions} grant decisions, no grant run"
    assert longest_refusal <= 4, f"status_ready low for {longest_refusal} cycles"
    for voq in resend_voqs:
        again = [(cycle, g) for cycle, g in env.grants(voq) if cycle >= start]
        assert [g for _, g in again] == [BASE + 1], f"VOQ {voq}: sent again {again}"
        assert again[0][0] - resend_sent <= 40, \
            f"VOQ {voq}: resent {again[0][0] - resend_sent} cycles after its status"
    counted = await env.reg_access(RESENDS)
    assert counted == len(resend_voqs), f"RESENDS {counted}, expected {len(resend_voqs)}"

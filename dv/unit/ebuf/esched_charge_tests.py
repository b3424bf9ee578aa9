"""Egress credit scheduler tests of the shaper charge."""

import math
from fractions import Fraction

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from esched_scoreboard import TOKEN_CAP, TOKENS_PER_CREDIT
from esched_tests import (ADOPTIONS, BUDGET_CUTS, CREDIT_UNITS, IDLE_BUDGET, IDLE_PEAK, IDLE_TOTAL,
                          MAX_PKT_UNITS, SHAPER_RATE, EschedEnv)

SOURCE = 6
SESSION_A = 0x52
BASE = 20_000
HEAVY_FLOW = 0
HEAVY_VOQ = 300
PORT = 2
RATE = 8192
WINDOW = 3000

# Slack between the units a port earned and the units it charged: the two credits a shaper can
# hold, the credit of a pick in flight and one credit for the ends of the window
SLACK_UNITS = 4 * CREDIT_UNITS


def earned_units(cycles):
    return cycles * RATE / 65536 * CREDIT_UNITS


def reference_charge(request, granted, grant_units=CREDIT_UNITS):
    """Units a port pays for grants to a flow that asked for `request` units beyond `granted`,
    worked out grant by grant: each grant pays for the part of R - G it covers."""
    requested = granted + request
    paid = 0
    while requested > granted:
        paid += min(requested - granted, grant_units)
        granted += grant_units
    return paid


def charged_point(requested, granted):
    """The older of R and G, which is as far as a port has paid for a flow."""
    return min(requested, granted)


async def heavy_setup(env, budget):
    """One flow with a deep backlog on PORT, which takes every credit the others leave."""
    await env.add_flow(HEAVY_FLOW, SOURCE, HEAVY_VOQ, PORT, 0)
    await env.reg_access(SHAPER_RATE + PORT, RATE)
    await env.reg_access(IDLE_BUDGET, budget)
    await env.send_status(SOURCE, HEAVY_FLOW, SESSION_A, [(BASE + 1_000_000, BASE)] + [(0, 0)] * 7)


def heavy_units(env, until):
    return CREDIT_UNITS * sum(1 for cycle, _ in env.grants(HEAVY_VOQ) if cycle <= until)


def check_port_paid(env, start, end, paid, label):
    """The heavy flow's grants and what the other flows paid add up to what the port earned."""
    heavy = heavy_units(env, end)
    earned = earned_units(end - start)
    env.dut._log.info("%s: heavy flow %d units, other flows pay %d, port earned %.0f", label, heavy,
                      paid, earned)
    assert abs(heavy + paid - earned) <= SLACK_UNITS, \
        f"{label}: charged {heavy + paid} units against {earned:.0f} earned"


async def run_requests(dut, request, budget=0xFFFFFF):
    """Sixteen flows each ask once for `request` units beside the heavy flow. With the idle budget
    at 0 the last grant of each flow is cut to its request."""
    env = EschedEnv(dut, f"charge-{request}-{budget}")
    await env.start()
    await heavy_setup(env, budget)
    flows = list(range(8, 24))
    for index, flow in enumerate(flows):
        await env.add_flow(flow, SOURCE, 100 + index, PORT, 1)
    for first in (8, 16):
        await env.send_status(SOURCE, first, SESSION_A, [(BASE + request, BASE)] * 8)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    await env.clocks(WINDOW)
    end = env.cycle
    dut.running.value = 0
    await env.clocks(20)

    # Every small flow is granted up to its request and no further
    small_paid = 0
    for index in range(len(flows)):
        values = [g - BASE for _, g in env.grants(100 + index)]
        want = list(range(CREDIT_UNITS, request + CREDIT_UNITS, CREDIT_UNITS))
        if budget == 0:
            want[-1] = request
        assert values == want, f"VOQ {100 + index}: granted {values}, expected {want}"
        small_paid += reference_charge(request, 0)
    check_port_paid(env, start, end, small_paid, f"request {request}")
    cuts = sum(1 for index in range(len(flows)) if request % CREDIT_UNITS) if budget == 0 else 0
    counted = await env.reg_access(BUDGET_CUTS)
    assert counted == cuts, f"BUDGET_CUTS {counted}, expected {cuts}"


@cocotb.test()
async def charge_request_one_unit(dut):
    """A grant to a flow that asked for one unit charges its port one unit."""
    await run_requests(dut, 1)


@cocotb.test()
async def charge_request_one_credit(dut):
    """A grant to a flow that asked for exactly one credit charges the whole credit."""
    await run_requests(dut, CREDIT_UNITS)


@cocotb.test()
async def charge_request_one_credit_and_unit(dut):
    """A flow that asked for one unit more than a credit takes two grants and pays 33 units."""
    await run_requests(dut, CREDIT_UNITS + 1)


@cocotb.test()
async def charge_request_one_credit_and_unit_at_budget(dut):
    """At an idle budget of 0 a 33-unit request takes a whole credit and then a cut grant of one
    unit, which needs a cut token, and pays 33 units."""
    await run_requests(dut, CREDIT_UNITS + 1, budget=0)


@cocotb.test()
async def charge_idle_spent_at_budget(dut):
    """Eight flows at IDLE_BUDGET spend their idle credit in one status, all charged in one cycle.

    Each flow asks for 4 units and is granted 32, so the budget is exactly 8 * (28 + 144). One
    status cell then shows all eight flows at 20 units past G's base, 16 of their 28 idle units
    spent, and a second one at 40, past G, so the rest of the idle credit is spent as well and 8
    more units are requested.
    """
    env = EschedEnv(dut, "charge-idle")
    await env.start()
    per_flow = CREDIT_UNITS - 4 + MAX_PKT_UNITS
    budget = 8 * per_flow
    await heavy_setup(env, budget)
    for index in range(8):
        await env.add_flow(8 + index, SOURCE, 100 + index, PORT, 1)
    await env.send_status(SOURCE, 8, SESSION_A, [(BASE + 4, BASE)] * 8)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    while any(not env.grants(100 + index) for index in range(8)):
        await env.clocks(1)
    await env.clocks(20)
    total = await env.reg_access(IDLE_TOTAL)
    dut._log.info("idle credit %d of a budget of %d after the first grants", total, budget)
    assert total == budget, f"IDLE_TOTAL {total}, expected the whole budget {budget}"

    await env.send_status(SOURCE, 8, SESSION_A, [(BASE + 20, BASE + 32)] * 8)
    await env.clocks(200)
    await env.send_status(SOURCE, 8, SESSION_A, [(BASE + 40, BASE + 32)] * 8)
    await env.clocks(WINDOW)
    end = env.cycle
    dut.running.value = 0
    await env.clocks(20)

    # Grant charges of 4 and 8 units, and 28 units of idle credit spent, for each flow
    small_paid = 0
    for index in range(8):
        values = [g - BASE for _, g in env.grants(100 + index)]
        assert values == [32, 64], f"VOQ {100 + index}: granted {values}"
        small_paid += 4 + (CREDIT_UNITS - 4) + 8
    check_port_paid(env, start, end, small_paid, "idle spent at the budget")
    peak = await env.reg_access(IDLE_PEAK)
    assert peak <= budget, f"IDLE_PEAK {peak} above the budget {budget}"
    assert await env.reg_access(BUDGET_CUTS) == 0


async def run_adoptions(dut, name, held, session, entry):
    """Sixteen flows hold R and G as in `held`, with 20 units of idle credit, and are adopted
    again by a status with `entry`, which charges nothing. Each then takes the grants that cover
    its new R - G."""
    env = EschedEnv(dut, name)
    await env.start()
    await heavy_setup(env, 0xFFFFFF)
    flows = list(range(8, 24))
    for index, flow in enumerate(flows):
        await env.add_flow(flow, SOURCE, 100 + index, PORT, 1)
    for first in (8, 16):
        await env.send_status(SOURCE, first, SESSION_A, [held] * 8)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    await env.clocks(200)
    for first in (8, 16):
        await env.send_status(SOURCE, first, session, [entry] * 8)
    await env.clocks(WINDOW)
    end = env.cycle
    dut.running.value = 0
    await env.clocks(20)

    # Work out the grants and their charges from the adopted R and G
    requested, granted = entry
    small_paid = 0
    for index in range(len(flows)):
        values = [g for _, g in env.grants(100 + index)]
        want = list(range(granted + CREDIT_UNITS, requested + CREDIT_UNITS, CREDIT_UNITS))
        assert values == want, f"VOQ {100 + index}: granted {values}, expected {want}"
        small_paid += reference_charge(requested - granted, 0)
    adoptions = await env.reg_access(ADOPTIONS)
    assert adoptions == 1 + 2 * len(flows), f"ADOPTIONS {adoptions}"

    check_port_paid(env, start, end, small_paid, name)


@cocotb.test()
async def charge_adoption_new_session(dut):
    """A source reset moves R from 10 to 25 and G from 30 to 0, and the adoption charges nothing."""
    await run_adoptions(dut, "charge-adopt-session", (10, 30), SESSION_A + 1, (25, 0))


@cocotb.test()
async def charge_adoption_credit_ahead(dut):
    """A status of the same session with C newer than G is adopted and charges nothing."""
    await run_adoptions(dut, "charge-adopt-ahead", (BASE + 10, BASE + 30), SESSION_A,
                        (BASE + 60, BASE + 50))


@cocotb.test()
async def charge_interval_bound(dut):
    """Idle credit granted in a window is paid only when a status shows it spent.

    Sixteen flows each ask for 4 units beside the heavy flow. Up to the last of their grants the
    port has granted what it earned, plus up to the shaper's slack, plus the 28 idle units of
    each flow that no status has shown spent yet. Without that idle term the bound fails.
    """
    env = EschedEnv(dut, "charge-interval")
    await env.start()
    await heavy_setup(env, 0xFFFFFF)
    flows = list(range(8, 24))
    for index, flow in enumerate(flows):
        await env.add_flow(flow, SOURCE, 100 + index, PORT, 1)
    for first in (8, 16):
        await env.send_status(SOURCE, first, SESSION_A, [(BASE + 4, BASE)] * 8)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    while any(not env.grants(100 + index) for index in range(len(flows))):
        assert env.cycle - start < WINDOW, "small flows not granted"
        await env.clocks(1)
    end = env.cycle
    dut.running.value = 0
    await env.clocks(20)

    # Compare the units granted up to the last small grant with what the port earned
    granted = heavy_units(env, end) + CREDIT_UNITS * len(flows)
    earned = earned_units(end - start)
    unshown = len(flows) * (CREDIT_UNITS - 4)
    dut._log.info("%d units granted in %d cycles against %.0f earned, %d idle not shown spent",
                  granted, end - start, earned, unshown)
    assert granted <= earned + SLACK_UNITS + unshown, \
        f"granted {granted} units, above {earned:.0f} earned and {unshown} idle"
    assert granted > earned + SLACK_UNITS, \
        f"granted {granted} units, within the slack of {earned:.0f} earned"


@cocotb.test()
async def shaper_rate_default(dut):
    """Every port's SHAPER_RATE resets to 32 times 800 Gb/s in bytes a cycle at 425 MHz."""
    env = EschedEnv(dut, "shaper-default")
    await env.start()
    bytes_per_cycle = Fraction(800 * 10**9, 8 * 425 * 10**6)
    want = math.ceil(CREDIT_UNITS * bytes_per_cycle)
    for port in range(4):
        value = await env.reg_access(SHAPER_RATE + port)
        dut._log.info("port %d: SHAPER_RATE %d after reset, %d expected", port, value, want)
        assert value == want, f"port {port}: SHAPER_RATE {value} after reset, expected {want}"


class RaceMonitor:
    """Cycles of grant decisions and of statuses first shown to the scheduler."""

    def __init__(self, env):
        self.env = env
        self.decisions = []
        self.statuses = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.env.dut
        shown = False
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.grant_decide.value):
                self.decisions.append(self.env.cycle)
            valid = bool(int(dut.status_valid.value))
            if valid and not shown:
                self.statuses.append(self.env.cycle)
            shown = valid


@cocotb.test()
async def charge_status_beside_grant(dut):
    """A status and a grant for one flow close together charge the advance of the older of R and G.

    Each trial adopts a new flow at R = 110 and G = 100 while its port is stopped, starts the
    port at one unit a cycle and shows a status with E = 740 some cycles later. The first grant
    and the status together move the charged point from 100 to 132, whichever comes first, and
    18 more grants of 32 units take it to 740. The last grant therefore comes 608 cycles after
    the first. The trials move the status from before the first grant's decision to eight cycles
    after it. The status charge may reach the shaper after the second grant, so only the time to
    the last grant is checked.
    """
    env = EschedEnv(dut, "charge-race")
    await env.start()
    monitor = RaceMonitor(env)
    rate = 2048
    units_per_cycle = rate / 65536 * CREDIT_UNITS
    await env.reg_access(SHAPER_RATE + PORT, rate)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)

    offsets = set()
    for trial, lead in enumerate(range(30, 43)):
        flow = 8 + trial
        voq = 100 + trial
        await env.add_flow(flow, SOURCE, voq, PORT, 0)
        await env.send_status(SOURCE, flow, SESSION_A, [(BASE + 110, BASE + 100)] + [(0, 0)] * 7)
        await env.clocks(10)

        # Start the port, then show the status near the first grant
        first = env.cycle
        dut.running.value = 1
        await env.clocks(lead)
        await env.send_status(SOURCE, flow, SESSION_A, [(BASE + 740, BASE + 100)] + [(0, 0)] * 7)
        while len(env.grants(voq)) < 20 and env.cycle - first < 1000:
            await env.clocks(1)
        await env.clocks(10)
        dut.running.value = 0
        await env.clocks(10)

        decisions = [cycle for cycle in monitor.decisions if cycle >= first]
        shown = [cycle for cycle in monitor.statuses if cycle >= first]
        assert decisions and shown, f"trial {trial}: no grant decision or status seen"
        offset = shown[0] - decisions[0]
        offsets.add(offset)

        # Count the charges made before the last pick, which finds G at 708
        grants = env.grants(voq)
        values = [g - BASE for _, g in grants]
        assert values == list(range(132, 741, 32)), f"trial {trial}: granted {values}"
        charge = charged_point(740, 708) - charged_point(110, 100)
        gap = grants[-1][0] - grants[0][0]
        dut._log.info("status %+d cycles from the decision: first and last grant %d cycles apart, "
                      "%d expected", offset, gap, charge / units_per_cycle)
        assert abs(gap - charge / units_per_cycle) <= 2, \
            f"status {offset:+d} cycles from the decision: grants {gap} cycles apart"

    missing = {0, 1, 2, 3} - offsets
    assert not missing, f"no trial put the status {sorted(missing)} cycles after a decision"


def packet_beats(length, port, mcast=False):
    """Beats of one packet on m_axis as (last, keep, user)."""
    user = port << 1 | int(mcast) << 17
    beats = []
    while length > 0:
        size = min(length, 256)
        length -= size
        beats.append((int(length == 0), (1 << size) - 1, user))
    return beats


def reference_return(length, mcast):
    """Bytes a leaving packet gives back: its rounding to 64 bytes, for unicast packets that
    cannot have shared a cell."""
    if mcast or length <= 192:
        return 0
    return -length % 64


@cocotb.test()
async def charge_returns_rounding(dut):
    """Unicast packets above 192 bytes give their rounding back to their port as they leave."""
    env = EschedEnv(dut, "charge-return")
    await env.start()
    await heavy_setup(env, 0xFFFFFF)

    lengths = [200, 193, 192, 256, 300, 1000, 64, 250]
    packets = []
    for index in range(1200):
        length = lengths[index % len(lengths)]
        mcast = index % 5 == 4
        port = PORT if index % 7 else 3
        packets.append((length, port, mcast))
    returned = sum(reference_return(length, mcast) for length, port, mcast in packets
                   if port == PORT)

    dut.running.value = 1
    start = env.cycle
    for length, port, mcast in packets:
        for last, keep, user in packet_beats(length, port, mcast):
            dut.out_beat.value = 1
            dut.out_last.value = last
            dut.out_keep.value = keep
            dut.out_user.value = user
            await env.clocks(1)
    dut.out_beat.value = 0
    await env.clocks(max(0, WINDOW - (env.cycle - start)))
    end = env.cycle
    dut.running.value = 0
    await env.clocks(20)

    heavy = heavy_units(env, end)
    earned = earned_units(end - start)
    dut._log.info("heavy flow %d units, port earned %.0f and got %d bytes back (%.1f units)",
                  heavy, earned, returned, returned / 64)
    assert abs(heavy - earned - returned / 64) <= SLACK_UNITS, \
        f"granted {heavy} units against {earned + returned / 64:.0f} earned and returned"


def tokens_by(cycles, rate=RATE):
    """Cut tokens a port has earned after `cycles` cycles."""
    return cycles * rate * TOKENS_PER_CREDIT // 65536


def token_period(rate=RATE):
    """Cycles between two cut tokens of a port."""
    return 65536 // (rate * TOKENS_PER_CREDIT)


def check_cuts_follow_tokens(env, voqs, start, base, rate=RATE):
    """Cut grants, in order of time, never run ahead of the tokens earned plus the most a port
    holds."""
    cuts = sorted(cycle for voq in voqs for cycle, g in env.grants(voq)
                  if (g - base) % CREDIT_UNITS != 0)
    for count, cycle in enumerate(cuts, 1):
        allowed = tokens_by(cycle - start, rate) + TOKEN_CAP
        assert count <= allowed, \
            f"cut grant {count} at cycle {cycle - start}, only {allowed} cut tokens by then"
    return cuts


async def repeat_statuses(env, request, period, stop):
    """Send the statuses of flows 8 to 23 every `period` cycles, as the source's scanner would,
    each showing the newest G as its C so that no credit looks lost."""
    while not stop():
        await env.clocks(period)
        for first in (8, 16):
            entries = []
            for voq in range(100 + first - 8, 108 + first - 8):
                granted = env.grants(voq)
                entries.append((BASE + request, granted[-1][1] if granted else BASE))
            await env.send_status(SOURCE, first, SESSION_A, entries)


@cocotb.test()
async def cut_grants_follow_tokens(dut):
    """With the idle budget at 0, sixteen flows that ask for one unit each are cut, no faster than
    the port's cut tokens.

    Every grant is cut to R, one unit, and charges one unit, so the port's balance alone would
    let it grant every few cycles. It earns a credit every 64 cycles and a cut token every 16. A
    pick that finds no cut token puts the flow at the back of its list, and the port waits for
    its next token. Each flow ends with exactly one grant of one unit, the cuts never run ahead
    of the tokens earned, and every flow is served within the first statuses' period.
    """
    env = EschedEnv(dut, "cut-tokens")
    await env.start()
    rate = 1024
    period = 1000
    await env.reg_access(SHAPER_RATE + PORT, rate)
    await env.reg_access(IDLE_BUDGET, 0)
    flows = list(range(8, 24))
    voqs = [100 + index for index in range(len(flows))]
    for flow, voq in zip(flows, voqs):
        await env.add_flow(flow, SOURCE, voq, PORT, 1)
    entries = [(BASE + 1, BASE)] * 8
    for first in (8, 16):
        await env.send_status(SOURCE, first, SESSION_A, entries)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    done = False
    cocotb.start_soon(repeat_statuses(env, 1, period, lambda: done))
    while any(not env.grants(voq) for voq in voqs):
        assert env.cycle - start < WINDOW, "small flows not granted"
        await env.clocks(1)
    await env.clocks(WINDOW - (env.cycle - start))
    done = True
    dut.running.value = 0
    await env.clocks(period + 20)

    for voq in voqs:
        values = [g - BASE for _, g in env.grants(voq)]
        assert values == [1], f"VOQ {voq}: granted {values}, expected one cut grant of 1 unit"
    cuts = check_cuts_follow_tokens(env, voqs, start, BASE, rate)
    counted = await env.reg_access(BUDGET_CUTS)
    dut._log.info("%d cut grants over cycles %d to %d, BUDGET_CUTS %d", len(cuts),
                  cuts[0] - start, cuts[-1] - start, counted)
    assert counted == len(voqs), f"BUDGET_CUTS {counted}, expected {len(voqs)}"
    assert cuts[-1] - start > (len(voqs) - 2) * token_period(rate), \
        "every cut found a token, the hold was not exercised"
    assert cuts[-1] - start < period, "a held flow waited for its next status"


@cocotb.test()
async def idle_starts_at_budget(dut):
    """Sixteen flows that turn busy in the same two status cells share a budget for eight.

    Each flow asks for 4 units and the budget holds exactly eight flows of 28 idle units and 144
    of overdraft. Eight flows get whole credits. The other eight are cut to their 4 units, no
    faster than the cut tokens allow, after their statuses are sent again. The idle credit never
    passes the budget, and the port pays 4 units for each flow.
    """
    env = EschedEnv(dut, "idle-starts")
    await env.start()
    per_flow = CREDIT_UNITS - 4 + MAX_PKT_UNITS
    budget = 8 * per_flow
    await heavy_setup(env, budget)
    flows = list(range(8, 24))
    voqs = [100 + index for index in range(len(flows))]
    for flow, voq in zip(flows, voqs):
        await env.add_flow(flow, SOURCE, voq, PORT, 1)
    entries = [(BASE + 4, BASE)] * 8
    for first in (8, 16):
        await env.send_status(SOURCE, first, SESSION_A, entries)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    done = False
    cocotb.start_soon(repeat_statuses(env, 4, 200, lambda: done))
    while any(not env.grants(voq) for voq in voqs):
        assert env.cycle - start < WINDOW, "small flows not granted"
        await env.clocks(1)
    await env.clocks(WINDOW - (env.cycle - start))
    done = True
    end = env.cycle
    dut.running.value = 0
    await env.clocks(220)

    finals = {voq: [g - BASE for _, g in env.grants(voq)] for voq in voqs}
    whole = [voq for voq, values in finals.items() if values == [CREDIT_UNITS]]
    cut = [voq for voq, values in finals.items() if values == [4]]
    dut._log.info("whole credits to %d flows, cut grants to %d", len(whole), len(cut))
    assert len(whole) + len(cut) == len(voqs), f"unexpected grants {finals}"
    assert len(whole) == 8, f"{len(whole)} flows got whole credits, the budget holds 8"
    check_cuts_follow_tokens(env, voqs, start, BASE)
    peak = await env.reg_access(IDLE_PEAK)
    assert peak <= budget, f"IDLE_PEAK {peak} above the budget {budget}"

    check_port_paid(env, start, end, 4 * len(voqs), "idle starts")


@cocotb.test()
async def held_flow_takes_its_turn(dut):
    """Three flows of a port take its cut tokens in turn, so none starves.

    The port earns one token every 64 cycles and the idle budget is 0, so every grant is cut.
    Flows 8 and 16 ask for 4 more units in every refresh period and flow 24 asks for 4 units
    once. Their statuses arrive every period in that order, 10 cycles apart. Flow 24 is
    granted within the port's first credit (256 cycles) and three token periods of its first
    status, and the cuts never run ahead of the tokens earned.
    """
    env = EschedEnv(dut, "held-turn")
    await env.start()
    rate = 256
    await env.reg_access(SHAPER_RATE + PORT, rate)
    await env.reg_access(IDLE_BUDGET, 0)
    flows = [8, 16, 24]
    voqs = [100, 101, 102]
    for flow, voq in zip(flows, voqs):
        await env.add_flow(flow, SOURCE, voq, PORT, 1)
    requests = [BASE, BASE, BASE]
    for flow, request in zip(flows, requests):
        await env.send_status(SOURCE, flow, SESSION_A, [(request, BASE)] + [(0, 0)] * 7)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    periods = 12
    for period in range(periods):
        requests[0] += 4
        requests[1] += 4
        if period == 0:
            requests[2] += 4
        for flow, voq, request in zip(flows, voqs, requests):
            granted = env.grants(voq)
            credit = granted[-1][1] if granted else BASE
            await env.send_status(SOURCE, flow, SESSION_A, [(request, credit)] + [(0, 0)] * 7)
            await env.clocks(10)
        await env.clocks(425 - 30)
    end = env.cycle
    dut.running.value = 0
    await env.clocks(40)

    late = env.grants(102)
    dut._log.info("flow 24 granted %s, flows 8 and 16 granted %d and %d times",
                  [(cycle - start, g - BASE) for cycle, g in late], len(env.grants(100)),
                  len(env.grants(101)))
    assert late and late[0][1] == BASE + 4, f"flow 24 granted {late}"
    allowed = 65536 // rate + 3 * token_period(rate) + 64
    assert late[0][0] - start <= allowed, \
        f"flow 24 granted {late[0][0] - start} cycles after its status, {allowed} allowed"
    for voq in voqs[:2]:
        assert env.grants(voq), f"VOQ {voq} never granted"
    cuts = check_cuts_follow_tokens(env, voqs, start, BASE, rate)
    dut._log.info("%d cut grants in %d cycles, %d tokens earned", len(cuts), end - start,
                  tokens_by(end - start, rate))


@cocotb.test()
async def cut_token_kept_over_stop(dut):
    """A port stopped just after it decides a cut grant keeps its token, so the grant still finds
    it.

    Sixteen flows ask for one more unit before each trial, with the idle budget at 0. Each trial
    runs the port for 6 to 17 cycles, which stops it around its first pick, decision and grant.
    The checker's cut token assertion must hold, and the cuts never run ahead of the tokens
    earned while running.
    """
    env = EschedEnv(dut, "cut-stop")
    await env.start()
    await env.reg_access(SHAPER_RATE + PORT, RATE)
    await env.reg_access(IDLE_BUDGET, 0)
    flows = list(range(8, 24))
    voqs = [100 + index for index in range(len(flows))]
    for flow, voq in zip(flows, voqs):
        await env.add_flow(flow, SOURCE, voq, PORT, 1)
    running_cycles = 0
    tokens = 0
    for request, length in enumerate(range(6, 18), 1):
        for first in (8, 16):
            entries = []
            for voq in range(100 + first - 8, 108 + first - 8):
                granted = env.grants(voq)
                entries.append((BASE + request, granted[-1][1] if granted else BASE))
            await env.send_status(SOURCE, first, SESSION_A, entries)
        dut.running.value = 1
        await env.clocks(length)
        dut.running.value = 0
        running_cycles += length
        tokens += tokens_by(length)
        await env.clocks(40)

    cuts = [cycle for voq in voqs for cycle, g in env.grants(voq) if (g - BASE) % CREDIT_UNITS]
    dut._log.info("%d cut grants in %d running cycles, %d tokens earned", len(cuts),
                  running_cycles, tokens)
    assert cuts, "no cut grant"
    assert len(cuts) <= tokens + TOKEN_CAP, f"{len(cuts)} cut grants against {tokens} tokens"


@cocotb.test()
async def pick_after_adoption_behind(dut):
    """A listed flow whose R falls behind G by an adoption grants nothing when it is picked.

    Sixteen flows ask for 10 units while the port is stopped, so they are listed. A status with C
    newer than G then adopts R 10 units and G 30 units past the base. The picks that follow
    grant nothing, return their whole credit and take the flows off their lists, so the heavy
    flow receives everything the port earns.
    """
    env = EschedEnv(dut, "adopt-behind")
    await env.start()
    await heavy_setup(env, 0xFFFFFF)
    flows = list(range(8, 24))
    voqs = [100 + index for index in range(len(flows))]
    for flow, voq in zip(flows, voqs):
        await env.add_flow(flow, SOURCE, voq, PORT, 1)
    for first in (8, 16):
        await env.send_status(SOURCE, first, SESSION_A, [(BASE + 10, BASE)] * 8)
    for first in (8, 16):
        await env.send_status(SOURCE, first, SESSION_A, [(BASE + 10, BASE + 30)] * 8)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    await env.clocks(WINDOW)
    end = env.cycle
    dut.running.value = 0
    await env.clocks(20)

    for voq in voqs:
        assert not env.grants(voq), f"VOQ {voq} granted {env.grants(voq)} with R behind G"
    check_port_paid(env, start, end, 0, "after the adoption")
    adoptions = await env.reg_access(ADOPTIONS)
    assert adoptions == 1 + 2 * len(flows), f"ADOPTIONS {adoptions}"


@cocotb.test()
async def credit_entries_follow_credits(dut):
    """A port issues at most five credit entries a credit, and its cut grants may follow requests
    faster than one a credit.

    Sixteen flows of one port ask for one more unit every 50 cycles with the idle budget at 0, so
    every grant is cut, and the port earns a credit every eight cycles. Over 3,000 cycles the
    entries of the port stay within the credits earned plus two and the cut tokens earned plus
    eight, and the cut grants outnumber the credits earned.
    """
    env = EschedEnv(dut, "entry-bound")
    await env.start()
    await env.reg_access(SHAPER_RATE + PORT, RATE)
    await env.reg_access(IDLE_BUDGET, 0)
    flows = list(range(8, 24))
    voqs = [100 + index for index in range(len(flows))]
    for flow, voq in zip(flows, voqs):
        await env.add_flow(flow, SOURCE, voq, PORT, 1)
    for first in (8, 16):
        await env.send_status(SOURCE, first, SESSION_A, [(BASE, BASE)] * 8)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    request = 0
    while env.cycle - start < WINDOW:
        request += 1
        for first in (8, 16):
            entries = []
            for voq in range(100 + first - 8, 108 + first - 8):
                granted = env.grants(voq)
                entries.append((BASE + request, granted[-1][1] if granted else BASE))
            await env.send_status(SOURCE, first, SESSION_A, entries)
        await env.clocks(50)
    end = env.cycle
    dut.running.value = 0
    await env.clocks(40)

    entries = [cycle for voq in voqs for cycle, _ in env.grants(voq) if start <= cycle <= end]
    credits = (end - start) * RATE // 65536
    bound = credits + 2 + tokens_by(end - start) + TOKEN_CAP
    dut._log.info("%d credit entries in %d cycles, %d credits earned, at most %d entries",
                  len(entries), end - start, credits, bound)
    assert len(entries) <= bound, f"{len(entries)} credit entries against a bound of {bound}"
    assert len(entries) > credits, f"{len(entries)} cut grants, no more than the {credits} credits"
    check_cuts_follow_tokens(env, voqs, start, BASE)

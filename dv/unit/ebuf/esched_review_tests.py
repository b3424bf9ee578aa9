"""Egress credit scheduler tests of the shaper charge review cases"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from esched_charge_tests import check_port_paid, earned_units, heavy_setup
from esched_credit_case_tests import SourceModel
from esched_scoreboard import BALANCE_CAP, BALANCE_FLOOR, CREDIT_STEPS, UNIT_STEPS
from esched_tests import (ADOPTIONS, BUDGET_CUTS, CREDIT_UNITS, IDLE_BUDGET, IDLE_PEAK, IDLE_TOTAL,
                          MAX_PKT_UNITS, RESENDS, SHAPER_RATE, EschedEnv)

SOURCE = 6
SESSION_A = 0x52
SESSION_B = 0x53
BASE = 20_000
PORT = 2
RATE = 8192
OTHER_SOURCE = 5
EMPTY = [(0, 0)] * 7

# First dormant visit of an empty VOQ after a source reset: IDLE_FORFEIT of 8 refresh periods
DORMANT_CYCLES = 8 * 425

# Refund of a pick's unused units, in cycles after the pick
REFUND_DELAY = 5

# Full-size reset value of IDLE_BUDGET, which holds 26 flows of 28 idle units and an overdraft
FULL_IDLE_BUDGET = 4608

# Cycles between a status that charges a port and the next status, so that the charge is in the
# balance before a new request can be picked
STATUS_SETTLE = 40

# Cycles from a status to the first grant it allows: status intake, flow table and grant pipeline
DECISION_SLACK = 24


class StimulusError(Exception):
    """A test of an expected failure went wrong before its figure, which must not count as the
    expected failure."""


class DecisionMonitor:
    """Cycles of the scheduler's grant decisions."""

    def __init__(self, env):
        self.env = env
        self.cycles = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.grant_decide.value):
                self.cycles.append(self.env.cycle)


def predicted_picks(rate, charges, refund_delay, list_gap=3):
    """Pick cycles of a port that starts at a balance of 0 and picks one flow of its own list for
    each charge, in order, as soon as it holds one credit. Each pick takes a credit and gets back
    what its grant did not charge refund_delay cycles later."""
    balance = 0
    refunds = {}
    picks = []
    cycle = 0
    last_pick = {}
    while len(picks) < len(charges) and cycle < 10_000:
        cycle += 1
        balance = min(BALANCE_CAP, balance + rate + refunds.pop(cycle, 0))
        index = len(picks)
        ready = cycle - last_pick.get(index, -list_gap) >= list_gap
        if balance >= CREDIT_STEPS and ready:
            balance -= CREDIT_STEPS
            refunds[cycle + refund_delay] = CREDIT_STEPS - charges[index] * UNIT_STEPS
            last_pick[index] = cycle
            picks.append(cycle)
    return picks


def pick_gaps(count, refund_delay):
    """Cycles between the picks of `count` flows that ask for 4 units each, at RATE."""
    picks = predicted_picks(RATE, [4] * count, refund_delay)
    return [b - a for a, b in zip(picks, picks[1:])]


def cycles_to_credit(balance, rate):
    """Cycles a port with `balance` steps needs to hold one credit again."""
    return max(0, -(-(CREDIT_STEPS - balance) // rate))


@cocotb.test()
async def refund_usable_five_cycles_after_pick(dut):
    """The unused part of a pick's credit can be used by a pick five cycles after the pick.

    Four flows in four classes of one port each ask for 4 units, and the port starts from a
    balance of 0 at 4 units a cycle. Each pick takes a credit, so without the refund of 28 units
    the picks would be 8 cycles apart. With the refund usable five cycles after the pick, the
    decisions are 5, 4 and 1 cycles apart.
    """
    env = EschedEnv(dut, "refund-timing")
    await env.start()
    monitor = DecisionMonitor(env)
    await env.reg_access(SHAPER_RATE + PORT, RATE)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)
    voqs = [100, 101, 102, 103]
    for index, voq in enumerate(voqs):
        await env.add_flow(8 + index, SOURCE, voq, PORT, 1 + index)
    await env.send_status(SOURCE, 8, SESSION_A, [(BASE + 4, BASE)] * 4 + [(0, 0)] * 4)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    await env.clocks(200)
    dut.running.value = 0
    await env.clocks(20)

    # Compare the gaps between decisions with those of the model
    decisions = [cycle - start for cycle in monitor.cycles if cycle >= start]
    gaps = [b - a for a, b in zip(decisions, decisions[1:])]
    want = pick_gaps(len(voqs), REFUND_DELAY)
    dut._log.info("decisions at %s after the start, gaps %s, model gaps %s", decisions, gaps,
                  want)
    for voq in voqs:
        values = [g - BASE for _, g in env.grants(voq)]
        if values != [CREDIT_UNITS]:
            raise StimulusError(f"VOQ {voq}: granted {values}")
    if len(decisions) != len(voqs):
        raise StimulusError(f"{len(decisions)} grant decisions for {len(voqs)} grants")
    fits = [delay for delay in range(1, 9) if pick_gaps(len(voqs), delay) == gaps]
    assert gaps == want, f"decisions {gaps} cycles apart, the refund after {REFUND_DELAY} " \
                         f"cycles gives {want}, a refund after {fits} cycles fits"


async def debt_case(dut, name, spent_units, rate, flows=1, statuses=1, charge_rate=None):
    """A port at a full balance of two credits is charged `spent_units` by each of `flows` flows
    in each of `statuses` status cells, at `charge_rate` if given. Then the port runs at `rate`
    and gets a heavy flow, whose first grant waits until the balance holds one credit again."""
    env = EschedEnv(dut, name)
    await env.start()
    monitor = DecisionMonitor(env)
    fill_rate = charge_rate or rate
    await env.reg_access(SHAPER_RATE + PORT, fill_rate)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)
    await env.add_flow(0, SOURCE, 300, PORT, 0)
    for index in range(flows):
        await env.add_flow(8 + index, SOURCE, 100 + index, PORT, 1)
    idle = spent_units * statuses
    empty = [(0, 0)] * (8 - flows)

    # Restore idle credit by adoption while the port fills to two credits
    dut.running.value = 1
    await env.send_status(SOURCE, 8, SESSION_A, [(BASE, BASE + idle)] * flows + empty)
    await env.clocks(2 * CREDIT_STEPS // fill_rate + 20)
    assert not env.cells, "credit sent with no request"

    # Show the idle credit spent, then ask for credit on the heavy flow
    shown = env.cycle
    for step in range(1, statuses + 1):
        spent = BASE + spent_units * step
        await env.send_status(SOURCE, 8, SESSION_A, [(spent, BASE + idle)] * flows + empty)
    charged = env.cycle
    if charge_rate:
        await env.reg_access(SHAPER_RATE + PORT, rate)
    switched = env.cycle
    await env.clocks(STATUS_SETTLE)
    await env.send_status(SOURCE, 0, SESSION_A, [(BASE + 1_000_000, BASE)] + EMPTY)

    # Work out the balance at the rate switch and the wait for one credit
    total = spent_units * flows * statuses
    balance = max(BALANCE_FLOOR, BALANCE_CAP - total * UNIT_STEPS)
    balance += fill_rate * (switched - charged)
    expected = max(cycles_to_credit(balance, rate), STATUS_SETTLE)
    limit = expected + DECISION_SLACK + 200
    while not env.grants(300):
        assert env.cycle - switched < limit, \
            f"no grant {env.cycle - switched} cycles after a charge of {total} units, " \
            f"{expected} expected"
        await env.clocks(1)
    decision = [cycle for cycle in monitor.cycles if cycle >= switched][0]
    waited = decision - switched
    dut.running.value = 0
    await env.clocks(20)
    dut._log.info("%d units charged from a full balance in %d cycles: first grant decided %d "
                  "cycles after the charge, the balance of %.2f credits needs %d cycles", total,
                  charged - shown, waited, balance / CREDIT_STEPS, expected)
    assert not [g for voq in range(100, 100 + flows) for _, g in env.grants(voq)], \
        "a spending flow was granted"
    assert expected <= waited <= expected + DECISION_SLACK, \
        f"first grant {waited} cycles after a charge of {total} units, {expected} to " \
        f"{expected + DECISION_SLACK} expected"


@cocotb.test()
async def balance_debt_after_status_charge(dut):
    """A status that shows 200 idle units spent on each of eight flows leaves the port 48 credits
    in debt, and the port grants nothing until it has earned one credit again."""
    await debt_case(dut, "balance-debt", 200, 8192, flows=8)


@cocotb.test()
async def balance_debt_one_entry(dut):
    """A status that shows 3,200 idle units spent on one flow leaves the port 98 credits in debt."""
    await debt_case(dut, "balance-debt-one", 100 * CREDIT_UNITS, 32768)


@cocotb.test()
async def balance_floor_after_restored_idle(dut):
    """Eight flows that adoption gave 5,000 idle units each show them spent in 25 statuses, 40,000
    units in all. The balance stops at -1,024 credits, so the port grants again after 1,025
    credits and not after 1,250."""
    await debt_case(dut, "balance-floor", 200, 65535, flows=8, statuses=25, charge_rate=64)


@cocotb.test()
async def stale_request_after_source_reset(dut):
    """After a source reset, its flow's old request is granted and charged until the first status
    of the new session.

    Flow 8 asks for 500 credits and flow 9, of another source, has a deep backlog, both in class 1
    of one port. The source of flow 8 is reset at the start of the window and sends its next
    status, E and C of 0 in a new session, 3,400 cycles later, as an empty VOQ does at its first
    dormant visit. Until then both
    flows share the port, flow 8's credits echo the old session and the source ignores every one
    of them. After the adoption flow 8 gets nothing, and flow 9 takes every credit.
    """
    env = EschedEnv(dut, "stale-request")
    await env.start()
    await env.reg_access(SHAPER_RATE + PORT, RATE)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)
    await env.add_flow(8, SOURCE, 100, PORT, 1)
    await env.add_flow(9, OTHER_SOURCE, 101, PORT, 1)
    await env.send_status(SOURCE, 8, SESSION_A, [(BASE + 500 * CREDIT_UNITS, BASE)] + EMPTY)
    await env.send_status(OTHER_SOURCE, 8, SESSION_A,
                          [(0, 0), (BASE + 1_000_000, BASE)] + EMPTY[1:])
    await env.clocks(20)
    adopted = await env.reg_access(ADOPTIONS)
    source = SourceModel(SESSION_B)

    # Reset the source as the window starts, and adopt its first status a dormant visit later
    dut.running.value = 1
    reset = env.cycle
    await env.clocks(DORMANT_CYCLES)
    await env.send_status(SOURCE, 8, SESSION_B, [(0, 0)] + EMPTY)
    adoption = env.cycle
    await env.clocks(2000)
    end = env.cycle
    dut.running.value = 0
    await env.clocks(20)

    stale = [(cycle, g) for cycle, g in env.grants(100)]
    before = [entry for entry in stale if entry[0] <= adoption + DECISION_SLACK]
    after = [entry for entry in stale if entry[0] > adoption + DECISION_SLACK]
    values = [g - BASE for _, g in before]
    assert values == list(range(CREDIT_UNITS, CREDIT_UNITS * (len(values) + 1), CREDIT_UNITS)), \
        f"stale flow granted {values}"
    assert not after, f"stale flow granted {after} after its adoption"
    for cell in env.cells:
        if any(voq == 100 for voq, _ in cell["entries"]):
            assert cell["session"] == SESSION_A, "stale credit echoes the new session"
        source.take({"session": cell["session"],
                     "entries": [(voq, g) for voq, g in cell["entries"] if voq == 100]})
    assert source.accepted == 0 and source.ignored == len(stale), \
        f"source accepted {source.accepted} and ignored {source.ignored} of {len(stale)}"

    # Share of the stale flow before the adoption, and the heavy flow's share after it
    share = earned_units(adoption - reset) / CREDIT_UNITS / 2
    heavy_after = len([c for c, _ in env.grants(101) if adoption + DECISION_SLACK < c <= end])
    earned_after = earned_units(end - adoption - DECISION_SLACK) / CREDIT_UNITS
    dut._log.info("%d stale credits in %d cycles until the adoption, half the port's %.1f is "
                  "%.1f; afterwards the heavy flow took %d of %.1f credits", len(before),
                  adoption - reset, 2 * share, share, heavy_after, earned_after)
    assert abs(len(before) - share) <= 2, f"{len(before)} stale credits, {share:.1f} expected"
    assert abs(heavy_after - earned_after) <= 3, \
        f"heavy flow took {heavy_after} credits after the adoption, {earned_after:.1f} earned"
    assert await env.reg_access(ADOPTIONS) == adopted + 1, "new session not adopted once"


@cocotb.test()
async def source_ignores_credit(dut):
    """A source that sends 2,000 units beyond its credit is not policed, and its port pays for
    them only through the grants that the status showing them asks for.

    Flow 8 asks for 4 units and is granted a whole credit. Its next status shows E 2,000 units
    past G with C at G, as a source that ignores C would report. The 28 idle units are charged
    at the status and the other 2,000 units become a request, granted in 63 credits, and
    IDLE_TOTAL never counts them. A heavy flow on the port takes what the port earned less the
    2,032 units the flow is charged in all.
    """
    env = EschedEnv(dut, "ignores-credit")
    await env.start()
    budget = 4 * (CREDIT_UNITS - 4 + MAX_PKT_UNITS)
    await heavy_setup(env, budget)
    await env.add_flow(8, SOURCE, 100, PORT, 1)
    await env.send_status(SOURCE, 8, SESSION_A, [(BASE + 4, BASE)] + EMPTY)
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    while not env.grants(100):
        await env.clocks(1)
    await env.clocks(40)
    excess = 2000
    await env.send_status(SOURCE, 8, SESSION_A,
                          [(BASE + CREDIT_UNITS + excess, BASE + CREDIT_UNITS)] + EMPTY)
    samples = []
    for _ in range(12):
        await env.clocks(250)
        samples.append(await env.reg_access(IDLE_TOTAL))
    end = env.cycle
    dut.running.value = 0
    await env.clocks(20)

    # Work out the grants of the excess from R and G, as a request
    requested = BASE + CREDIT_UNITS + excess
    granted = BASE + CREDIT_UNITS
    want = [CREDIT_UNITS]
    while granted - requested < 0:
        granted += CREDIT_UNITS
        want.append(granted - BASE)
    values = [g - BASE for _, g in env.grants(100)]
    dut._log.info("flow 8 granted %d credits, last G %d, IDLE_TOTAL samples %s", len(values),
                  values[-1], samples)
    assert values == want, f"flow 8 granted {values}, expected {want}"
    assert max(samples) <= budget, f"IDLE_TOTAL up to {max(samples)}, budget {budget}"
    idle_left = granted - requested + MAX_PKT_UNITS
    assert samples[-1] == idle_left, f"IDLE_TOTAL {samples[-1]}, {idle_left} expected"
    for register, name in ((BUDGET_CUTS, "BUDGET_CUTS"), (RESENDS, "RESENDS")):
        value = await env.reg_access(register)
        assert value == 0, f"{name} {value}"

    check_port_paid(env, start, end, 4 + (CREDIT_UNITS - 4) + excess, "flow 8")


@cocotb.test()
async def idle_starts_26_at_budget(dut):
    """Twenty-six flows that hold idle credit at IDLE_BUDGET all start idle in one cycle, and the
    bounds hold.

    With IDLE_BUDGET at 4,608 units, 26 flows that ask for 4 units each hold 28 idle units and
    the 144 of an overdraft, 4,472 in all, and a 27th is cut to its 4 units. The 26 then spend
    their idle credit and overdraw by 143 units each in the same cycle, which their next
    statuses show together. The data sent beyond the requests, 26 x 171 units, is within the
    budget, each flow is charged its 28 idle units at the status and its 143 units by the grants
    that follow, and IDLE_PEAK never passes the budget.
    """
    env = EschedEnv(dut, "idle-starts-26")
    await env.start()
    await heavy_setup(env, FULL_IDLE_BUDGET)
    count = 26
    flows = list(range(8, 8 + count + 1))
    voqs = [100 + index for index in range(len(flows))]
    for flow, voq in zip(flows, voqs):
        await env.add_flow(flow, SOURCE, voq, PORT, 1)
    for first in range(8, 8 + len(flows), 8):
        width = min(8, 8 + len(flows) - first)
        await env.send_status(SOURCE, first, SESSION_A,
                              [(BASE + 4, BASE)] * width + [(0, 0)] * (8 - width))
    await env.clocks(20)

    dut.running.value = 1
    start = env.cycle
    while any(not env.grants(voq) for voq in voqs):
        assert env.cycle - start < 3000, "small flows not granted"
        await env.clocks(1)
    await env.clocks(40)
    per_flow = CREDIT_UNITS - 4 + MAX_PKT_UNITS
    total = await env.reg_access(IDLE_TOTAL)
    firsts = [env.grants(voq)[0][1] - BASE for voq in voqs]
    whole = [voq for voq, first in zip(voqs, firsts) if first == CREDIT_UNITS]
    dut._log.info("whole credits to %d flows, IDLE_TOTAL %d of %d", len(whole), total,
                  FULL_IDLE_BUDGET)
    assert len(whole) == count and firsts.count(4) == 1, f"first grants {firsts}"
    assert total == count * per_flow, f"IDLE_TOTAL {total}, expected {count * per_flow}"

    # Start every flow that holds idle credit in one cycle, overdrawing by 143 units
    overdraft = MAX_PKT_UNITS - 1
    started = [flow for flow, voq in zip(flows, voqs) if voq in whole]
    shown = {}
    for first in range(8, 8 + len(flows), 8):
        entries = []
        for flow in range(first, first + 8):
            voq = voqs[flow - 8] if flow - 8 < len(voqs) else None
            if flow in started:
                shown[voq] = BASE + CREDIT_UNITS + overdraft
                entries.append((shown[voq], BASE + CREDIT_UNITS))
            elif voq is not None:
                entries.append((BASE + 4, BASE + 4))
            else:
                entries.append((0, 0))
        await env.send_status(SOURCE, first, SESSION_A, entries)
    sent_beyond = count * (CREDIT_UNITS - 4 + overdraft)
    assert sent_beyond <= FULL_IDLE_BUDGET
    await env.clocks(3500)
    end = env.cycle
    dut.running.value = 0
    await env.clocks(20)

    # Work out each flow's grants and the idle sum after them, in order of the last grants
    idle_sum = 0
    for voq, requested in shown.items():
        values = [g - BASE for _, g in env.grants(voq)]
        granted = BASE + CREDIT_UNITS
        want = [CREDIT_UNITS]
        while granted - requested < 0:
            granted += CREDIT_UNITS
            want.append(granted - BASE)
        idle_sum += granted - requested + MAX_PKT_UNITS
        assert values == want, f"VOQ {voq}: granted {values}, expected {want}"
    assert idle_sum <= FULL_IDLE_BUDGET, "the model cuts no final grant, so the test is wrong"
    total = await env.reg_access(IDLE_TOTAL)
    peak = await env.reg_access(IDLE_PEAK)
    cuts = await env.reg_access(BUDGET_CUTS)
    dut._log.info("%d units sent beyond requests, IDLE_TOTAL %d (model %d), IDLE_PEAK %d, "
                  "BUDGET_CUTS %d", sent_beyond, total, idle_sum, peak, cuts)
    assert total == idle_sum, f"IDLE_TOTAL {total}, expected {idle_sum}"
    assert peak <= FULL_IDLE_BUDGET, f"IDLE_PEAK {peak} above {FULL_IDLE_BUDGET}"
    assert cuts == 1, f"BUDGET_CUTS {cuts}, expected the one cut of the 27th flow"

    check_port_paid(env, start, end, count * (4 + (CREDIT_UNITS - 4) + overdraft) + 4,
                    "small flows")


@cocotb.test()
async def scoreboard_mixed_load(dut):
    """The shaper scoreboard follows four ports through grants, cut grants, status charges,
    returns, port_full and a stop.

    Ports 0 to 3 run at four rates with a heavy flow each and eight flows that ask for a few
    units every 300 cycles, with the idle budget low enough that some grants are cut. Packets of
    mixed lengths leave on every port, port 1 is held full for a while and the scheduler is
    stopped once. The scoreboard checks every grant as it leaves, and the test requires it to
    have seen grants, cut grants, status charges and returns on every port.
    """
    env = EschedEnv(dut, "scoreboard-mixed")
    await env.start()
    rates = [8192, 4096, 2048, 16384]
    await env.reg_access(IDLE_BUDGET, 8 * (CREDIT_UNITS + MAX_PKT_UNITS))
    for port, rate in enumerate(rates):
        await env.reg_access(SHAPER_RATE + port, rate)
        await env.add_flow(port, SOURCE, 300 + port, port, 0)
        for index in range(8):
            await env.add_flow(8 + 8 * port + index, SOURCE, 100 + 8 * port + index, port,
                               1 + index % 7)
    await env.send_status(SOURCE, 0, SESSION_A,
                          [(BASE + 1_000_000, BASE)] * 4 + [(0, 0)] * 4)
    requests = {8 + index: BASE for index in range(32)}

    async def small_statuses():
        for round_index in range(12):
            for first in range(8, 40, 8):
                entries = []
                for flow in range(first, first + 8):
                    voq = 100 + flow - 8
                    granted = env.grants(voq)
                    credit = granted[-1][1] if granted else BASE
                    requests[flow] = max(requests[flow], credit) + 1 + (flow + round_index) % 9
                    entries.append((requests[flow], credit))
                await env.send_status(SOURCE, first, SESSION_A, entries)
            await env.clocks(300)

    async def output():
        lengths = [200, 193, 257, 1000, 64, 300, 2049]
        for index in range(900):
            length = lengths[index % len(lengths)]
            user = (index % 4) << 1 | int(index % 11 == 10) << 17
            while length > 0:
                size = min(length, 256)
                length -= size
                dut.out_beat.value = 1
                dut.out_last.value = int(length == 0)
                dut.out_keep.value = (1 << size) - 1
                dut.out_user.value = user
                await env.clocks(1)
            dut.out_beat.value = 0
            await env.clocks(index % 3)

    dut.running.value = 1
    statuses = cocotb.start_soon(small_statuses())
    packets = cocotb.start_soon(output())
    await env.clocks(1200)
    dut.port_full.value = 0b10
    await env.clocks(500)
    dut.port_full.value = 0
    await env.clocks(600)
    dut.running.value = 0
    await env.clocks(60)
    dut.running.value = 1
    await statuses
    await packets
    await env.clocks(200)
    dut.running.value = 0
    await env.clocks(20)

    board = env.scoreboard
    for port, grants, cuts, charged, returned, dropped in board.summary():
        dut._log.info("port %d: %d grants, %d cut, %d units charged, %d bytes returned", port,
                      grants, cuts, charged, returned)
        assert grants >= 20 and charged > 0 and returned > 0, f"port {port} barely exercised"
        assert dropped == 0, f"port {port} dropped charges below the floor"
    assert sum(cuts for _, _, cuts, *_ in board.summary()) > 0, "no cut grant seen"
    assert not board.errors, board.errors[0]

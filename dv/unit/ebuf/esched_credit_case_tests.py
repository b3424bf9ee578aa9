"""Credit model counterexamples replayed on the egress credit scheduler."""

import cocotb

from esched_tests import (ADOPTIONS, BUDGET_CUTS, CREDIT_UNITS, IDLE_BUDGET, IDLE_TOTAL,
                          MAX_PKT_UNITS, REFRESH, RESENDS, SHAPER_RATE, EschedEnv)

COUNT_MOD = 1 << 24
HALF = 1 << 23
SOURCE = 3
EMPTY_ENTRIES = [(0, 0)] * 7


def newer(a, b):
    difference = (a - b) % COUNT_MOD
    return difference != 0 and difference < HALF


class SourceModel:
    """Credit acceptance of the source adapter: its own session and a newer G only."""

    def __init__(self, session):
        self.session = session
        self.credit = {}
        self.accepted = 0
        self.ignored = 0

    def take(self, cell):
        for voq, granted in cell["entries"]:
            if cell["session"] == self.session and newer(granted, self.credit.get(voq, 0)):
                self.credit[voq] = granted
                self.accepted += 1
            else:
                self.ignored += 1


async def expect_register(env, addr, name, want):
    value = await env.reg_access(addr)
    env.dut._log.info("%s reads %d", name, value)
    assert value == want, f"{name} reads {value}, expected {want}"


@cocotb.test()
async def credit_behind_rollback(dut):
    """A status that trails the credits in flight does not roll G back."""
    env = EschedEnv(dut, "behind-rollback")
    await env.start()
    await env.add_flow(0, SOURCE, 0, 0, 0)
    await env.reg_access(SHAPER_RATE + 0, 6554)

    # Synchronize flow 0 at R 0, G 0, then raise R to 400
    await env.send_status(SOURCE, 0, 5, [(0, 0)] + EMPTY_ENTRIES)
    await env.send_status(SOURCE, 0, 5, [(400, 0)] + EMPTY_ENTRIES)
    await env.clocks(20)
    await expect_register(env, ADOPTIONS, "ADOPTIONS", 1)

    # Grant five credits, then hold the port so G stays put
    dut.running.value = 1
    for _ in range(400):
        if len(env.grants(0)) >= 5:
            break
        await env.clocks(1)
    dut.port_full.value = 1
    await env.clocks(20)
    sent = [g for _, g in env.grants(0)]
    granted = sent[-1]
    first_grant_cycle = env.grants(0)[0][0]
    dut._log.info("G sent before the lagging status: %s", sent)
    assert sent == [CREDIT_UNITS * (k + 1) for k in range(len(sent))], f"grants {sent}"
    assert granted >= 160, f"G {granted}, the case needs at least 160"

    # Deliver the status that left before the grants, C 0 trails G
    lag = env.cycle - first_grant_cycle
    dut._log.info("status with C 0 arrives %d cycles after the first grant, G %d", lag, granted)
    assert lag < 425, "first grant older than a refresh period, a resend would be allowed"
    await env.send_status(SOURCE, 0, 5, [(400, 0)] + EMPTY_ENTRIES)
    await env.clocks(100)
    await expect_register(env, ADOPTIONS, "ADOPTIONS", 1)
    await expect_register(env, RESENDS, "RESENDS", 0)
    assert len(env.grants(0)) == len(sent), "credit sent after the lagging status"

    # Deliver the credits to the source and report its C
    source = SourceModel(5)
    for cell in env.cells:
        source.take(cell)
    assert source.credit.get(0) == granted, f"source C {source.credit.get(0)}, expected {granted}"
    await env.send_status(SOURCE, 0, 5, [(400, granted)] + EMPTY_ENTRIES)
    await env.clocks(50)
    await expect_register(env, ADOPTIONS, "ADOPTIONS", 1)

    # Release the port and check grants continue above the source's C
    dut.port_full.value = 0
    dut.out_beat.value = 0
    dut.out_last.value = 0
    dut.out_keep.value = 0
    dut.out_user.value = 0
    for _ in range(400):
        if len(env.grants(0)) > len(sent):
            break
        await env.clocks(1)
    following = env.grants(0)[len(sent)][1]
    dut._log.info("next G after the port is released: %d", following)
    assert following == granted + CREDIT_UNITS, \
        f"next G {following}, expected {granted + CREDIT_UNITS}: G was rolled back"
    await expect_register(env, RESENDS, "RESENDS", 0)


@cocotb.test()
async def credit_echo_per_flow(dut):
    """Credits of two flows of one source echo each flow's own session."""
    env = EschedEnv(dut, "echo-per-flow")
    await env.start()
    await env.add_flow(0, SOURCE, 0, 0, 0)
    await env.add_flow(8, SOURCE, 8, 0, 0)
    await env.reg_access(SHAPER_RATE + 0, 65535)

    # Hold the idle credit of both grants, so neither is cut at the budget
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)

    # Flow 0 adopts a session 5 status, flow 8 one of session 6 after the source reset
    await env.send_status(SOURCE, 0, 5, [(1, 0)] + EMPTY_ENTRIES)
    await env.send_status(SOURCE, 8, 6, [(1, 0)] + EMPTY_ENTRIES)
    await env.clocks(20)
    await expect_register(env, ADOPTIONS, "ADOPTIONS", 2)

    # Grant both flows in the same packing window
    dut.running.value = 1
    await env.clocks(200)
    for cell in env.cells:
        dut._log.info("cycle %d: credit cell session %d entries %s", cell["cycle"], cell["session"],
                      cell["entries"])
    assert [g for _, g in env.grants(0)] == [CREDIT_UNITS], f"VOQ 0 grants {env.grants(0)}"
    assert [g for _, g in env.grants(8)] == [CREDIT_UNITS], f"VOQ 8 grants {env.grants(8)}"

    # Check every entry echoes its own flow's session
    for cell in env.cells:
        for voq, _ in cell["entries"]:
            want = 5 if voq == 0 else 6
            assert cell["session"] == want, \
                f"VOQ {voq} entry in a cell of session {cell['session']}, expected {want}"

    # Check the source in session 6 takes only flow 8's credit
    source = SourceModel(6)
    for cell in env.cells:
        source.take(cell)
    dut._log.info("source C: %s, ignored %d", source.credit, source.ignored)
    assert source.credit.get(0, 0) == 0, "source took a credit of the previous session"
    assert source.credit.get(8) == CREDIT_UNITS
    assert source.ignored == 1


async def idle_flows(env, flows, budget):
    """Configure flows on port 0 at full rate, one class each, under an idle budget."""
    for index, flow in enumerate(flows):
        await env.add_flow(flow, SOURCE, flow, 0, index)
    await env.reg_access(SHAPER_RATE + 0, 65535)
    await env.reg_access(IDLE_BUDGET, budget)
    env.dut.running.value = 1


async def status(env, flow, enqueued, credit):
    """Status of one flow from the source, in session 5."""
    await env.send_status(SOURCE, flow, 5, [(enqueued, credit)] + EMPTY_ENTRIES)
    await env.clocks(30)


def last_grant(env, flow):
    sent = env.grants(flow)
    return sent[-1][1] if sent else None


@cocotb.test()
async def credit_idle_never_returned(dut):
    """Idle credit held by quiet flows blocks a new flow until their statuses show E equal to C."""
    env = EschedEnv(dut, "idle-never-returned")
    await env.start()
    quiet_a, quiet_b, active = 0, 8, 16
    per_flow = 24 + MAX_PKT_UNITS
    await idle_flows(env, (quiet_a, quiet_b, active), 2 * per_flow + 50)

    # Two flows ask for 8 units each and keep 24 units of idle credit
    await status(env, quiet_a, 108, 100)
    await status(env, quiet_b, 208, 200)
    assert (last_grant(env, quiet_a), last_grant(env, quiet_b)) == (132, 232)
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", 2 * per_flow)

    # A third flow is cut to its request while the budget is held
    await status(env, active, 308, 300)
    assert last_grant(env, active) == 308, f"active flow G {last_grant(env, active)}"

    # One period short of the forfeit the quiet flows still show C above E
    await status(env, quiet_a, 108, 132)
    await status(env, quiet_b, 208, 232)
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", 2 * per_flow)
    await status(env, active, 316, 308)
    assert last_grant(env, active) == 316, "grant not cut while the budget is held"

    # At the forfeit their statuses show E equal to C and the budget is free again
    await status(env, quiet_a, 132, 132)
    await status(env, quiet_b, 232, 232)
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", 0)
    await status(env, active, 324, 316)
    assert last_grant(env, active) == 348, f"active flow G {last_grant(env, active)}"
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", per_flow)
    await expect_register(env, BUDGET_CUTS, "BUDGET_CUTS", 2)
    await expect_register(env, RESENDS, "RESENDS", 0)


@cocotb.test()
async def credit_forfeit_status_lost(dut):
    """A lost status after a forfeit keeps the budget held until the status is repeated."""
    env = EschedEnv(dut, "forfeit-status-lost")
    await env.start()
    quiet, active = 0, 8
    per_flow = 24 + MAX_PKT_UNITS
    await idle_flows(env, (quiet, active), per_flow + 20)
    await status(env, quiet, 108, 100)
    assert last_grant(env, quiet) == 132

    # The status that shows the forfeit (E 132, C 132) is lost, so the budget stays held
    await status(env, active, 308, 300)
    assert last_grant(env, active) == 308, "grant not cut while the quiet flow holds the budget"
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", per_flow)

    # The status repeated IDLE_FORFEIT periods later frees it
    await env.clocks(2 * REFRESH)
    await status(env, quiet, 132, 132)
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", 0)
    await status(env, active, 316, 308)
    assert last_grant(env, active) == 340, f"active flow G {last_grant(env, active)}"


@cocotb.test()
async def credit_forfeit_races(dut):
    """Statuses of the forfeit races as the egress sees them: a credit in flight, an enqueue."""
    env = EschedEnv(dut, "forfeit-races")
    await env.start()
    flow = 0
    per_flow = 24 + MAX_PKT_UNITS
    await idle_flows(env, (flow,), 4 * per_flow)
    await status(env, flow, 108, 100)
    assert last_grant(env, flow) == 132

    # While the credit is in flight the source has nothing to forfeit and the idle credit stays
    await status(env, flow, 108, 100)
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", per_flow)
    await expect_register(env, RESENDS, "RESENDS", 0)

    # The credit lands and is forfeited, then a cell enqueued after the forfeit asks for a grant
    await status(env, flow, 132, 132)
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", 0)
    await status(env, flow, 133, 132)
    assert last_grant(env, flow) == 164, f"G {last_grant(env, flow)}"
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", 31 + MAX_PKT_UNITS)

    # An enqueue that beat the forfeit leaves C above E, which is held as idle credit as before
    await status(env, flow, 133, 164)
    await expect_register(env, IDLE_TOTAL, "IDLE_TOTAL", 31 + MAX_PKT_UNITS)
    await expect_register(env, ADOPTIONS, "ADOPTIONS", 1)


@cocotb.test()
async def credit_probe_handover(dut):
    """A newer credit lost behind one that arrived is still resent."""
    env = EschedEnv(dut, "probe-handover")
    await env.start()
    await env.add_flow(0, SOURCE, 0, 0, 0)
    await env.reg_access(SHAPER_RATE + 0, 65535)
    await env.send_status(SOURCE, 0, 5, [(100, 100)] + EMPTY_ENTRIES)

    # Two grants; the source receives only the first
    await env.send_status(SOURCE, 0, 5, [(164, 100)] + EMPTY_ENTRIES)
    dut.running.value = 1
    while len(env.grants(0)) < 2:
        await env.clocks(1)
    first = env.grants(0)[0][0]
    assert [g for _, g in env.grants(0)] == [132, 164], f"grants {env.grants(0)}"

    # The first credit shows at once, then again half a period later
    await env.send_status(SOURCE, 0, 5, [(164, 132)] + EMPTY_ENTRIES)
    await env.clocks(REFRESH // 2)
    await env.send_status(SOURCE, 0, 5, [(164, 132)] + EMPTY_ENTRIES)
    await env.clocks(20)
    await expect_register(env, RESENDS, "RESENDS", 0)

    # One and a half periods after the grants the lost one is resent
    await env.clocks(first + 3 * REFRESH // 2 - env.cycle)
    await env.send_status(SOURCE, 0, 5, [(164, 132)] + EMPTY_ENTRIES)
    await env.clocks(50)
    sent = [g for _, g in env.grants(0)]
    dut._log.info("G sent: %s", sent)
    assert sent == [132, 164, 164], "the credit lost behind the shown one was not resent"
    await expect_register(env, RESENDS, "RESENDS", 1)

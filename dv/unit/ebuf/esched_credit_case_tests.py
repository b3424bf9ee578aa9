"""Credit model counterexamples replayed on the egress credit scheduler."""

import cocotb

from esched_tests import ADOPTIONS, CREDIT_UNITS, RESENDS, SHAPER_RATE, EschedEnv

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

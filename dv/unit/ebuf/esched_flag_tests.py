"""Per-flow flags of the egress credit scheduler, kept by bank and row."""

import cocotb

from esched_tests import ADOPTIONS, CREDIT_UNITS, FLOW, IDLE_BUDGET, SHAPER_RATE, EschedEnv

# Flows of SIZE_SMALL and SIZE_LAYOUT, eight banks by the low bits of the flow number
FLOWS_BY_SIZE = {0: 128, 1: 64}
BANKS = 8
SOURCE = 4
SESSION = 0x2A
PORT = 2


def voq_of(flow):
    return 200 + flow


def flow_word(flow, source):
    return 1 | source << 1 | voq_of(flow) << 9 | PORT << 20


def expect_grants(env, flow, want):
    sent = [g for _, g in env.grants(voq_of(flow))]
    env.dut._log.info("flow %d (bank %d, row %d): G sent %s", flow, flow % BANKS, flow // BANKS,
                      sent)
    assert sent == want, f"flow {flow}: G sent {sent}, want {want}"


async def expect_adoptions(env, want):
    adoptions = await env.reg_access(ADOPTIONS)
    env.dut._log.info("ADOPTIONS %d", adoptions)
    assert adoptions == want, f"ADOPTIONS {adoptions}, want {want}"


@cocotb.test()
async def status_across_a_row(dut):
    """A status whose flows cross a row boundary applies each entry to its own row of its bank.

    The status starts at flow 29, so banks 5 to 7 take row 3 and banks 0 to 4 take row 4. The
    flows of the same banks in the other row belong to the same source and must see nothing.
    """
    env = EschedEnv(dut, "across-a-row")
    await env.start()
    first = 29
    flows = list(range(first, first + BANKS))
    decoys = [24, 25, 26, 27, 28, 37, 38, 39]
    for flow in flows + decoys:
        await env.add_flow(flow, SOURCE, voq_of(flow), PORT, 0)
    await env.reg_access(SHAPER_RATE + PORT, 32768)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)

    # Ask for one more credit at each lane than at the one before
    base = 1000
    entries = [(base + CREDIT_UNITS * (index + 1), base) for index in range(BANKS)]
    await env.send_status(SOURCE, first, SESSION, entries)
    dut.running.value = 1
    await env.clocks(800)
    await expect_adoptions(env, BANKS)
    for index, flow in enumerate(flows):
        expect_grants(env, flow, [base + CREDIT_UNITS * (k + 1) for k in range(index + 1)])
    for flow in decoys:
        expect_grants(env, flow, [])

    # Clear the valid bit of flow 33 (bank 1, row 4) and keep its source, so only the flag can
    # hold it back, then check its neighbours in the bank and the row
    cleared = flow_word(33, SOURCE) & ~1
    await env.reg_access(FLOW + 33, cleared)
    assert await env.reg_access(FLOW + 33) == cleared, "flow 33 still valid after clearing"
    for flow in (25, 32, 34):
        word = await env.reg_access(FLOW + flow)
        assert word == flow_word(flow, SOURCE), f"FLOW {flow} reads {word:#x} after clearing 33"
    dut._log.info("flow 33 cleared, flows 25, 32 and 34 unchanged")

    # Raise R by two credits everywhere. Every listed flag was cleared by the last grant, so each
    # valid flow joins its list again, and flow 33 takes nothing.
    entries = [(base + CREDIT_UNITS * (index + 3), base + CREDIT_UNITS * (index + 1))
               for index in range(BANKS)]
    await env.send_status(SOURCE, first, SESSION, entries)
    await env.clocks(400)
    await expect_adoptions(env, BANKS)
    for index, flow in enumerate(flows):
        want = [base + CREDIT_UNITS * (k + 1) for k in range(index + 1)]
        if flow != 33:
            want += [base + CREDIT_UNITS * (index + 2), base + CREDIT_UNITS * (index + 3)]
        expect_grants(env, flow, want)
    for flow in decoys:
        expect_grants(env, flow, [])


@cocotb.test()
async def status_past_the_last_flow(dut):
    """Entries past the last flow of the table are dropped, not applied to row 0 of their bank."""
    env = EschedEnv(dut, "past-the-last-flow")
    await env.start()
    last = FLOWS_BY_SIZE[int(dut.LAYOUT_SIZE.value)]
    dut._log.info("testbench built with %d flows", last)
    first = last - 3
    flows = list(range(first, last))
    decoys = list(range(BANKS - len(flows)))
    for flow in flows + decoys:
        await env.add_flow(flow, SOURCE, voq_of(flow), PORT, 0)
    await env.reg_access(SHAPER_RATE + PORT, 32768)
    await env.reg_access(IDLE_BUDGET, 0xFFFFFF)

    base = 3000
    await env.send_status(SOURCE, first, SESSION, [(base + 2 * CREDIT_UNITS, base)] * BANKS)
    dut.running.value = 1
    await env.clocks(400)
    await expect_adoptions(env, len(flows))
    for flow in flows:
        expect_grants(env, flow, [base + CREDIT_UNITS, base + 2 * CREDIT_UNITS])
    for flow in decoys:
        expect_grants(env, flow, [])

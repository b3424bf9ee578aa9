"""Egress latency with the admission by flow credit in place."""

import cocotb
from cocotb.triggers import RisingEdge

from ebuf_env import MC_PORT, POLICE_CEILING, POLICE_START, EbufEnv
from ebuf_model import REL_ABORT, REL_DELIVER, FlowCredit, split_cells
from ebuf_tests import (ADAPTERS, PORTS, adopt_flow, bypass_packets, configure_flow,
                        finish_checked, grant_flow, random_bytes, release_with_gaps, send_checked,
                        store_held, watch_admission)

PORT = 1
GROUP = 9

# Flows of the checked packets, by (source, class)
FLOWS = {(3, 2): 5, (4, 1): 6}


async def measure(env, credit, packets, mcast):
    """Send the packets back to back and return the cycles from the release of each one's last
    cell to its first beat."""
    cells = []
    for index, (source, tclass, size) in enumerate(packets):
        data = random_bytes(env.rng, size)
        if mcast:
            cells += split_cells(data, source, tclass, 0, mcast=True, group=GROUP, entry=index)
        else:
            packet = split_cells(data, source, tclass, PORT)
            kept = [credit.admits(cell) for cell in packet]
            assert all(kept), "the model refuses a packet meant to be admitted"
            cells += packet
    first = len(env.output)
    releases = len(env.eop_releases)
    await env.send_all(cells)
    await env.drain()
    latencies = [packet["first"] - release
                 for packet, release in zip(env.output[first:], env.eop_releases[releases:])]
    assert len(latencies) == len(packets), "a packet did not leave"
    return latencies


@cocotb.test()
async def check_adds_no_latency(dut):
    """Unicast packets of armed flows leave as many cycles after their last release as multicast
    packets of the same sizes to the same port, which the check never looks at. This holds for a
    start alone and for starts with other releases close behind them."""
    env = EbufEnv(dut, "police-latency")
    await env.start()
    credit = FlowCredit()

    # Arm both flows and map the reference group to the same port
    for (source, tclass), flow in FLOWS.items():
        await configure_flow(env, credit, flow, source, PORT, tclass)
        await adopt_flow(env, credit, flow)
    await grant_flow(env, credit, 6, 160)
    await env.reg_write(MC_PORT + GROUP, 0x20 | PORT)
    env.model.mc_port[GROUP] = PORT

    cases = [
        ("start alone, 64 bytes", [(3, 2, 64)]),
        ("start alone, 9,216 bytes", [(3, 2, 9216)]),
        ("start followed by a long packet and a start", [(3, 2, 64), (4, 1, 9216), (3, 2, 64)]),
        ("long packets back to back", [(4, 1, 9216), (3, 2, 4096), (4, 1, 9216)]),
    ]
    for name, packets in cases:
        checked = await measure(env, credit, packets, mcast=False)
        reference = await measure(env, credit, packets, mcast=True)
        dut._log.info("%s: %s cycles checked, %s unchecked", name, checked, reference)
        assert checked == reference, f"{name}: the check adds latency"

    # Show that the flows were checked. Flow 6 has 16 units left, so of two more packets the
    # second is refused.
    kept = [await send_checked(env, credit, split_cells(random_bytes(env.rng, 9216), 4, 1, PORT))
            for _ in range(2)]
    dut._log.info("two more packets of flow 6 after the cases: admitted %s", kept)
    assert kept == [True, False], "the model expected one more packet within the credit"
    assert await finish_checked(env, credit) == 1


def start_delays(name, taken, offered):
    """Match the releases passed on with those taken and return the cycles each checked start
    waited, and the aborts passed on."""
    passed = [entry for entry in offered if entry[3]]
    assert [entry[1] for entry in passed] == [entry[1] for entry in taken], \
        f"{name}: releases reached the release stage out of order or not at all"
    delays = []
    for (cycle, _, meta), (left, _, _, _) in zip(taken, passed):
        if (meta["sop"] and not meta["mcast"] and meta["source"] < ADAPTERS
                and meta["port"] < PORTS):
            delays.append(left - cycle)
    aborts = sum(1 for entry in passed if entry[2] == REL_ABORT)
    return delays, aborts


@cocotb.test()
async def uncached_starts_in_stages(dut):
    """Packets of twelve flows are stored before any is released, so the flow cache cannot keep
    every flow looked up. The starts whose entries were replaced are decided in the stages and
    the others at once. The releases follow back to back and with gaps, so that the stages drain
    between them, and last each cell is released as it is stored. Both paths refuse and charge as
    the model does, with POLICE_START at 0 and grants above a POLICE_CEILING of 100."""
    env = EbufEnv(dut, "police-uncached")
    await env.start()
    credit = FlowCredit()
    await env.reg_write(POLICE_START, 0)
    credit.start = 0
    await env.reg_write(POLICE_CEILING, 100)
    credit.ceiling = 100
    flows = {100 + index: (1 + index, index % 4, index % PORTS) for index in range(12)}
    for flow, (source, tclass, port) in flows.items():
        await configure_flow(env, credit, flow, source, port, tclass)
        await adopt_flow(env, credit, flow)

    # Judge each release in the order the check takes it
    def apply_in_order(op, context, cell):
        admit = credit.admits(cell) if op == REL_DELIVER else True
        key = ("mc", context & 7) if cell.mcast else context
        env.model.release(op, key, cell, admit=admit)

    env.apply = apply_in_order
    env.auto_release = False
    at_once = in_stages = 0
    for round_index, gaps in enumerate(((0,), (0, 0, 1, 2, 3), (0, 1, 2))):
        for index, flow in enumerate(flows):
            await grant_flow(env, credit, flow, 32 * (1 + (index + round_index) % 5))
        order = bypass_packets(env, list(flows.values()), (64, 700, 1500, 4096), 2)
        buffers = await store_held(env, order)
        drops_before = credit.drops
        taken, offered = [], []
        watcher = cocotb.start_soon(watch_admission(dut, taken, offered))
        await release_with_gaps(env, order, buffers, gaps)
        await env.clocks(8)
        watcher.cancel()

        name = f"round {round_index}, gaps {gaps}"
        delays, aborts = start_delays(name, taken, offered)
        refused = credit.drops - drops_before
        dut._log.info("%s: %d cells, start delays %s, %d refused (model %d)", name, len(order),
                      delays, aborts, refused)
        assert len(taken) == len(order), f"{name}: {len(taken)} of {len(order)} cells taken"
        assert aborts == refused, f"{name}: {aborts} aborts, the model refuses {refused}"
        at_once += sum(1 for delay in delays if delay == 0)
        in_stages += sum(1 for delay in delays if delay >= 2)
        await env.drain()

    # Release each cell as it is stored, with gaps. Starts then find their keys looked up while
    # earlier cells of the same key are still decided in the stages.
    env.auto_release = True
    for index, flow in enumerate(flows):
        await grant_flow(env, credit, flow, 32 * (1 + index % 5))
    order = bypass_packets(env, list(flows.values()), (700, 1500, 4096), 3)
    drops_before = credit.drops
    taken, offered = [], []
    watcher = cocotb.start_soon(watch_admission(dut, taken, offered))
    for cell in order:
        await env.send(cell, gap=env.rng.choice((0, 0, 1, 2)))
    while env.releases:
        await RisingEdge(dut.clk)
    await env.clocks(8)
    watcher.cancel()
    delays, aborts = start_delays("released as stored", taken, offered)
    refused = credit.drops - drops_before
    dut._log.info("released as stored: %d cells, start delays %s, %d refused (model %d)",
                  len(order), delays, aborts, refused)
    assert aborts == refused, f"released as stored: {aborts} aborts, the model refuses {refused}"
    at_once += sum(1 for delay in delays if delay == 0)
    in_stages += sum(1 for delay in delays if delay >= 2)

    dut._log.info("%d starts decided at once, %d in the stages", at_once, in_stages)
    assert at_once > 0 and in_stages > 0, "the starts did not take both paths"
    assert credit.drops > 0, "the model refused nothing, so no refusal was tested"
    await finish_checked(env, credit)
    assert len(env.output) == env.model.expected_count()


async def send_later(env, cell, delay):
    await env.clocks(delay)
    await env.send(cell)


@cocotb.test()
async def entry_installed_beside_lookups(dut):
    """A flow whose cache entry was replaced has its later cells looked up in the stages, one
    in two releases, beside a cached flow. A new start of the first flow arrives meanwhile and
    brings its entry back, at each of twelve offsets. A cell of the flow that finds its entry
    while an earlier cell is still in the stages must wait for the stages, so every count and
    POLICE_DROPS match the model."""
    env = EbufEnv(dut, "police-entry-beside-lookups")
    await env.start()
    credit = FlowCredit()
    cached, replaced = (2, 1, 0), (1, 0, 0)
    for flow, (source, tclass, port) in ((100, replaced), (101, cached)):
        await configure_flow(env, credit, flow, source, port, tclass)
        await adopt_flow(env, credit, flow)
        await grant_flow(env, credit, flow, 1024)

    def apply_in_order(op, context, cell):
        admit = credit.admits(cell) if op == REL_DELIVER else True
        env.model.release(op, context, cell, admit=admit)

    env.apply = apply_in_order
    env.auto_release = False
    for offset in range(12):
        # Store the first flow's packet, sixteen other starts to replace its entry, then the
        # cached flow's packet
        first = split_cells(random_bytes(env.rng, 1500), *replaced)
        others = [split_cells(random_bytes(env.rng, 64), 3, tclass, port)[0]
                  for port in range(PORTS) for tclass in range(4)]
        beside = split_cells(random_bytes(env.rng, 1500), *cached)
        buffers = await store_held(env, first + others + beside)
        env.held = []

        # Release the start, let the stages drain, then alternate the two flows
        env.release(REL_DELIVER, buffers[id(first[0])], first[0])
        await env.clocks(6)
        restart = split_cells(random_bytes(env.rng, 64), *replaced)[0]
        sender = cocotb.start_soon(send_later(env, restart, offset))
        for cell_a, cell_b in zip(beside, first[1:] + [None]):
            env.release(REL_DELIVER, buffers[id(cell_a)], cell_a)
            if cell_b is not None:
                env.release(REL_DELIVER, buffers[id(cell_b)], cell_b)
        await sender
        while env.releases or not env.held:
            await RisingEdge(dut.clk)
        for cell in others:
            env.release(REL_DELIVER, buffers[id(cell)], cell)
        for buffer, cell in env.held:
            env.release(REL_DELIVER, buffer, cell)
        env.held = []
        await env.drain()
        dut._log.info("start offered %d cycles into the alternation: %d packets out", offset,
                      len(env.output))

    await finish_checked(env, credit)
    assert len(env.output) == env.model.expected_count()

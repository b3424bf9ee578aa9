"""Egress latency of checked packet starts"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from ebuf_env import ADMIT_DROPS, MC_PORT, POLICE_DROPS, POLICE_START, EbufEnv
from ebuf_model import CELL_BYTES, CREDIT_UNITS, REL_DELIVER, UNIT_BYTES, FlowCredit, split_cells
from ebuf_tests import LATENCY_LIMIT, adopt_flow, configure_flow, grant_flow, random_bytes

# Flows with credit, as (flow, source, port, class)
FLOWS = ((110, 1, 0, 0), (111, 2, 1, 3), (112, 3, 2, 5), (113, 4, 3, 7))

# Flow that is adopted and never granted
STARVED = (120, 9, 2, 4)

# Multicast group and reassembly entry of each credited flow's twin, on the flow's port
GROUP_BASE = 40

JUMBO = (7168, 9216)
ALONE_SIZES = (64, 256, 1500, 4096, 7168, 9216)
ALONE_JUMBOS = 6
ALONE_GAP = 200
TRAIN_GROUPS = 14
OUTPUT_LIMIT = 20_000

# Cycles from a descriptor to the release of its cell, the three stages of afa_reorder
RELEASE_DELAY = 3


class Plan:
    """Packets as (flow index, length) and the send order as (packet, cell, gap after)."""

    def __init__(self):
        self.packets = []
        self.order = []

    def add(self, flow, length):
        self.packets.append((flow, length))
        return len(self.packets) - 1

    def cell_count(self, packet):
        return max(1, -(-self.packets[packet][1] // CELL_BYTES))


def alone_plan(rng):
    """Packets one at a time, each well after the one before has left. Half of the jumbo
    packets have their first cell two to five cells late."""
    plan = Plan()
    lengths = list(ALONE_SIZES) + [rng.randint(*JUMBO) for _ in range(ALONE_JUMBOS)]
    for index, length in enumerate(lengths):
        packet = plan.add(index % len(FLOWS), length)
        cells = list(range(plan.cell_count(packet)))
        if index >= len(ALONE_SIZES) and index % 2:
            late = rng.randint(2, 5)
            cells = cells[1:late + 1] + [0] + cells[late + 1:]
        plan.order += [(packet, cell, 0) for cell in cells[:-1]]
        plan.order.append((packet, cells[-1], ALONE_GAP))
    return plan


def end_aligned(plan, packets):
    """Cells of several packets one from each in turn, so that the packets end together."""
    longest = max(plan.cell_count(packet) for packet in packets)
    merged = []
    for back in range(longest, 0, -1):
        for packet in packets:
            count = plan.cell_count(packet)
            if count >= back:
                merged.append((packet, count - back))
    return merged


def train_plan(rng):
    """Groups of one or two jumbo packets whose last cells arrive together, each group ending
    one to three cells after the next group starts. Cells go at half rate, so the output keeps
    up, and back to back around each group's end."""
    plan = Plan()
    index = 0
    pending = None
    for _ in range(TRAIN_GROUPS):
        group = []
        for _ in range(rng.choice((1, 2, 2))):
            group.append(plan.add(index % len(FLOWS), rng.randint(*JUMBO)))
            index += 1
        merged = end_aligned(plan, group)
        ends = len(group)
        body, tail = merged[:-ends], merged[-ends:]
        if pending is None:
            plan.order += [(packet, cell, 1) for packet, cell in body]
        else:
            lead = rng.randint(1, 3)
            plan.order += [(packet, cell, 0) for packet, cell in body[:lead] + pending]
            plan.order += [(packet, cell, 1) for packet, cell in body[lead:]]
        pending = tail
    plan.order += [(packet, cell, 0) for packet, cell in pending]
    return plan


class Traffic:
    """Cells of a plan, unicast on the credited flows or multicast on their twin groups."""

    def __init__(self, env, plan, multicast):
        self.packets = []
        for flow, length in plan.packets:
            _, source, port, tclass = FLOWS[flow]
            extra = {"mcast": True, "group": GROUP_BASE + flow, "entry": flow} if multicast \
                else {}
            self.packets.append(split_cells(random_bytes(env.rng, length), source, tclass, port,
                                            **extra))
        self.order = [(self.packets[packet][cell], gap) for packet, cell, gap in plan.order]

    def flow_units(self):
        total = {}
        for cells in self.packets:
            key = (cells[0].source, cells[0].port, cells[0].tclass)
            total[key] = total.get(key, 0) + sum(-(-cell.length // UNIT_BYTES) for cell in cells)
        return total


def packet_bytes(cells):
    return b"".join(cell.payload for cell in cells)


def stream(cell):
    return (cell.source, cell.tclass, cell.mcast, cell.group)


class InOrderRelease:
    """Stand-in reorder unit that releases each stream in sequence order, a fixed number of
    cycles after the cell that completes the run arrives."""

    def __init__(self, env, delay):
        self.env = env
        self.delay = delay
        self.expected = {}
        self.waiting = {}
        self.due = []
        env.auto_release = False
        cocotb.start_soon(self.run())

    def restart(self, cells):
        """Forget everything held and expect each stream from its first cell in cells."""
        self.env.held = []
        self.waiting = {}
        self.due = []
        self.expected = {}
        for cell in cells:
            self.expected.setdefault(stream(cell), cell.seq)

    async def run(self):
        env = self.env
        while True:
            await RisingEdge(env.dut.clk)
            now = env.cycle

            # Release every run that the arrivals complete
            while env.held:
                buffer, cell = env.held.pop(0)
                held = self.waiting.setdefault(stream(cell), {})
                held[cell.seq] = (buffer, cell)
                while self.expected.get(stream(cell)) in held:
                    seq = self.expected[stream(cell)]
                    self.due.append((now + self.delay, *held.pop(seq)))
                    self.expected[stream(cell)] = (seq + 1) & 0xFFFF

            while self.due and self.due[0][0] <= now:
                _, buffer, cell = self.due.pop(0)
                env.release(REL_DELIVER, buffer, cell)


class RxTimes:
    """Cycle of every cell taken on rx_data."""

    def __init__(self, env):
        self.env = env
        self.taken = []
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rx_valid.value) and int(dut.rx_ready.value):
                self.taken.append(self.env.cycle)


async def run_phase(env, times, releaser, traffic, tail):
    """Send the traffic from reset with every credited flow adopted and granted. Return the
    latency of each packet from the last of its cells taken, raw and from the cycle after the
    packet ahead of it left."""
    dut = env.dut
    multicast = traffic.packets[0][0].mcast
    name = "multicast" if multicast else "unicast"
    await env.reset()
    releaser.restart([cell for cell, _ in traffic.order] + [c for cells in tail for c in cells])
    await env.wait_rel_ready()
    credit = FlowCredit()

    # Judge each release in the order the check takes it
    def apply(op, context, cell):
        admit = credit.admits(cell) if op == REL_DELIVER and cell is not None else True
        key = ("mc", context & 7) if cell is not None and cell.mcast else context
        env.model.release(op, key, cell, admit=admit)

    env.apply = apply

    # Set up the flows and the twin groups
    await env.reg_write(POLICE_START, 0)
    assert await env.reg_read(POLICE_START) == 0, "POLICE_START not written"
    credit.start = 0
    need = traffic.flow_units()
    for index, (flow, source, port, tclass) in enumerate(FLOWS):
        await env.reg_write(MC_PORT + GROUP_BASE + index, 0x20 | port)
        env.model.mc_port[GROUP_BASE + index] = port
        await configure_flow(env, credit, flow, source, port, tclass)
        await adopt_flow(env, credit, flow)
        units = need.get((source, port, tclass), 0) + 2 * CREDIT_UNITS
        await grant_flow(env, credit, flow, units)
    await configure_flow(env, credit, *STARVED)
    await adopt_flow(env, credit, STARVED[0])
    await env.clocks(16)

    # Send the traffic and wait for every packet
    first_taken = len(times.taken)
    for cell, gap in traffic.order:
        await env.send(cell, gap)
    for _ in range(OUTPUT_LIMIT):
        if len(env.output) >= len(traffic.packets):
            break
        await env.clocks(1)
    await env.clocks(40)
    assert credit.drops == 0, f"{name}: the model refused a packet of a credited flow"
    assert len(env.output) == len(traffic.packets), \
        f"{name}: {len(env.output)} of {len(traffic.packets)} packets left"

    # Time each packet from the last of its cells taken
    last_cell = {}
    owner = {id(cell): packet_bytes(cells) for cells in traffic.packets for cell in cells}
    for (cell, _), cycle in zip(traffic.order, times.taken[first_taken:]):
        last_cell[owner[id(cell)]] = cycle
    result = {}
    previous_end = None
    for out in env.output:
        end = last_cell[out["data"]]
        start = end if previous_end is None else max(end, previous_end + 1)
        result[out["data"]] = (out["first"] - end, out["first"] - start)
        previous_end = out["cycle"]

    # Send a packet of the starved flow, then one of a credited flow
    for cells in tail:
        await env.send_all(cells)
        await env.clocks(100)
    await env.drain()
    env.compare()
    drops = await env.reg_read(POLICE_DROPS)
    admit_drops = await env.reg_read(ADMIT_DROPS)
    refused = not any(out["data"] == packet_bytes(tail[0]) for out in env.output)
    dut._log.info("%s: %d packets timed, starved flow's packet %s, POLICE_DROPS %d (model %d)",
                  name, len(result), "refused" if refused else "delivered", drops,
                  credit.drops)
    assert refused, f"{name}: the packet of a flow without credit was delivered"
    assert drops == credit.drops == 1, f"{name}: POLICE_DROPS {drops}, the model {credit.drops}"
    assert admit_drops == 0, f"{name}: ADMIT_DROPS {admit_drops}"
    return result


async def compare_twins(dut, seed, make_plan):
    """Send a plan as multicast, which the check never holds, and then as unicast on flows
    with credit, and compare each packet with its twin."""
    env = EbufEnv(dut, seed)
    await env.start()
    times = RxTimes(env)
    releaser = InOrderRelease(env, RELEASE_DELAY)
    plan = make_plan(env.rng)
    dut._log.info("%s: %d packets, %d cells", seed, len(plan.packets), len(plan.order))
    multicast = Traffic(env, plan, multicast=True)
    unicast = Traffic(env, plan, multicast=False)

    # Cut the closing packets last, so that they follow the unicast cells in their streams
    _, source, port, tclass = STARVED
    tail = [split_cells(random_bytes(env.rng, 1500), source, tclass, port)]
    _, source, port, tclass = FLOWS[0]
    tail.append(split_cells(random_bytes(env.rng, 1500), source, tclass, port))
    twin = await run_phase(env, times, releaser, multicast, tail)
    checked = await run_phase(env, times, releaser, unicast, tail)

    # Match each unicast packet with its multicast twin
    problems = []
    rows = []
    added = []
    for index, (cells, twin_cells) in enumerate(zip(unicast.packets, multicast.packets)):
        raw, waited = checked[packet_bytes(cells)]
        twin_raw, _ = twin[packet_bytes(twin_cells)]
        rows.append(f"{len(cells)}:{twin_raw}/{raw}")
        added.append(raw - twin_raw)
        if raw > twin_raw:
            problems.append(f"packet {index} of {len(cells)} cells left {raw} cycles after its "
                            f"last cell, its multicast twin {twin_raw}")
        if waited > LATENCY_LIMIT:
            problems.append(f"packet {index} of {len(cells)} cells took {waited} cycles")
    dut._log.info("cells:cycles multicast/unicast %s", " ".join(rows))
    dut._log.info("cycles the check added: %d to %d, %d of %d packets later than their twin",
                  min(added), max(added), sum(1 for value in added if value > 0), len(added))
    for text in problems[:8]:
        dut._log.error(text)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def checked_start_alone(dut):
    """Packets of 64 to 9,216 bytes one at a time on four flows with credit, some with their
    first cell a few cells late. Each must leave as soon after its last cell as its multicast
    twin, which the check passes by, and a flow without credit is still refused."""
    await compare_twins(dut, "checked-start-alone", alone_plan)


@cocotb.test()
async def checked_start_beside_last_cells(dut):
    """Jumbo packets on four flows with credit, in groups whose last cells arrive together,
    each group ending just after the next group starts. No packet may leave later than its
    multicast twin, and a flow without credit is still refused."""
    await compare_twins(dut, "checked-start-trains", train_plan)

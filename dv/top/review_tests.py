"""Top-level tests of the shaper charge review cases"""

import collections
import itertools
import math

import cocotb

import afa_regs as regs
from pair_env import RTL_IDS
from feature_tests import FeatureEnv
from credit_tests import PacedLoad, drain_and_check
from adapter_model import AdapterModel
from cell_codec import (CELL_BYTES, CELL_CREDIT, CELL_STATUS, COUNT_MASK, CREDIT_UNITS,
                        MAX_PKT_UNITS, UNIT_BYTES, count_diff, parse_credit, parse_status,
                        units_of)
from port_throughput import Stream, line_bytes, shaper_rate
from system_config import VOQS_PER_GROUP

A, B = RTL_IDS
PEER = 2
FAR_PEER = 3
BEAT_BYTES = 256

# Packets one byte longer than a beat, so each takes two beats of m_axis
ODD_LENGTH = 257
ODD_CLASS = 2
ODD_SOURCES = (A, PEER, FAR_PEER)

# Offered load as a share of the reduced build's line rate, above what m_axis carries at half
# tready and low enough that the backlog at the sources stays below DEPTH_LIMIT
ODD_LOAD = 0.9
OUTPUT_TARGET = 0.99
OUTPUT_WARMUP = 4000
OUTPUT_WINDOW = 12000
OUTPUT_PROGRESS = 3000
OCCUPANCY_POLL = 400


class OutputEnv(FeatureEnv):
    """Pair environment with some ports of B shaped at rates of their own."""

    def __init__(self, dut, name, rates, **args):
        super().__init__(dut, name, **args)
        self.shaped = dict(rates)

    async def configure(self, rtl):
        await super().configure(rtl)
        if rtl.adapter_id == B:
            for port, rate in self.shaped.items():
                await rtl.write(regs.shaper_address(port), rate)


class OutputMeter:
    """Counts B's output bytes per port and the cycles in which m_axis_tready is high."""

    def __init__(self, env):
        self.rtl = env.rtl_of(B)
        self.bus = self.rtl.sink.bus
        self.bytes = collections.Counter()
        self.ready_cycles = 0
        env.cycle_hooks.append(self.on_cycle)

    def on_cycle(self, now):
        if not self.rtl.m_tready.value:
            return
        self.ready_cycles += 1
        if not self.rtl.m_tvalid.value:
            return
        port = self.bus.tuser.value.to_unsigned() >> 1 & 0x1F
        self.bytes[port] += self.bus.tkeep.value.to_unsigned().bit_count()

    def mark(self):
        return self.ready_cycles, dict(self.bytes)


def output_limit(ready_cycles, length):
    """Bytes that m_axis can carry in `ready_cycles` cycles of tready with packets of `length`
    bytes, one packet a beat."""
    return ready_cycles / math.ceil(length / BEAT_BYTES) * length


async def occupancy_watch(env, samples, running):
    rtl_b = env.rtl_of(B)
    while running():
        samples.append(await rtl_b.read(regs.EBUF_FREE_BUFFERS))
        await env.cycles(OCCUPANCY_POLL)


async def odd_packets_through_output(dut, name, ports, seed):
    """Offer 257-byte packets from three sources to `ports` of B, which share m_axis at half
    tready, and check that the ports together carry what m_axis can, in equal shares."""
    line = line_bytes()
    rates = {port: shaper_rate(line / len(ports)) for port in ports}
    env = OutputEnv(dut, name, rates, max_cycles=OUTPUT_WARMUP + OUTPUT_WINDOW + 40000)
    await env.bring_up()
    depth = await env.rtl_of(A).read(regs.IBUF_DEPTH_LIMIT)
    for peer in env.peers.values():
        peer.depth_limit = depth
    threshold = await env.rtl_of(B).read(regs.EBUF_PORT_THRESHOLD)
    free_at_start = await env.rtl_of(B).read(regs.EBUF_FREE_BUFFERS)

    # Start every reorder context with one packet first. The first cells of a context wait for
    # SKEW_HOLD after reset, and at the full load their two cells a packet fill the reduced
    # egress buffer in that time.
    for port in ports:
        for source in ODD_SOURCES:
            env.offer(env.packet(source, B, ODD_LENGTH, port=port, tclass=ODD_CLASS,
                                 seed=f"{seed}-prime-{port}-{source}"))
    assert await env.wait_idle(4000), "priming packets not delivered"

    # Hold m_axis_tready of B low every other cycle
    env.rtl_of(B).sink.set_pause_generator(itertools.cycle([False, True]))
    meter = OutputMeter(env)
    share = ODD_LOAD * line / len(ports) / len(ODD_SOURCES)
    loads = []
    for port in ports:
        streams = [Stream(source, ODD_CLASS, ODD_LENGTH, share) for source in ODD_SOURCES]
        load = PacedLoad(env, port, streams, f"{seed}-{port}")
        loads.append(load)
        cocotb.start_soon(load.run())
    env.log.info(f"ports {ports} of B at SHAPER_RATE {rates}, {len(ODD_SOURCES)} sources each "
                 f"offering {share:.2f} bytes a cycle of {ODD_LENGTH}-byte packets, tready at half")

    # Measure the window after the warm-up
    await env.cycles(OUTPUT_WARMUP)
    samples = []
    watch = cocotb.start_soon(occupancy_watch(env, samples, lambda: loads[0].running))
    start_ready, start_bytes = meter.mark()
    start = env.now
    while env.now < start + OUTPUT_WINDOW:
        await env.cycles(min(OUTPUT_PROGRESS, start + OUTPUT_WINDOW - env.now))
        moved = sum(meter.bytes[port] - start_bytes.get(port, 0) for port in ports)
        env.log.info(f"cycle {env.now}: {moved:,} bytes out of ports {ports} since cycle {start}")
    end_ready, end_bytes = meter.mark()
    for load in loads:
        load.running = False
    await watch

    # Compare the output with what m_axis can carry at the tready seen
    cycles = env.now - start
    limit = output_limit(end_ready - start_ready, ODD_LENGTH)
    moved = {port: end_bytes.get(port, 0) - start_bytes.get(port, 0) for port in ports}
    total = sum(moved.values())
    offered = sum(load.bytes for load in loads)
    occupancy = free_at_start - min(samples)
    env.log.info(f"{total:,} bytes in {cycles:,} cycles ({total / cycles:.2f} a cycle) against "
                 f"an m_axis limit of {limit / cycles:.2f} with tready in "
                 f"{end_ready - start_ready:,} cycles, {offered:,} bytes offered in all; "
                 f"per port {moved}")
    env.log.info(f"egress occupancy up to {occupancy} buffers, PORT_THRESHOLD {threshold}")
    problems = []
    if total < OUTPUT_TARGET * limit:
        problems.append(f"ports {ports} carried {total / limit:.3f} of the m_axis limit "
                        f"({total / cycles:.2f} of {limit / cycles:.2f} bytes a cycle), "
                        f"{OUTPUT_TARGET} required")
    if total > limit + ODD_LENGTH:
        problems.append(f"ports {ports} carried {total:,} bytes, above the m_axis limit "
                        f"{limit:,.0f}")
    for port in ports:
        if moved[port] < OUTPUT_TARGET * total / len(ports):
            problems.append(f"port {port} carried {moved[port]:,} of {total:,} bytes, below an "
                            f"equal share")
    await drain_and_check(env, problems)


@cocotb.test()
async def odd_packets_one_port(dut):
    """257-byte packets toward one port of B shaped at the line rate, with m_axis_tready high
    every other cycle. m_axis carries one packet a beat, so the port carries 128.5 bytes a cycle
    of tready at most, 64.25 here, below the line rate. port_full holds the shaper back, and the
    port carries at least 0.99 of that limit with every packet delivered and nothing dropped."""
    await odd_packets_through_output(dut, "odd_packets_one_port", [1], "odd-one-lark")


@cocotb.test()
async def odd_packets_shared_output(dut):
    """The same load split over ports 1 and 2 of B, each shaped at half the line rate. The two
    ports share the m_axis limit of 257-byte packets, each taking at least 0.99 of half of it."""
    await odd_packets_through_output(dut, "odd_packets_shared_output", [1, 2], "odd-shared-finch")


# The same load started at once after bring-up, with no packet to start the reorder contexts
COLD_PORT = 1
COLD_LOAD_CYCLES = 6000
COLD_POLL = 40


class EgressLedger:
    """Counts, per port of B, the units B granted and the data units and cells that reached B."""

    def __init__(self, env):
        self.env = env
        self.granted = collections.Counter()
        self.arrived = collections.Counter()
        self.cells = 0
        self.last_grant = {}
        self.port_of_voq = {}
        for port in range(env.config.ports_used):
            for tclass in range(VOQS_PER_GROUP):
                self.port_of_voq[env.config.voq_base(B, port) + tclass] = port
        env.fabric.rtl_cell_listeners.append(self.on_cell)
        env.fabric.rtl_delivery_listeners.append(self.on_delivery)

    def on_cell(self, adapter, link, cell):
        if adapter != B or cell.cell_type != CELL_CREDIT:
            return
        for voq, granted in parse_credit(cell.payload)["entries"]:
            if voq not in self.port_of_voq:
                continue

            # Count the advance of G from 0, the C of every source that left reset with B
            key = (cell.dest, voq)
            step = count_diff(granted, self.last_grant.get(key, 0))
            if step > 0:
                self.granted[self.port_of_voq[voq]] += step
                self.last_grant[key] = granted

    def on_delivery(self, adapter, link, cell, now):
        if adapter == B and cell.is_data:
            self.arrived[cell.port] += units_of(cell.length)
            self.cells += 1


async def cold_start_watch(env, ledger, samples, running):
    """Read B's buffer, drop, idle and release counts every COLD_POLL cycles with the ledger."""
    rtl_b = env.rtl_of(B)
    while running():
        sample = {"cycle": env.now}
        sample["free"] = await rtl_b.read(regs.EBUF_FREE_BUFFERS)
        sample["admit_drops"] = await rtl_b.read(regs.EBUF_ADMIT_DROPS)
        sample["idle_total"] = await rtl_b.read(regs.ESCHED_IDLE_TOTAL)
        sample["released"] = await rtl_b.read(regs.REORDER_RELEASED)
        sample["granted"] = dict(ledger.granted)
        sample["arrived"] = dict(ledger.arrived)
        sample["cells"] = ledger.cells
        samples.append(sample)
        await env.cycles(COLD_POLL)


def describe_sample(sample, ebufs, reserve, budget):
    held = sample["cells"] - sample["released"]
    ports = sorted(set(sample["granted"]) | set(sample["arrived"]))
    credit = ", ".join(f"port {port} granted {sample['granted'].get(port, 0)} units, "
                       f"{sample['granted'].get(port, 0) - sample['arrived'].get(port, 0)} "
                       f"outstanding" for port in ports)
    return (f"cycle {sample['cycle']}: {ebufs - sample['free']} of {ebufs} buffers taken, "
            f"{held} cells not yet released by the reorder, ADMIT_DROPS "
            f"{sample['admit_drops']}, IDLE_TOTAL {sample['idle_total']} of {budget} "
            f"({math.ceil(budget * UNIT_BYTES / CELL_BYTES)} buffers), RESERVE {reserve}; {credit}")


@cocotb.test()
async def odd_packets_from_reset(dut):
    """257-byte packets from three sources toward port 1 of B at 0.9 of the line rate, from the
    first cycle after bring-up, with m_axis_tready high every other cycle.

    Every reorder context of B holds its first cells for SKEW_HOLD, so B's egress buffer fills
    while port 1 still grants at its shaped rate. Every credited cell must be taken, so B counts
    no ADMIT_DROPS and every packet is delivered.
    """
    line = line_bytes()
    env = OutputEnv(dut, "odd_packets_from_reset", {COLD_PORT: shaper_rate(line)},
                    max_cycles=COLD_LOAD_CYCLES + 40000)
    await env.bring_up()
    rtl_b = env.rtl_of(B)
    depth = await env.rtl_of(A).read(regs.IBUF_DEPTH_LIMIT)
    for peer in env.peers.values():
        peer.depth_limit = depth
    ebufs = await rtl_b.read(regs.EBUF_FREE_BUFFERS)
    reserve = await rtl_b.read(regs.EBUF_RESERVE)
    budget = await rtl_b.read(regs.ESCHED_IDLE_BUDGET)
    full_level = await rtl_b.read(regs.EBUF_FULL_LEVEL)
    skew_hold = await rtl_b.read(regs.CSR_SKEW_HOLD)

    # Start the load with no packet ahead of it
    ledger = EgressLedger(env)
    samples = []
    rtl_b.sink.set_pause_generator(itertools.cycle([False, True]))
    share = ODD_LOAD * line / len(ODD_SOURCES)
    streams = [Stream(source, ODD_CLASS, ODD_LENGTH, share) for source in ODD_SOURCES]
    load = PacedLoad(env, COLD_PORT, streams, "odd-cold-wren")
    cocotb.start_soon(load.run())
    watch = cocotb.start_soon(cold_start_watch(env, ledger, samples, lambda: load.running))
    env.log.info(f"cycle {env.now}: {len(ODD_SOURCES)} sources each offer {share:.2f} bytes a "
                 f"cycle of {ODD_LENGTH}-byte packets to port {COLD_PORT}, {ebufs} buffers, "
                 f"RESERVE {reserve}, FULL_LEVEL {full_level}, IDLE_BUDGET {budget}, SKEW_HOLD "
                 f"{skew_hold}")

    # Run the load through the skew hold and well past it
    start = env.now
    while env.now < start + COLD_LOAD_CYCLES:
        await env.cycles(1000)
        if samples:
            env.log.info(describe_sample(samples[-1], ebufs, reserve, budget))
    load.running = False
    await watch

    # Give the state at the first drop and at the fullest sample
    first_drop = next((sample for sample in samples if sample["admit_drops"]), None)
    fullest = min(samples, key=lambda sample: sample["free"])
    if first_drop:
        env.log.info(f"first drop seen at {describe_sample(first_drop, ebufs, reserve, budget)}")
    env.log.info(f"fullest at {describe_sample(fullest, ebufs, reserve, budget)}")
    outstanding = max(sample["granted"].get(COLD_PORT, 0) - sample["arrived"].get(COLD_PORT, 0)
                      for sample in samples)
    env.log.info(f"at most {outstanding} units granted by port {COLD_PORT} and not yet arrived, "
                 f"over {len(samples)} reads")
    env.log.info(f"{load.bytes:,} bytes offered in {sum(load.count.values())} packets")
    problems = []
    if fullest["free"] <= reserve:
        problems.append(f"B's free buffers fell to {fullest['free']}, at or below RESERVE "
                        f"{reserve}")
    await drain_and_check(env, problems)


# A stale request of A toward port 1 of B, class 0, granted slowly
STALE_PORT = 1
STALE_CLASS = 0
STALE_RATE = 313
STALE_PACKETS = 40
STALE_LENGTH = 2048
STALE_GRANTS_BEFORE_RESET = 3
GRANT_LATENCY = 128


class StaleFlowWatch:
    """Follows the credit entries that B sends for one VOQ of A, the status entries A sends for
    it and the credit entries delivered to A."""

    def __init__(self, env, voq, flow):
        self.env = env
        self.voq = voq
        self.flow = flow
        self.grants = []
        self.statuses = []
        self.delivered = []
        env.fabric.rtl_cell_listeners.append(self.on_cell)
        env.fabric.rtl_delivery_listeners.append(self.on_delivery)

    def on_cell(self, adapter, link, cell):
        now = self.env.now
        if adapter == B and cell.cell_type == CELL_CREDIT and cell.dest == A:
            message = parse_credit(cell.payload)
            for voq, granted in message["entries"]:
                if voq == self.voq:
                    self.grants.append((now, granted, message["session"]))
        elif adapter == A and cell.cell_type == CELL_STATUS:
            message = parse_status(cell.payload)
            index = self.flow - message["first_flow"]
            if 0 <= index < VOQS_PER_GROUP:
                enqueued, credit = message["entries"][index]
                self.statuses.append((now, enqueued, credit, message["session"]))

    def on_delivery(self, adapter, link, cell, now):
        if adapter == A and cell.cell_type == CELL_CREDIT:
            message = parse_credit(cell.payload)
            for voq, granted in message["entries"]:
                if voq == self.voq:
                    self.delivered.append((now, granted, message["session"]))


@cocotb.test()
async def stale_grants_after_core_reset(dut):
    """A core reset of A leaves its flow at B with 40 credits requested. B grants the old request
    at the port's rate and echoes the old session until A's empty VOQ sends its first status of
    the new session at its first dormant visit, and A ignores every one of those credits.

    Port 1 of B earns a credit every 209 cycles, so the flow is still backlogged when A is reset.
    The test checks that every credit B sends for the flow after the reset raises G by a credit
    and echoes the old session, that their number is what the port earns until the adoption,
    that A's first status of the new session comes at its first dormant visit, within one refresh
    period of IDLE_FORFEIT periods after A leaves reset (and 128 cycles to build and send it), that
    B sends no credit for the flow afterwards, and that A counts the stale credits it receives in
    CREDITS_IGNORED.
    """
    env = OutputEnv(dut, "stale_grants_after_core_reset", {STALE_PORT: STALE_RATE},
                    max_cycles=40000)
    await env.bring_up()
    rtl_a = env.rtl_of(A)
    voq = env.config.voq_base(B, STALE_PORT) + STALE_CLASS
    flow = env.config.flow_base(A, STALE_PORT) + STALE_CLASS
    watch = StaleFlowWatch(env, voq, flow)
    refresh = await rtl_a.read(regs.CSR_REFRESH_CYCLES)
    forfeit = await rtl_a.read(regs.CSR_IDLE_FORFEIT)

    # Build the request, then reset A while B still grants it
    for index in range(STALE_PACKETS):
        env.offer(env.packet(A, B, STALE_LENGTH, port=STALE_PORT, tclass=STALE_CLASS,
                             seed=f"stale-heron-{index}"))
    requested = STALE_PACKETS * STALE_LENGTH // 64
    start = env.now
    while not (len(watch.grants) >= STALE_GRANTS_BEFORE_RESET
               and any(enqueued == requested for _, enqueued, _, _ in watch.statuses)):
        assert env.now - start < 4000, f"B granted {len(watch.grants)} credits, A showed " \
                                       f"{[entry[1] for entry in watch.statuses[-1:]]}"
        await env.cycles(16)
    env.log.info(f"cycle {env.now}: A requested {requested} units, B granted "
                 f"{len(watch.grants)} credits, resetting A")
    env.assert_core_reset(rtl_a)
    reset = env.now
    granted_at_reset = watch.grants[-1][1]
    old_session = watch.statuses[-1][3]
    await env.cycles(20)
    await env.release_core_reset(rtl_a)
    released = env.now
    await env.configure(rtl_a)
    await env.enable(rtl_a)
    await env.wait_running(rtl_a)
    running = env.now

    new_session = await rtl_a.read(regs.CSR_SESSION)
    env.log.info(f"A runs again at cycle {running} with session {new_session}, statuses before "
                 f"the reset carried {old_session}")

    # Wait for A's first status of the new session, then for B to go quiet on the flow
    def new_statuses():
        return [entry for entry in watch.statuses if entry[0] > released]

    while not new_statuses():
        assert env.now - running < (forfeit + 3) * refresh, \
            f"no status {env.now - running} cycles after A runs"
        await env.cycles(8)
    adoption = new_statuses()[0]
    await env.cycles(3 * GRANT_LATENCY + 65536 // STALE_RATE)
    ignored = await rtl_a.read(regs.ISCHED_CREDITS_IGNORED)
    accepted = await rtl_a.read(regs.ISCHED_CREDITS_ACCEPTED)

    # Work out the stale credits from the port's rate and the adoption time
    stale = [grant for grant in watch.grants if grant[0] > reset]
    late = [grant for grant in stale if grant[0] > adoption[0] + GRANT_LATENCY]
    stale = [grant for grant in stale if grant not in late]
    expected = (adoption[0] - reset) * STALE_RATE / 65536
    arrived = [entry for entry in watch.delivered if entry[0] > released]
    dormant = (adoption[0] - released) / refresh
    env.log.info(f"A reset at cycle {reset}, running again at {running}, first status of session "
                 f"{new_session} at {adoption[0]} ({dormant:.2f} refresh periods after the "
                 f"release, E {adoption[1]}, C {adoption[2]}); B sent {len(stale)} stale credits "
                 f"against {expected:.1f} earned, {len(late)} after the adoption; {len(arrived)} "
                 f"reached A after its reset, CREDITS_IGNORED {ignored}, CREDITS_ACCEPTED "
                 f"{accepted}")
    problems = []
    values = [granted for _, granted, _ in stale]
    want = [(granted_at_reset + CREDIT_UNITS * (index + 1)) & COUNT_MASK
            for index in range(len(values))]
    if values != want:
        problems.append(f"stale credits raised G to {values}, expected {want}")
    sessions = {session for _, _, session in stale}
    if sessions - {old_session}:
        problems.append(f"stale credits echo sessions {sessions}, A's old session {old_session}")
    if abs(len(stale) - expected) > 2:
        problems.append(f"{len(stale)} stale credits, the port earned {expected:.1f}")
    if late:
        problems.append(f"B sent {len(late)} credits for the flow after the adoption, first at "
                        f"cycle {late[0][0]}")
    if not forfeit - 1 <= dormant <= forfeit + 1 + GRANT_LATENCY / refresh:
        problems.append(f"first status of the new session {dormant:.2f} refresh periods after A "
                        f"left reset, its first dormant visit comes after {forfeit}")
    if adoption[3] == old_session:
        problems.append(f"first status after the reset carries the old session {old_session}")
    if (adoption[1], adoption[2]) != (0, 0):
        problems.append(f"first status of the new session shows E {adoption[1]} and C "
                        f"{adoption[2]}, the empty VOQ holds 0 and 0")
    if not (len([e for e in arrived if e[0] > running]) <= ignored <= len(arrived)) or accepted:
        problems.append(f"CREDITS_IGNORED {ignored} and CREDITS_ACCEPTED {accepted} for "
                        f"{len(arrived)} stale credits that reached A after its reset")
    for text in problems:
        env.log.error(text)
    assert not problems, problems[0]


# A peer that sends a burst to port 1 of B, class 0, without credit
ROGUE = PEER
ROGUE_PORT = 1
ROGUE_CLASS = 0
ROGUE_PACKETS = 13
ROGUE_LENGTH = 1500
ROGUE_HOLD = 1500
ROGUE_POLL = 50


class RogueModel(AdapterModel):
    """Reference peer whose start rule skips the credit check for the VOQs in `rogue_voqs`."""

    rogue_voqs = ()

    def start_packets(self, now):
        # Show the start rule a credit that covers the whole queue, and put C back afterwards
        saved = {}
        for voq in self.rogue_voqs:
            queue = self.voqs.get(voq)
            if queue is not None:
                saved[voq] = queue.credit
                queue.credit = queue.enqueued
        super().start_packets(now)
        for voq, credit in saved.items():
            self.voqs[voq].credit = credit


async def occupancy_and_idle(env, samples, running):
    rtl_b = env.rtl_of(B)
    while running():
        free = await rtl_b.read(regs.EBUF_FREE_BUFFERS)
        idle = await rtl_b.read(regs.ESCHED_IDLE_TOTAL)
        samples.append((env.now, free, idle))
        await env.cycles(ROGUE_POLL)


@cocotb.test()
async def source_ignores_credit_at_egress(dut):
    """Peer 2 ignores its credit for a burst of 13 packets of 1,500 bytes toward port 1 of B.

    B admits the flow's packets up to its grants and POLICE_START and refuses the rest, each
    refusal counted in POLICE_DROPS and nothing else dropped or lost, while IDLE_TOTAL stays
    within IDLE_BUDGET.
    Once the statuses show the burst, B grants it as a request, so the peer's C ends within a
    credit above its E and IDLE_TOTAL ends at that surplus plus the 144 units of an overdraft.
    """
    line = line_bytes()
    env = OutputEnv(dut, "source_ignores_credit_at_egress", {ROGUE_PORT: shaper_rate(line)},
                    forfeit=0, max_cycles=40000)
    rogue = env.peers[ROGUE]
    rogue.__class__ = RogueModel
    await env.bring_up()
    rtl_b = env.rtl_of(B)
    budget = await rtl_b.read(regs.ESCHED_IDLE_BUDGET)
    free_at_start = await rtl_b.read(regs.EBUF_FREE_BUFFERS)
    voq = env.config.voq_base(B, ROGUE_PORT) + ROGUE_CLASS

    # Synchronize the flow with one packet sent within the rule
    env.offer(env.packet(ROGUE, B, ROGUE_LENGTH, port=ROGUE_PORT, tclass=ROGUE_CLASS,
                         seed="rogue-kestrel-first"))
    assert await env.wait_idle(6000), "first packet of the peer not delivered"
    queue = rogue.voqs[voq]
    held_credit = count_diff(queue.credit, queue.dequeued)
    env.log.info(f"cycle {env.now}: peer VOQ {voq} E {queue.enqueued} Q {queue.dequeued} "
                 f"C {queue.credit}, IDLE_BUDGET {budget}")

    # Send the burst past the credit
    samples = []
    polling = [True]
    poll = cocotb.start_soon(occupancy_and_idle(env, samples, lambda: polling[0]))
    rogue.rogue_voqs = (voq,)
    for index in range(ROGUE_PACKETS):
        env.offer(env.packet(ROGUE, B, ROGUE_LENGTH, port=ROGUE_PORT, tclass=ROGUE_CLASS,
                             seed=f"rogue-kestrel-{index}"))
    excess = 0
    start = env.now
    while queue.packets:
        assert env.now - start < ROGUE_HOLD, "the burst did not start"
        excess = max(excess, count_diff(queue.dequeued, queue.credit))
        await env.cycles(1)
    excess = max(excess, count_diff(queue.dequeued, queue.credit))
    rogue.rogue_voqs = ()
    await env.wait_idle(20000, quiet=4000)
    await env.cycles(ROGUE_HOLD)
    polling[0] = False
    await poll
    counts = await env.finish(allow_loss=True)
    lost = [packet for key, packet in env.scoreboard.lost()]

    # Compare the idle credit with the budget, and the peer's final C with its E
    burst_units = ROGUE_PACKETS * math.ceil(ROGUE_LENGTH / 64)
    held = free_at_start - min(free for _, free, _ in samples)
    idle_peak = max(idle for _, _, idle in samples)
    end_gap = count_diff(queue.credit, queue.enqueued)
    idle_end = end_gap + MAX_PKT_UNITS if end_gap > 0 else 0
    env.log.info(f"peer sent up to {excess} units beyond its credit; B held up to {held} "
                 f"buffers, IDLE_TOTAL up to {idle_peak} of {budget} in {len(samples)} reads; "
                 f"peer VOQ ends at E {queue.enqueued}, C {queue.credit}")
    problems = []
    if excess != burst_units - held_credit:
        problems.append(f"the peer sent {excess} units beyond its credit, the burst of "
                        f"{burst_units} less the {held_credit} it held is "
                        f"{burst_units - held_credit}")
    if idle_peak > budget:
        problems.append(f"IDLE_TOTAL {idle_peak} above IDLE_BUDGET {budget}")
    if not 0 <= end_gap < CREDIT_UNITS:
        problems.append(f"the peer's C ends {end_gap} units from its E, B grants a request up "
                        f"to less than a credit beyond it")
    if samples[-1][2] != idle_end:
        problems.append(f"IDLE_TOTAL ends at {samples[-1][2]}, {idle_end} expected")
    refused = counts[B]["police_drops"]
    env.log.info(f"B refused {refused} of the {ROGUE_PACKETS} packets of the burst")
    if len(lost) != refused or any(packet.source != ROGUE for packet in lost):
        problems.append(f"{len(lost)} packets lost against {refused} POLICE_DROPS at B")
    admitted_units = (ROGUE_PACKETS - refused) * math.ceil(ROGUE_LENGTH / 64)
    if admitted_units - held_credit > regs.POLICE_START_DEFAULT + MAX_PKT_UNITS:
        problems.append(f"B admitted {admitted_units} units of the burst on {held_credit} of "
                        f"credit, more than POLICE_START and a maximum packet beyond it")
    raised = {name: counts[B][name] for name in regs.PACKET_DROPS + regs.LOSS_EVENTS
              if counts[B][name] and name != "police_drops"}
    if raised:
        problems.append(f"B counted {raised}")
    for text in problems:
        env.log.error(text)
    assert not problems, problems[0]

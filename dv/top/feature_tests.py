"""Top-level tests of ingress, egress and run-time modes"""

import collections
import random

import cocotb

import afa_regs as regs
from pair_env import ALL_LINKS, LINKS, RTL_IDS, PairEnv
from direct_mesh import MeshFabric, mesh_wiring
from adapter_model import segment
from cell_codec import (
    CELL_MCAST, CELL_STATUS, CELL_UNICAST, COUNT_MASK, count_diff, parse_status, payload_words,
    units_of,
)

A, B = RTL_IDS
PEER = 2
INGRESS_TARGET = 48
EGRESS_TARGET = 40
LINE_RATE_TARGET = 0.99
MC_TABLE_ENTRIES = 32


class FeatureEnv(PairEnv):
    """Pair environment with the mode registers open to each test."""

    def __init__(self, dut, name, active_links=ALL_LINKS, class_count=None, size_register=None,
                 mc_unmapped=(), forfeit=None, **args):
        super().__init__(dut, name, **args)
        self.active_links = active_links
        self.class_count = class_count or self.config.size["classes"]
        self.size_register = size_register or self.config.system_size
        self.mc_unmapped = set(mc_unmapped)
        self.forfeit = forfeit
        if forfeit is not None:
            self.config.timers["forfeit"] = forfeit

    async def configure(self, rtl):
        await super().configure(rtl)

        # Override the modes while CONTROL.enable is still clear
        await rtl.write(regs.CSR_ADAPTER, rtl.adapter_id | self.size_register << 8)
        await rtl.write(regs.CSR_PLANES, self.config.plane_count | self.class_count << 8)
        await rtl.write(regs.CSR_ACTIVE_LINKS, self.active_links)
        if self.forfeit is not None:
            await rtl.write(regs.CSR_IDLE_FORFEIT, self.forfeit)
        for adapter, group in self.mc_unmapped:
            if adapter == rtl.adapter_id:
                await rtl.write(regs.mc_port_address(group), 0)

    def watch_cells(self):
        """Record every data cell an RTL adapter starts on a link."""
        cells = []
        self.fabric.rtl_cell_listeners.append(
            lambda adapter, link, cell: cells.append((adapter, link, cell))
            if cell.cell_type in (CELL_UNICAST, CELL_MCAST) else None)
        return cells


class MeshPairEnv(FeatureEnv):
    """Both RTL adapters and Python peers joined link to link in direct mesh mode."""

    def __init__(self, dut, name, mesh_size, **args):
        super().__init__(dut, name, system_size=mesh_size, plane_count=1, **args)
        self.wiring = mesh_wiring(mesh_size)
        self.fabric = MeshFabric(self.config, self.wiring, seed=f"{name}-mesh",
                                 rtl_adapters=RTL_IDS)
        for model in self.peers.values():
            model.mesh = True
            self.fabric.attach(model)
        self.fabric.rtl_cell_listeners.append(self.on_rtl_cell)
        self.fabric.rtl_delivery_listeners.append(self.on_rtl_delivery)

    async def enable(self, rtl):
        await rtl.write(regs.CSR_CONTROL, regs.CONTROL_ENABLE | regs.CONTROL_MESH)

    async def bring_up(self):
        await super().bring_up()

        # Wait until every link's row names the peer at its far end
        for rtl in self.rtl:
            start = self.now
            while True:
                rows = [await rtl.read(regs.reach_row_address(link, 0)) for link in range(LINKS)]
                peers = [self.wiring[(rtl.adapter_id, link)][0] for link in range(LINKS)]
                if all(row >> peer & 1 for row, peer in zip(rows, peers)):
                    break
                assert self.now - start < 10000, f"adapter {rtl.adapter_id} reach rows {rows}"
                await self.cycles(64)
        self.log.info(f"mesh of {self.config.system_size} learned at cycle {self.now}")


async def started(dut, name, **args):
    env = FeatureEnv(dut, name, **args)
    await env.bring_up()
    return env


def packet_units(packet):
    return sum(units_of(cell.length) for cell in segment(packet))


async def voq_counts(rtl, voq):
    credit = await rtl.read(regs.credit_address(voq))
    dequeued = await rtl.read(regs.dequeued_address(voq))
    return credit, dequeued


async def measure_ingress(env, source, dest, port, tclass, length=600, seed="ingress"):
    """Cycles from the first accepted beat to the packet's first header on a link."""
    rtl = env.rtl_of(source)
    accepted = []

    def watch(now):
        if rtl.s_tvalid.value and rtl.s_tready.value:
            accepted.append(now)

    env.cycle_hooks.append(watch)
    env.first_header.clear()
    packet = env.packet(source, dest, length, port=port, tclass=tclass, seed=seed)
    env.offer(packet)
    assert await env.wait_idle(6000), "latency packet not delivered"
    env.cycle_hooks.remove(watch)
    header = env.first_header.get((source, dest, tclass, packet.data[:16]))
    assert accepted and header is not None, "ingress latency events missing"
    return header - accepted[0]


async def measure_egress(env, source, dest, port, tclass, length, seed="egress"):
    """Cycles from the last word of the packet's last cell into dest to its first output beat."""
    outputs = []
    rtl = env.rtl_of(dest)

    def watch(now):
        if rtl.m_tvalid.value and rtl.m_tready.value:
            outputs.append(now)

    env.cycle_hooks.append(watch)
    env.last_word_to_rtl.clear()
    env.offer(env.packet(source, dest, length, port=port, tclass=tclass, seed=seed))
    assert await env.wait_idle(8000), "latency packet not delivered"
    env.cycle_hooks.remove(watch)

    # The packet is alone in the fabric, so its last cell into dest is the latest data cell
    last_words = sorted(t for adapter, origin, cell_class, t in env.last_word_to_rtl
                        if adapter == dest and origin == source and cell_class == tclass)
    assert last_words and outputs, "egress latency events missing"
    return outputs[0] - last_words[-1]


async def warm(env, source, dest, port, tclass, length=1000, seed="warm"):
    env.offer(env.packet(source, dest, length, port=port, tclass=tclass, seed=seed))
    assert await env.wait_idle(8000), "warm-up packet not delivered"
    await env.cycles(2 * env.config.timers["refresh"])


# Idle credit and credit overshoot

IDLE_PER_FLOW = 16
IDLE_START_OVERDRAFT = 144


async def budget_fill(rtl):
    """Idle credit that flows of 1,000-byte packets hold once they fill the adapter's budget.
    Each holds 16 units beyond its request and counts 16 + 144 in the idle sum."""
    budget = await rtl.read(regs.ESCHED_IDLE_BUDGET)
    return budget // (IDLE_PER_FLOW + IDLE_START_OVERDRAFT) * IDLE_PER_FLOW

@cocotb.test()
async def idle_credit_reclaimed(dut):
    """64 VOQs send once and go quiet, their idle credit returns and a new VOQ meets 48 cycles."""
    periods = 8
    env = await started(dut, "idle_credit_reclaimed", forfeit=periods, max_cycles=60000)
    refresh = env.config.timers["refresh"]
    ports = env.config.ports_used
    measured = (3, 7)
    quiet = [(A, port, tclass) for port in range(ports) for tclass in range(8)
             if (port, tclass) != measured]
    quiet += [(PEER, port, tclass) for port in range(ports) for tclass in range(8)]
    quiet += [(3, 0, 0)]
    assert len(quiet) == 64

    # Let A's flows take the idle budget of B first, then send the rest
    for source, port, tclass in quiet[:31]:
        env.offer(env.packet(source, B, 1000, port=port, tclass=tclass, seed=f"quiet-{source}"))
    assert await env.wait_idle(20000), "A's quiet VOQs did not deliver their packets"
    held = []
    for _, port, tclass in quiet[:31]:
        credit, dequeued = await voq_counts(env.rtl[0], env.config.voq_base(B, port) + tclass)
        held.append(count_diff(credit, dequeued))
    env.log.info(f"idle credit held by A's quiet VOQs at cycle {env.now}: {held}")
    filled = await budget_fill(env.rtl[1])
    assert sum(held) >= filled, "A's quiet VOQs hold too little idle credit to fill B's budget"
    for source, port, tclass in quiet[31:]:
        env.offer(env.packet(source, B, 1000, port=port, tclass=tclass, seed=f"quiet-{source}"))
    assert await env.wait_idle(20000), "the peers' quiet VOQs did not deliver their packets"
    env.log.info(f"64 VOQs delivered one packet each by cycle {env.now}")

    # Wait past the reclaim bound of N + 9 refresh periods and a one-way path delay
    reported = {}

    def status_to_b(adapter, link, cell, now):
        if adapter == A and cell.cell_type == CELL_STATUS and cell.dest == B:
            message = parse_status(cell.payload)
            for index, counts in enumerate(message["entries"]):
                reported[message["first_voq"] + index] = counts

    env.fabric.ingress_hook = status_to_b
    bound = (periods + 9) * refresh + env.fabric.max_delay + env.fabric.jitter
    await env.cycles(bound)
    env.fabric.ingress_hook = None
    quiet_voqs = [env.config.voq_base(B, port) + tclass for _, port, tclass in quiet[:31]]
    unsettled = {voq: reported.get(voq) for voq in quiet_voqs
                 if reported.get(voq) is None or reported[voq][0] != reported[voq][1]}
    env.log.info(f"last status of A's quiet VOQs: {len(quiet_voqs) - len(unsettled)} show E "
                 f"equal to C, others {unsettled}")
    held = []
    for _, port, tclass in quiet[:31]:
        credit, dequeued = await voq_counts(env.rtl[0], env.config.voq_base(B, port) + tclass)
        held.append(count_diff(credit, dequeued))
    env.log.info(f"idle credit held by A's quiet VOQs {bound} cycles later: {held}")
    assert not any(units > 0 for units in held), "a quiet VOQ of A kept its idle credit"
    assert not unsettled, "a quiet VOQ's last status did not show E equal to C"

    # B's idle sum went up to its budget and is back at zero
    budget = await env.rtl[1].read(regs.ESCHED_IDLE_BUDGET)
    peak = await env.rtl[1].read(regs.ESCHED_IDLE_PEAK)
    total = await env.rtl[1].read(regs.ESCHED_IDLE_TOTAL)
    env.log.info(f"B's IDLE_PEAK {peak} and IDLE_TOTAL {total} against IDLE_BUDGET {budget}")
    assert budget - 176 < peak <= budget, f"IDLE_PEAK {peak} against IDLE_BUDGET {budget}"
    assert total == 0, f"IDLE_TOTAL {total} after every flow went quiet"

    # A VOQ that sends now must hold idle credit after it drains
    voq = env.config.voq_base(B, measured[0]) + measured[1]
    await warm(env, A, B, *measured)
    credit, dequeued = await voq_counts(env.rtl[0], voq)
    env.log.info(f"VOQ {voq} holds C {credit} Q {dequeued} after its warm-up packet")
    assert count_diff(credit, dequeued) > 0, "the new VOQ holds no idle credit"
    ingress = await measure_ingress(env, A, B, *measured)
    env.log.info(f"ingress latency {ingress} cycles (target {INGRESS_TARGET})")
    await env.finish()
    assert ingress <= INGRESS_TARGET, f"ingress latency {ingress} cycles"


@cocotb.test()
async def forfeit_after_source_reset(dut):
    """Idle credit that A held before its core reset returns to B's budget after the reset."""
    periods = 8
    env = await started(dut, "forfeit_after_source_reset", forfeit=periods, max_cycles=60000)
    refresh = env.config.timers["refresh"]
    rtl = env.rtl[0]
    for port in range(env.config.ports_used):
        for tclass in range(8):
            env.offer(env.packet(A, B, 1000, port=port, tclass=tclass, seed=f"before-{port}"))
    assert await env.wait_idle(20000), "A's packets not delivered"
    held = 0
    for port in range(env.config.ports_used):
        for tclass in range(8):
            credit, dequeued = await voq_counts(rtl, env.config.voq_base(B, port) + tclass)
            held += max(0, count_diff(credit, dequeued))
    env.log.info(f"A's VOQs toward B hold {held} units of idle credit before the reset")
    assert held >= await budget_fill(env.rtl[1]), "B's idle budget is not taken by A's flows"

    # Reset A's core before any of its VOQs forfeits
    env.assert_core_reset(rtl)
    await env.cycles(20)
    await env.release_core_reset(rtl)
    await env.configure(rtl)
    await env.enable(rtl)
    await env.wait_running(rtl)
    env.log.info(f"A running again at cycle {env.now}")

    # A fresh VOQ of peer 2 holds idle credit once A's old flows settle at B
    await env.cycles((periods + 9) * refresh + env.fabric.max_delay + env.fabric.jitter)
    peer = env.peers[PEER]
    voq = env.config.voq_base(B, 2) + 5
    fresh = env.packet(PEER, B, 1000, port=2, tclass=5, seed="fresh")
    env.offer(fresh)
    assert await env.wait_idle(8000), "peer packet not delivered"
    await env.cycles(refresh)
    queue = peer.voqs[voq]

    # The peer may forfeit its surplus meanwhile, so compare C with the packet's own units
    surplus = count_diff(queue.credit, packet_units(fresh))
    env.log.info(f"peer {PEER} VOQ {voq} holds C {queue.credit} Q {queue.dequeued} after one "
                 f"packet, granted {surplus} units beyond it")
    await env.finish()
    assert surplus > 0, "the peer's fresh VOQ got no idle credit, A's old flows still hold B's budget"


@cocotb.test()
async def forfeit_skips_open_packet(dut):
    """A packet stalled in mid-arrival for longer than the forfeit time keeps its VOQ's credit."""
    periods = 4
    env = await started(dut, "forfeit_skips_open_packet", forfeit=periods, max_cycles=40000)
    refresh = env.config.timers["refresh"]
    port, tclass = 1, 6
    voq = env.config.voq_base(B, port) + tclass
    rtl = env.rtl[0]
    warm_packet = env.packet(A, B, 1000, port=port, tclass=tclass, seed="open-warm")
    enqueued = packet_units(warm_packet)
    env.offer(warm_packet)
    assert await env.wait_idle(8000), "warm-up packet not delivered"
    credit, dequeued = await voq_counts(rtl, voq)
    env.log.info(f"VOQ {voq} holds C {credit} Q {dequeued}, E {enqueued} from the model")
    assert dequeued == enqueued and count_diff(credit, dequeued) > 0, "no idle credit to keep"

    # Record the E that A reports for the VOQ from here on
    reported = []

    def status_of(adapter, link, cell, now):
        if adapter == A and cell.cell_type == CELL_STATUS and cell.dest == B:
            message = parse_status(cell.payload)
            if message["first_voq"] <= voq < message["first_voq"] + 8:
                reported.append(message["entries"][voq - message["first_voq"]][0])

    env.fabric.ingress_hook = status_of

    # Stall the source after the first beat, past N + 1 scanner visits
    beats = []

    def stall(now):
        if rtl.s_tvalid.value and rtl.s_tready.value:
            beats.append(now)
            rtl.source.pause = True

    env.cycle_hooks.append(stall)
    packet = env.packet(A, B, 2000, port=port, tclass=tclass, seed="open-stalled")
    enqueued += packet_units(packet)
    env.offer(packet)
    await env.cycles((periods + 2) * refresh)
    env.cycle_hooks.remove(stall)
    env.log.info(f"{len(beats)} beats taken, then {periods + 2} periods stalled, E reported "
                 f"{reported}")
    rtl.source.pause = False
    assert await env.wait_idle(8000), "stalled packet not delivered"
    await env.cycles(refresh + 100)
    env.fabric.ingress_hook = None
    credit_end, dequeued_end = await voq_counts(rtl, voq)
    env.log.info(f"after the packet C {credit_end} Q {dequeued_end}, E reported {reported}, "
                 f"E {enqueued} from the model")
    await env.finish()
    assert dequeued_end == enqueued, f"Q {dequeued_end} against E {enqueued}"
    assert reported and max(reported, key=lambda e: count_diff(e, enqueued)) == enqueued, \
        f"E reported {reported}, credit forfeited while the packet was open"


async def overshoot_run(dut, name, sized_budget):
    env = await started(dut, name, system_size=16, forfeit=16, max_cycles=60000)
    rtl = env.rtl[0]
    ebufs = env.config.size["ebufs"]
    reserve = await rtl.read(regs.EBUF_RESERVE)

    # Size the idle budget to the egress buffer above its reserve, 4 units a buffer
    budget = await rtl.read(regs.ESCHED_IDLE_BUDGET)
    if sized_budget:
        budget = (ebufs - reserve) * 4
        await rtl.write(regs.ESCHED_IDLE_BUDGET, budget)
    env.log.info(f"IDLE_BUDGET of A {budget} units for {ebufs} egress buffers")
    peers = sorted(env.peers)
    for peer in peers:
        env.offer(env.packet(peer, A, 1000, port=0, tclass=peer % 8, seed=f"warm-{peer}"))
    assert await env.wait_idle(20000), "warm-up packets not delivered"
    await env.cycles(2 * env.config.timers["refresh"])
    holding = [p for p in peers
               if count_diff(env.peers[p].voqs[env.config.voq_base(A, 0) + p % 8].credit,
                             env.peers[p].voqs[env.config.voq_base(A, 0) + p % 8].dequeued) > 0]
    env.log.info(f"{len(holding)} of {len(peers)} peers hold idle credit toward port 0 of A")

    # Start every jumbo packet in the same cycle
    first_cells = {}
    onset = env.now

    def first_cell(adapter, link, cell, now):
        if cell.is_data and cell.sop and cell.dest == A and adapter in env.peers:
            first_cells.setdefault(adapter, now)

    env.fabric.ingress_hook = first_cell
    for peer in peers:
        env.offer(env.packet(peer, A, 9216, port=0, tclass=peer % 8, seed=f"jumbo-{peer}"))
    assert await env.wait_idle(30000), "jumbo packets not all delivered"
    env.fabric.ingress_hook = None
    on_idle = [p for p, t in first_cells.items() if t - onset < 4 * env.fabric.min_delay]
    env.log.info(f"{len(on_idle)} peers started on idle credit within "
                 f"{4 * env.fabric.min_delay} cycles of the onset")
    peak = await rtl.read(regs.ESCHED_IDLE_PEAK)
    env.log.info(f"A's IDLE_PEAK {peak} against IDLE_BUDGET {budget}")
    counts = await env.finish()
    assert 0 < peak <= budget, f"IDLE_PEAK {peak} against IDLE_BUDGET {budget}"
    admitted = min(8, budget // (IDLE_PER_FLOW + IDLE_START_OVERDRAFT))
    assert len(on_idle) >= len(holding) >= admitted, "too few sources started on idle credit"
    assert counts[A]["admit_drops"] == 0, "egress buffer refused a packet"
    assert counts[A]["gap_timeouts"] == counts[A]["crc_errors"] == 0, "cells lost at A"


@cocotb.test()
async def credit_overshoot_onset(dut):
    """Python peers start 9,216-byte packets on idle credit toward one port of A at once."""
    await overshoot_run(dut, "credit_overshoot_onset", sized_budget=True)


@cocotb.test()
async def credit_overshoot_default_budget(dut):
    """The same onset with the reset IDLE_BUDGET, which admits at least five sources on idle
    credit."""
    await overshoot_run(dut, "credit_overshoot_default_budget", sized_budget=False)


# Ingress line rate behind a backlog

def paced(rate):
    """Yield how many packets to offer in each cycle for a mean rate below one a cycle."""
    budget = 0.0
    while True:
        budget += rate
        count = int(budget)
        budget -= count
        yield count


@cocotb.test()
async def one_voq_line_rate(dut):
    """In a permutation, one VOQ behind a deep backlog of 200-byte packets keeps the link rate."""
    env = await started(dut, "one_voq_line_rate", max_cycles=40000)
    port, tclass = 2, 3
    voq_key = (A, PEER, tclass)

    # Send to a Python peer, whose egress earns credit faster than the links carry it, so only
    # the ingress of A is measured
    env.config.shaper_rate = 16384

    # The reset DEPTH_LIMIT must let the request cover a status interval and a round trip at the
    # link rate
    depth = await env.rtl[0].read(regs.IBUF_DEPTH_LIMIT)
    await warm(env, A, PEER, port, tclass)
    cells = env.watch_cells()
    control = []
    env.fabric.rtl_cell_listeners.append(
        lambda adapter, link, cell: control.append(cell.meta["start"])
        if adapter == A and not cell.is_data else None)

    # Build a backlog slightly faster than eight links carry 14-word cells, then hold it at the
    # link rate so that the depth limit drops nothing
    link_rate = LINKS / (1 + payload_words(200))
    offer_rate = min(1.0, 1.08 * link_rate)
    env.log.info(f"link limit {link_rate:.3f} cells a cycle, offering {offer_rate:.3f}, "
                 f"DEPTH_LIMIT {depth}")
    start = env.now
    offered = 0
    offered_by_window = 0
    pace = paced(offer_rate)
    for step in range(3600):
        for _ in range(next(pace)):
            offered += 1
            env.offer(env.packet(A, PEER, 200, port=port, tclass=tclass, seed=f"rate-{offered}"))
        if step == 1200:
            offered_by_window = offered
            pace = paced(link_rate)

        # Run the rest of the permutation at a light load
        if step % 40 == 0:
            for source, dest in ((PEER, A), (B, 3), (3, B)):
                env.offer(env.packet(source, dest, 1200, port=1, tclass=1,
                                     seed=f"perm-{source}-{step}"))
        await env.cycles(1)

    # Measure 2,000 cycles once the backlog is built
    credit, dequeued = await voq_counts(env.rtl[0], env.config.voq_base(PEER, port) + tclass)
    env.log.info(f"the VOQ holds C - Q = {count_diff(credit, dequeued)} units at the end of the "
                 f"run")
    sent = sorted(cell.meta["start"] for adapter, _, cell in cells
                  if (adapter, cell.dest, cell.tclass) == voq_key)
    window = [t for t in sent if start + 1200 <= t < start + 3200]
    rate = len(window) / 2000

    # Leave the link words taken by A's status and credit cells out of the limit
    control_words = sum(1 + payload_words(64) for t in control if start + 1200 <= t < start + 3200)
    limit = min(1.0, (LINKS * 2000 - control_words) / (1 + payload_words(200)) / 2000)
    backlog = offered_by_window - len([t for t in sent if t < start + 1200])
    env.log.info(f"{offered} packets offered, backlog {backlog} at the window start, "
                 f"{rate:.3f} cells a cycle over 2,000 cycles, {rate / limit:.3f} of the "
                 f"{limit:.3f} the links carry beside {control_words} words of control cells")
    assert backlog > 40, f"backlog of {backlog} packets is too shallow to measure"
    assert rate >= LINE_RATE_TARGET * limit, \
        f"{rate:.3f} cells a cycle against {LINE_RATE_TARGET * limit:.3f}"
    assert await env.wait_idle(20000), "line-rate packets not delivered"
    await env.finish()


@cocotb.test()
async def egress_small_packet_rate(dut):
    """B's output keeps up with one stream of 200-byte packets at 0.9 of what its links carry."""
    env = await started(dut, "egress_small_packet_rate", max_cycles=40000)
    port, tclass = 1, 2
    link_rate = LINKS / (1 + payload_words(200))
    load = 0.9 * link_rate
    await env.rtl[1].write(regs.shaper_address(port), 16384)
    env.peers[PEER].depth_limit = env.config.size["ibufs"]
    await warm(env, PEER, B, port, tclass, seed="small-warm")
    outputs = []
    rtl_b = env.rtl[1]

    def watch(now):
        if rtl_b.m_tvalid.value and rtl_b.m_tready.value and rtl_b.sink.bus.tlast.value:
            outputs.append(now)

    # Offer one permutation stream from peer 2, so one context and one output queue carry it
    env.cycle_hooks.append(watch)
    env.log.info(f"offering {load:.3f} packets a cycle of 200 bytes from peer {PEER} to B")
    start = env.now
    pace = paced(load)
    index = 0
    for _ in range(3000):
        for _ in range(next(pace)):
            env.offer(env.packet(PEER, B, 200, port=port, tclass=tclass, seed=f"small-{index}"))
            index += 1
        await env.cycles(1)
    window = [t for t in outputs if start + 1000 <= t < start + 3000]
    rate = len(window) / 2000
    env.log.info(f"B sent {rate:.3f} packets a cycle over cycles 1,000 to 3,000 of the run "
                 f"({index} offered, {load:.3f} a cycle)")
    env.cycle_hooks.remove(watch)
    assert rate >= LINE_RATE_TARGET * load, f"{rate:.3f} packets a cycle against {load:.3f}"
    assert await env.wait_idle(20000), "small packets not delivered"
    await env.finish()


# Flush of an unreachable destination

@cocotb.test()
async def flush_accounting(dut):
    """A removed destination's VOQ is flushed with Q equal to E and every buffer returned."""
    env = await started(dut, "flush_accounting", max_cycles=60000,
                        timers={regs.CSR_AGE_OUT: 6000})
    rtl = env.rtl[0]
    gone = 3
    port, tclass = 1, 2
    voq = env.config.voq_base(gone, port) + tclass
    reset_free = env.config.size["ibufs"]
    free = await rtl.read(regs.IBUF_FREE_BUFFERS)
    assert free == reset_free, f"FREE_BUFFERS {free} after reset, {reset_free} expected"

    # Warm the VOQ so it holds credit, and track E from the packets it admits
    enqueued = 0
    for index in range(1):
        packet = env.packet(A, gone, 1000, port=port, tclass=tclass, seed=f"flush-warm-{index}")
        enqueued += packet_units(packet)
        env.offer(packet)
    assert await env.wait_idle(8000), "warm-up packets not delivered"
    await env.cycles(2 * env.config.timers["refresh"])
    credit, dequeued = await voq_counts(rtl, voq)
    env.log.info(f"VOQ {voq} holds C {credit} Q {dequeued}, E {enqueued} from the model")
    assert count_diff(credit, dequeued) > 0, "the VOQ toward the destination holds no credit"
    assert dequeued == enqueued, f"Q {dequeued} before removal, E {enqueued}"

    # Withdraw its reachability, then queue packets behind the credit
    for link in range(LINKS):
        env.fabric.fail_link(gone, link)
    env.log.info(f"adapter {gone} removed at cycle {env.now}")
    await env.cycles(2 * env.config.timers["refresh"])

    # An empty VOQ has E equal to Q, and a forfeit may have advanced both to C
    _, base = await voq_counts(rtl, voq)
    assert base in (enqueued, credit), f"Q {base} of the empty VOQ, E {enqueued} or C {credit}"
    enqueued = base
    for index, length in enumerate((3000, 2000)):
        packet = env.packet(A, gone, length, port=port, tclass=tclass, seed=f"flush-{index}")
        enqueued += packet_units(packet)
        env.offer(packet, expect_drop=True)

    # Keep other destinations busy through the age-out
    for index in range(40):
        env.offer(env.packet(A, B, 500 + 37 * index, port=index % 4, tclass=index % 8))
        env.offer(env.packet(A, PEER, 700 + 11 * index, port=index % 4, tclass=index % 8))
        await env.cycles(200)
    assert await env.wait_idle(8000), "traffic to other destinations not delivered"
    flushes = await rtl.read(regs.ISCHED_FLUSHES)
    credit_after, dequeued_after = await voq_counts(rtl, voq)
    env.log.info(f"FLUSHES {flushes}, VOQ {voq} C {credit_after} Q {dequeued_after}, "
                 f"E {enqueued & COUNT_MASK} from the model")
    free = await rtl.read(regs.IBUF_FREE_BUFFERS)
    env.log.info(f"FREE_BUFFERS {free} after the flush")

    # Restore the destination and read E from the status cells of the VOQ's group
    statuses = []

    def status_of(adapter, link, cell, now):
        if adapter == A and cell.cell_type == CELL_STATUS and cell.dest == gone:
            message = parse_status(cell.payload)
            first = message["first_voq"]
            if first <= voq < first + 8:
                statuses.append(message["entries"][voq - first])

    env.fabric.ingress_hook = status_of
    for link in range(LINKS):
        env.fabric.restore_link(gone, link)
    await env.cycles(4 * env.config.timers["refresh"])
    env.fabric.ingress_hook = None
    env.log.info(f"status entries (E, C) for VOQ {voq} after restore: {statuses[:4]}")
    env.offer(env.packet(A, gone, 800, port=port, tclass=tclass, seed="after-restore"))
    assert await env.wait_idle(8000), "packet after restore not delivered"
    counts = await env.finish()
    assert flushes >= 1, "no flush counted after the age-out time"
    assert dequeued_after == enqueued & COUNT_MASK, \
        f"Q {dequeued_after} after the flush, E {enqueued & COUNT_MASK} from the model"
    held = count_diff(credit_after, dequeued_after)
    assert -144 < held <= 32, f"C {credit_after} Q {dequeued_after} after the flush"
    assert statuses, "no status for the flushed VOQ after restore"
    assert statuses[0][0] == dequeued_after, f"status E {statuses[0][0]} Q {dequeued_after}"
    assert free == reset_free, f"FREE_BUFFERS {free} after the flush, reset value {reset_free}"
    assert counts[A]["abandoned_cells"] == 0, "cells abandoned though no packet had started"


@cocotb.test()
async def flush_with_arrivals(dut):
    """Packets keep arriving for a removed destination through its age-out flush."""
    age_out = 6000
    env = await started(dut, "flush_with_arrivals", max_cycles=60000,
                        timers={regs.CSR_AGE_OUT: age_out})
    rtl = env.rtl[0]
    gone = 3
    port, tclass = 2, 4
    voq = env.config.voq_base(gone, port) + tclass
    reset_free = env.config.size["ibufs"]
    await warm(env, A, gone, port, tclass, seed="arrivals-warm")
    _, base = await voq_counts(rtl, voq)
    for link in range(LINKS):
        env.fabric.fail_link(gone, link)
    removed_at = env.now
    env.log.info(f"adapter {gone} removed at cycle {removed_at}, Q {base}")

    # Offer one 1,000-byte packet every 100 cycles until well past the age-out
    size = 1000
    units = packet_units(env.packet(A, gone, size))
    offered = 0
    while env.now - removed_at < age_out + 1500:
        env.offer(env.packet(A, gone, size, port=port, tclass=tclass, seed=f"arrival-{offered}"),
                  expect_drop=True)
        offered += 1
        env.offer(env.packet(A, B, 700, port=port, tclass=tclass, seed=f"other-{offered}"))
        await env.cycles(100)
    await env.cycles(2 * age_out)
    assert await env.wait_idle(8000), "traffic to B not delivered"
    _, dequeued = await voq_counts(rtl, voq)
    free = await rtl.read(regs.IBUF_FREE_BUFFERS)
    flushes = await rtl.read(regs.ISCHED_FLUSHES)

    # Restore the destination and take E from the VOQ's next status
    statuses = []

    def status_of(adapter, link, cell, now):
        if adapter == A and cell.cell_type == CELL_STATUS and cell.dest == gone:
            message = parse_status(cell.payload)
            if message["first_voq"] <= voq < message["first_voq"] + 8:
                statuses.append(message["entries"][voq - message["first_voq"]][0])

    env.fabric.ingress_hook = status_of
    for link in range(LINKS):
        env.fabric.restore_link(gone, link)
    await env.cycles(3 * env.config.timers["refresh"])
    env.fabric.ingress_hook = None
    admitted = count_diff(dequeued, base) / units
    env.log.info(f"{offered} packets offered to the removed destination, Q advanced by "
                 f"{admitted} packets, FLUSHES {flushes}, FREE_BUFFERS {free}, E in status "
                 f"{statuses[:3]}")
    await env.finish()
    assert flushes >= 1, "no flush counted"
    assert free == reset_free, f"FREE_BUFFERS {free}, reset value {reset_free}"
    assert admitted == int(admitted) and 0 < admitted <= offered, \
        f"Q advanced by {count_diff(dequeued, base)} units, not whole packets of {units}"
    assert statuses and statuses[0] == dequeued, f"E in status {statuses[:1]} against Q {dequeued}"


# Multicast

@cocotb.test()
async def multicast_beside_unicast(dut):
    """A multicast flow waits on its held link while unicast keeps its rate on the others."""
    groups = {9: {B: 2}}
    env = await started(dut, "multicast_beside_unicast", mc_groups=groups, max_cycles=60000)
    cells = env.watch_cells()
    env.offer(env.packet(A, 0, 600, tclass=4, mcast=1, mc_group=9, seed="mc-probe"))
    assert await env.wait_idle(6000), "multicast probe not delivered"
    links = {link for adapter, link, cell in cells if cell.cell_type == CELL_MCAST}
    assert len(links) == 1, f"multicast flow used links {links}"
    pinned = links.pop()
    env.log.info(f"multicast flow (group 9, class 4) pinned to link {pinned}")
    for tclass in range(4):
        await warm(env, A, B, tclass, tclass, seed=f"warm-{tclass}")

    # Hold the pinned link in XOFF with multicast waiting on it
    port = env.fabric.ports[(A, pinned)]
    port.forced_xoff = True
    for index in range(6):
        env.offer(env.packet(A, 0, 9216, tclass=4, mcast=1, mc_group=9, seed=f"mc-{index}"))
    await env.cycles(50)

    # Offer unicast at 0.95 of the shaped line rate of the four ports
    line_bytes = env.config.ports_used * env.config.port_rate * 2048 / 65536
    load = 0.95 * line_bytes
    size = 1024
    window = 6000
    settle = 1000
    env.log.info(f"unicast offered at {load:.1f} bytes a cycle beside the held multicast")
    start = env.now
    budget = 0.0
    index = 0
    while env.now - start < window:
        budget += 16 * load
        while budget >= size:
            budget -= size
            env.offer(env.packet(A, B, size, port=index % 4, tclass=index % 4,
                                 seed=f"uni-{index}"))
            index += 1
        await env.cycles(16)

    # Compare the unicast bytes sent once settled with the bytes offered in that time
    sent = sum(cell.length for adapter, link, cell in cells
               if adapter == A and cell.cell_type == CELL_UNICAST
               and start + settle <= cell.meta["start"] < start + window)
    rate = sent / (window - settle)
    on_pinned = [cell for adapter, link, cell in cells
                 if adapter == A and link == pinned and cell.meta["start"] > start]
    env.log.info(f"unicast sent {rate:.1f} bytes a cycle against {load:.1f} offered while "
                 f"multicast waited, {len(on_pinned)} cells on the held link")
    port.forced_xoff = False
    assert await env.wait_idle(20000), "traffic not delivered after release"
    await env.finish()
    assert not on_pinned, "a cell started on the link held in XOFF"
    assert rate >= LINE_RATE_TARGET * load, \
        f"unicast {rate:.1f} bytes a cycle against {load:.1f} offered"


@cocotb.test()
async def multicast_hashed_order(dut):
    """Multicast flows spread over every link and each is delivered in order."""
    groups = {group: {B: group % 4, PEER: (group + 1) % 4} for group in range(1, 9)}
    env = await started(dut, "multicast_hashed_order", mc_groups=groups, max_cycles=60000)
    cells = env.watch_cells()
    rng = random.Random("multicast-hash-order")
    for round_index in range(4):
        for group in range(1, 9):
            for tclass in range(8):
                length = rng.choice((100, 300, 700, 1500))
                env.offer(env.packet(A, 0, length, tclass=tclass, mcast=1, mc_group=group,
                                     seed=f"mch-{round_index}-{group}-{tclass}"))
        assert await env.wait_idle(20000), f"multicast round {round_index} not delivered"
        env.log.info(f"multicast round {round_index} delivered by cycle {env.now}")
    per_flow = collections.defaultdict(set)
    for adapter, link, cell in cells:
        if cell.cell_type == CELL_MCAST:
            per_flow[(cell.dest, cell.tclass)].add(link)
    used = set().union(*per_flow.values())
    env.log.info(f"{len(per_flow)} multicast flows over links {sorted(used)}")
    await env.finish()
    split = {flow: links for flow, links in per_flow.items() if len(links) > 1}
    assert not split, f"flows split over links: {split}"
    assert used == set(range(LINKS)), f"multicast used only links {sorted(used)}"


@cocotb.test()
async def multicast_table_drops(dut):
    """A start of packet that finds the multicast reassembly table full is dropped and counted."""
    groups = {3: {B: 1}}
    env = await started(dut, "multicast_table_drops", mc_groups=groups, max_cycles=40000)
    sources = [PEER, 3, A]

    # Open eight packets at B by dropping their end-of-packet cells in the fabric
    opened = [env.packet(sources[index % 2], 0, 700, tclass=index // 2 % 8, mcast=1, mc_group=3,
                         seed=f"open-{index}") for index in range(MC_TABLE_ENTRIES)]
    dropped_keys = {(packet.source, packet.tclass) for packet in opened}
    env.fabric.drop_hook = lambda adapter, link, cell: (
        cell.cell_type == CELL_MCAST and cell.eop and (adapter, cell.tclass) in dropped_keys)
    starts = []
    env.fabric.rtl_delivery_listeners.append(
        lambda adapter, link, cell, now: starts.append(now)
        if adapter == B and cell.cell_type == CELL_MCAST and cell.sop else None)
    for packet in opened:
        env.offer(packet, expect_drop=True)

    # Send the victim only once every opened packet has started at B
    limit = env.now + env.config.timers["gap_timeout"] // 2
    while len(starts) < MC_TABLE_ENTRIES and env.now < limit:
        await env.cycles(8)
    env.log.info(f"{len(starts)} multicast packets opened at B by cycle {env.now}")
    assert len(starts) == MC_TABLE_ENTRIES, "not every packet reached B"
    victim = env.packet(A, 0, 500, tclass=0, mcast=1, mc_group=3, seed="victim")
    env.offer(victim, expect_drop=True)
    await env.cycles(600)
    table_drops = await env.rtl[1].read(regs.REORDER_MC_TABLE_DROPS)
    env.log.info(f"MC_TABLE_DROPS at B {table_drops} with {MC_TABLE_ENTRIES} packets open")

    # After the gap timeout frees the table, multicast runs again
    env.fabric.drop_hook = None
    await env.cycles(env.config.timers["gap_timeout"] + 200)
    env.offer(env.packet(A, 0, 500, tclass=0, mcast=1, mc_group=3, seed="after"))
    await env.wait_idle(6000)
    await env.finish()
    assert table_drops == 1, f"MC_TABLE_DROPS {table_drops}, 1 expected"


@cocotb.test()
async def multicast_unmapped_drops(dut):
    """A multicast packet for a group with no MC_PORT entry is dropped and counted."""
    groups = {6: {B: 3, PEER: 0}}
    env = await started(dut, "multicast_unmapped_drops", mc_groups=groups,
                        mc_unmapped=[(B, 6)], max_cycles=40000)
    count = 5
    for index in range(count):
        packet = env.packet(A, 0, 300 + 500 * index, tclass=index, mcast=1, mc_group=6,
                            seed=f"unmapped-{index}")
        env.offer(packet)
        env.scoreboard.must_drop.add((env.scoreboard.key(B, A, 3, index, 1, 6), packet.ident))
        await env.cycles(100)
    await env.cycles(3000)
    await env.wait_idle(6000)
    drops = await env.rtl[1].read(regs.EBUF_MC_UNMAPPED_DROPS)
    env.log.info(f"MC_UNMAPPED_DROPS at B {drops} for {count} packets")
    await env.finish()
    assert drops == count, f"MC_UNMAPPED_DROPS {drops}, {count} expected"


# Egress latency of a maximum packet

@cocotb.test()
async def egress_latency_jumbo(dut):
    """Last word of the last cell of a 9,216-byte packet to its first output beat."""
    env = await started(dut, "egress_latency_jumbo", max_cycles=40000)
    results = []
    for source, tclass in ((A, 3), (PEER, 5)):
        await warm(env, source, B, 1, tclass, length=9216, seed=f"warm-{source}")
        egress = await measure_egress(env, source, B, 1, tclass, 9216, seed=f"jumbo-{source}")
        env.log.info(f"egress latency of 9,216 bytes from {source}: {egress} cycles "
                     f"(target {EGRESS_TARGET})")
        results.append(egress)
    await env.finish()
    assert max(results) <= EGRESS_TARGET, f"egress latency {results} cycles"


# Run-time modes

async def mode_traffic(env, sources, dests, count=40, classes=8, gap=40, seed="modes"):
    """Offer packets between the listed adapters and wait until each is delivered."""
    rng = random.Random(seed)
    for index in range(count):
        source = rng.choice(sources)
        dest = rng.choice([d for d in dests if d != source])
        env.offer(env.packet(source, dest, rng.randint(193, 3000),
                             port=rng.randrange(env.config.ports_used),
                             tclass=rng.randrange(classes), seed=f"{seed}-{index}"))
        await env.cycles(gap)
    assert await env.wait_idle(20000), f"{seed}: traffic not delivered"


@cocotb.test()
async def system_size_two(dut):
    """Two adapters alone on the fabric."""
    env = await started(dut, "system_size_two", system_size=2, max_cycles=40000)
    await mode_traffic(env, [A, B], [A, B], seed="size-two")
    await env.finish()


@cocotb.test()
async def system_size_256(dut):
    """ADAPTER.system_size 256 with four adapters present and the rest unmapped."""
    env = await started(dut, "system_size_256", size_register=256, max_cycles=40000)
    await mode_traffic(env, [A, B, PEER], [A, B, PEER, 3], seed="size-256")
    env.offer(env.packet(A, 12, 400), expect_drop=True)
    await env.cycles(500)
    counts = await env.finish(expect_drops=1)
    assert counts[A]["drop_unmapped"] == 1, "packet to an absent adapter not counted"


@cocotb.test()
async def active_links_with_holes(dut):
    """An active link map with holes keeps every cell of A and B off the inactive links."""
    active = 0b10110101
    env = await started(dut, "active_links_with_holes", active_links=active, max_cycles=40000)
    cells = env.watch_cells()
    await mode_traffic(env, [A, B, PEER], [A, B, PEER, 3], count=60, seed="holes")
    used = {link for _, link, _ in cells}
    env.log.info(f"data cells of A and B used links {sorted(used)}, map {active:#010b}")
    await env.finish()
    assert used and not used - {l for l in range(LINKS) if active >> l & 1}, \
        f"cells on inactive links {sorted(used)}"


async def plane_run(dut, planes):
    env = await started(dut, f"planes_{planes}", plane_count=planes, max_cycles=40000)
    cells = env.watch_cells()
    await mode_traffic(env, [A, B, PEER], [A, B, PEER, 3], seed=f"planes-{planes}")
    per_plane = collections.Counter(link % planes for _, link, _ in cells)
    env.log.info(f"{planes} planes: data cells per plane {dict(per_plane)}")
    await env.finish()
    assert len(per_plane) == planes, f"cells reached only planes {sorted(per_plane)}"


@cocotb.test()
async def planes_one(dut):
    """One plane."""
    await plane_run(dut, 1)


@cocotb.test()
async def planes_four(dut):
    """Four planes, two links of each adapter in each."""
    await plane_run(dut, 4)


async def class_run(dut, classes):
    env = await started(dut, f"classes_{classes}", class_count=classes, max_cycles=40000)
    await mode_traffic(env, [A, B, PEER], [A, B, PEER, 3], classes=classes,
                       seed=f"classes-{classes}")
    await env.finish()


@cocotb.test()
async def classes_one(dut):
    """Class count 1, traffic in class 0."""
    await class_run(dut, 1)


@cocotb.test()
async def classes_four(dut):
    """Class count 4, traffic in classes 0 to 3."""
    await class_run(dut, 4)


@cocotb.test()
async def mode_change_while_disabled(dut):
    """Clear enable, change the class count and system size, enable again, traffic resumes."""
    env = await started(dut, "mode_change_while_disabled", max_cycles=60000)
    await mode_traffic(env, [A, B, PEER], [A, B, PEER, 3], count=20, seed="before-change")
    for rtl in env.rtl:
        await rtl.write(regs.CSR_CONTROL, 0)
    status = [await rtl.read(regs.CSR_STATUS) for rtl in env.rtl]
    env.log.info(f"enable cleared at cycle {env.now}, STATUS {status}")
    for rtl in env.rtl:
        await rtl.write(regs.CSR_PLANES, env.config.plane_count | 4 << 8)
        await rtl.write(regs.CSR_ADAPTER, rtl.adapter_id | 16 << 8)
    for rtl in env.rtl:
        await env.enable(rtl)
    await cocotb.triggers.gather(*(env.wait_running(rtl) for rtl in env.rtl))
    env.log.info(f"enabled again with class count 4 and system size 16 at cycle {env.now}")
    await mode_traffic(env, [A, B, PEER], [A, B, PEER, 3], count=30, classes=4,
                       seed="after-change")
    await env.finish()


@cocotb.test()
async def active_links_under_traffic(dut):
    """Links leave and rejoin ACTIVE_LINKS under traffic; only cells dropped on them cost."""
    env = await started(dut, "active_links_under_traffic", max_cycles=60000)
    cells = env.watch_cells()
    removed = 0b00100100
    rng = random.Random("active-under-traffic")
    stop = [False]

    async def traffic():
        index = 0
        while not stop[0]:
            for source in (A, B, PEER):
                dest = rng.choice([d for d in (A, B, PEER, 3) if d != source])
                env.offer(env.packet(source, dest, rng.randint(193, 4000),
                                     port=rng.randrange(4), tclass=rng.randrange(8),
                                     seed=f"active-{index}-{source}"))
            index += 1
            await env.cycles(60)

    # Time the map of each adapter from its own write, because the two writes are cycles apart
    task = cocotb.start_soon(traffic())
    await env.cycles(1500)
    changed_at = {}
    for rtl in env.rtl:
        await rtl.write(regs.CSR_ACTIVE_LINKS, ALL_LINKS & ~removed)
        changed_at[rtl.adapter_id] = env.now
    env.log.info(f"links {removed:#010b} removed from ACTIVE_LINKS at cycles {changed_at}")
    await env.cycles(2000)
    restored_at = {}
    for rtl in env.rtl:
        await rtl.write(regs.CSR_ACTIVE_LINKS, ALL_LINKS)
        restored_at[rtl.adapter_id] = env.now
    env.log.info(f"links restored at cycles {restored_at}")
    await env.cycles(1500)
    stop[0] = True
    await task
    await env.wait_idle(20000, quiet=4000)
    late = [(adapter, link, cell.meta["start"]) for adapter, link, cell in cells
            if removed >> link & 1
            and changed_at[adapter] + 40 < cell.meta["start"] < restored_at[adapter]]
    rejoined = [1 for adapter, link, cell in cells
                if removed >> link & 1 and cell.meta["start"] > restored_at[adapter]]
    counts = await env.finish(allow_loss=True)
    lost = len(env.scoreboard.lost())
    dropped = sum(c["dropped_link_down"] for c in counts.values())
    env.log.info(f"{lost} packets lost, {dropped} cells dropped on removed links, "
                 f"{len(late)} cells started on removed links, {len(rejoined)} after restore")
    assert not late, f"cells on removed links after the change: {late[:4]}"
    assert lost <= dropped, f"{lost} packets lost for {dropped} cells dropped on removed links"
    assert rejoined, "restored links carried no cell"


# Direct mesh of two to four adapters

async def mesh_run(dut, size):
    env = MeshPairEnv(dut, f"mesh_{size}", size, max_cycles=60000)
    await env.bring_up()
    cells = env.watch_cells()
    adapters = list(range(size))
    rng = random.Random(f"mesh-{size}")
    for index in range(30 * size):
        source = rng.choice(adapters)
        dest = rng.choice(adapters if source in RTL_IDS else [a for a in adapters if a != source])
        env.offer(env.packet(source, dest, rng.randint(193, 4000), port=rng.randrange(4),
                             tclass=rng.randrange(8), seed=f"mesh-{size}-{index}"))
        await env.cycles(30)
    assert await env.wait_idle(20000), f"mesh of {size}: traffic not delivered"

    # Every RTL cell left on a link wired to its destination, spread over all of them
    used = collections.defaultdict(set)
    for adapter, link, cell in cells:
        if cell.cell_type == CELL_UNICAST:
            used[(adapter, cell.dest)].add(link)
    for (adapter, dest), links in sorted(used.items()):
        wired = {link for link in range(LINKS) if env.wiring[(adapter, link)][0] == dest}
        env.log.info(f"adapter {adapter} to {dest}: links {sorted(links)} of {sorted(wired)}")
        assert links == wired, f"adapter {adapter} to {dest} used links {sorted(links)}"
    loopback = [cell for adapter, link, cell in cells if cell.dest == adapter]
    await env.finish()
    assert not loopback, "cells for the adapter itself left on a link"
    assert len(used) >= 2 * (size - 1), f"only {sorted(used)} pairs carried cells"


@cocotb.test()
async def mesh_two(dut):
    """Two RTL adapters in direct mesh, all eight links between them."""
    await mesh_run(dut, 2)


@cocotb.test()
async def mesh_three(dut):
    """Three adapters in direct mesh, four links to each peer."""
    await mesh_run(dut, 3)


@cocotb.test()
async def mesh_four(dut):
    """Four adapters in direct mesh, two or three links to each peer."""
    await mesh_run(dut, 4)

"""Egress buffer and peer reset tests"""

import collections
import dataclasses
import itertools

import cocotb

import afa_regs as regs
from pair_env import LINKS, RTL_IDS
from feature_tests import FeatureEnv
from fault_tests import PacedOffer
from review_tests import ODD_LENGTH, EgressLedger, RogueModel
from adapter_model import AdapterModel
from cell_codec import (CELL_CREDIT, CELL_REACH, CELL_STATUS, MAX_PKT_UNITS, SEQ_MASK,
                        control_cell, count_diff, credit_payload, parse_credit)
from traffic_patterns import LINE_BYTES_PER_CYCLE

A, B = RTL_IDS
PEER = 2
FAR_PEER = 3
PEERS = (PEER, FAR_PEER)
CREDIT_PHASE = 65536
SHAPER_CREDIT_UNITS = 32


class OutputBySource:
    """Records every beat that leaves an RTL adapter's m_axis with its cycle and source."""

    def __init__(self, env, rtl):
        self.valid = rtl.m_tvalid
        self.ready = rtl.m_tready
        self.keep = getattr(env.dut, f"{rtl.prefix}_m_axis_tkeep")
        self.user = getattr(env.dut, f"{rtl.prefix}_m_axis_tuser")
        self.beats = []
        env.cycle_hooks.append(self.sample)

    def sample(self, now):
        if self.valid.value and self.ready.value:
            source = self.user.value.to_unsigned() >> 6 & 0xFF
            self.beats.append((now, source, self.keep.value.to_unsigned().bit_length()))

    def bytes_between(self, sources, start, end):
        return sum(count for cycle, source, count in self.beats
                   if start <= cycle < end and source in sources)


async def buffer_watch(env, rtl, samples, running, poll):
    """Read FREE_BUFFERS and ADMIT_DROPS of the adapter every `poll` cycles."""
    while running():
        free = await rtl.read(regs.EBUF_FREE_BUFFERS)
        drops = await rtl.read(regs.EBUF_ADMIT_DROPS)
        samples.append((env.now, free, drops))
        await env.cycles(poll)


def lost_by_source(env):
    lost = {}
    for key, packet in env.scoreboard.lost():
        lost.setdefault(key[1], []).append(packet)
    return lost


async def conclude(env, problems, allow_loss=False, limit=30000):
    """Wait for the packets still owed, run the end-of-test checks and fail on any problem."""
    if not await env.wait_idle(limit, quiet=4000):
        env.log.info(f"{env.scoreboard.outstanding()} packets still owed at cycle {env.now}")
    try:
        counts = await env.finish(allow_loss=allow_loss, uncounted_loss=allow_loss)
    except AssertionError as error:
        problems.append(str(error))
        counts = None
    for text in problems:
        env.log.error(text)
    assert not problems, problems[0]
    return counts


# Idle credit spent while the egress buffer sits at FULL_LEVEL

# Buffers a unit of requested credit can take: a 257-byte packet is charged 5 units and takes two
# buffers, a packet of 64 bytes alone in its cell is charged 1 unit and takes one
ODD_BUFFERS_PER_UNIT = 2 / 5
SMALL_BUFFERS_PER_UNIT = 1
IDLE_BUFFERS_PER_UNIT = 2 / 5
WARM_LENGTH = 64
SMALL_LENGTH = 64
JUMBO_LENGTH = 9216
FILL_CLASS = 0
IDLE_CLASSES = range(1, 8)

# Cycles between rounds of the fill, one packet a port a round. A takes one 64-byte packet a
# cycle at most, so the small packets come every cycle.
ODD_FILL_GAP = 12
SMALL_FILL_GAP = 4
LEVEL_POLL = 4
SPEND_SETTLE = 800
STATUS_SETTLE = 3


async def spend_idle_credit(env, peer, voq, port, tclass, spent, length, last_length):
    """Offer packets of `length` bytes one at a time, each when the VOQ is empty, until the VOQ's
    credit is used up. Each packet therefore starts idle while any credit is left. With
    last_length set, the last unit of credit starts one packet of that length instead."""
    queue = env.peers[peer].voqs[voq]
    start = queue.dequeued
    index = 0
    while True:
        if not queue.packets and queue.dequeued == queue.enqueued:
            room = count_diff(queue.credit, queue.dequeued)
            if room <= 0:
                break
            size = last_length if last_length and room == 1 else length
            enqueued = queue.enqueued
            env.offer(env.packet(peer, B, size, port=port, tclass=tclass,
                                 seed=f"spend-tern-{peer}-{voq}-{index}"))
            index += 1

            # Wait for the packet to reach the VOQ, because a small one waits for packing first
            while queue.enqueued == enqueued:
                await env.cycles(1)
        await env.cycles(1)
    spent[(peer, voq)] = count_diff(queue.dequeued, start)


async def fill_from_a(env, ports, stop, length, gap):
    """Keep A's VOQs toward every port of B backlogged with packets of `length` bytes until stop
    is set."""
    index = 0
    while not stop[0]:
        for port in ports:
            env.offer(env.packet(A, B, length, port=port, tclass=FILL_CLASS,
                                 seed=f"fill-heron-{port}-{index}"))
        index += 1
        await env.cycles(gap)


@cocotb.test()
async def idle_credit_at_full_level(dut):
    """Every flow that holds idle credit toward B spends it in 257-byte packets at the moment
    B's free buffers reach FULL_LEVEL, with B's output stopped.

    Python peers 2 and 3 each send one 64-byte packet on 28 flows, more than IDLE_BUDGET lets
    hold idle credit, so the idle credit of B's flows fills the budget. B's m_axis_tready is then
    held low and A fills B's buffer with 257-byte packets through all four ports until
    FREE_BUFFERS reads FULL_LEVEL or less. In that cycle every flow that holds idle credit starts
    spending it, one packet at a time so that each packet starts idle. B must take every cell,
    count no ADMIT_DROPS and deliver every packet once its output runs again, and the reset
    values must meet the sizing rule of the egress guide with the credit in flight that the test
    measures.
    """
    await spend_at_full_level(dut, "idle_credit_at_full_level", ODD_LENGTH, ODD_FILL_GAP,
                              ODD_BUFFERS_PER_UNIT, ODD_LENGTH, None)


@cocotb.test()
async def idle_credit_at_full_level_small_packets(dut):
    """The same spend at FULL_LEVEL with the packet sizes that take the most buffers a unit.

    A fills B's buffer with 64-byte packets, one to a cell, so that the granted credit in flight
    takes a buffer a unit. Every flow that holds idle credit spends it in 64-byte packets and
    starts a 9,216-byte packet with its last unit, so a flow that holds k units takes k + 35
    buffers. The sizing rule is checked at b = 1.
    """
    await spend_at_full_level(dut, "idle_credit_at_full_level_small_packets", SMALL_LENGTH,
                              SMALL_FILL_GAP, SMALL_BUFFERS_PER_UNIT, SMALL_LENGTH, JUMBO_LENGTH)


async def spend_at_full_level(dut, name, fill_length, fill_gap, buffers_per_unit, spend_length,
                              last_length):
    env = FeatureEnv(dut, name, forfeit=0, max_cycles=50000)
    await env.bring_up()
    rtl_b = env.rtl_of(B)
    depth = await env.rtl_of(A).read(regs.IBUF_DEPTH_LIMIT)
    for peer in env.peers.values():
        peer.depth_limit = depth
    ports = range(env.config.ports_used)
    ebufs = await rtl_b.read(regs.EBUF_FREE_BUFFERS)
    reserve = await rtl_b.read(regs.EBUF_RESERVE)
    full_level = await rtl_b.read(regs.EBUF_FULL_LEVEL)
    budget = await rtl_b.read(regs.ESCHED_IDLE_BUDGET)
    rates = [await rtl_b.read(regs.shaper_address(port)) for port in ports]
    env.log.info(f"B: {ebufs} free buffers, RESERVE {reserve}, FULL_LEVEL {full_level}, "
                 f"IDLE_BUDGET {budget}, SHAPER_RATE {rates}")

    # Give every flow one 64-byte packet, so each granted flow holds 31 units of idle credit
    ledger = EgressLedger(env)
    env.offer(env.packet(A, B, WARM_LENGTH, port=0, tclass=FILL_CLASS, seed="warm-a"))
    flows = [(peer, port, tclass) for tclass in IDLE_CLASSES for port in ports
             for peer in PEERS]
    for peer, port, tclass in flows:
        env.offer(env.packet(peer, B, WARM_LENGTH, port=port, tclass=tclass,
                             seed=f"warm-{peer}-{port}-{tclass}"))
    assert await env.wait_idle(12000), "warm-up packets not delivered"
    await env.cycles(STATUS_SETTLE * env.config.timers["refresh"])

    # Compare IDLE_TOTAL with the idle credit that the sources hold
    holders = {}
    for peer, port, tclass in flows:
        voq = env.config.voq_base(B, port) + tclass
        queue = env.peers[peer].voqs[voq]
        room = count_diff(queue.credit, queue.dequeued)
        if room > 0:
            holders[(peer, voq)] = (port, tclass, room)
    fill_voq = env.config.voq_base(B, 0) + FILL_CLASS
    credit = await env.rtl_of(A).read(regs.credit_address(fill_voq))
    dequeued = await env.rtl_of(A).read(regs.dequeued_address(fill_voq))
    a_room = max(count_diff(credit, dequeued), 0)
    held = sum(room for _, _, room in holders.values()) + a_room
    expected_total = held + MAX_PKT_UNITS * (len(holders) + (a_room > 0))
    idle_total = await rtl_b.read(regs.ESCHED_IDLE_TOTAL)
    env.log.info(f"cycle {env.now}: {len(holders)} of {len(flows)} peer flows and "
                 f"{int(a_room > 0)} flow of A hold {held} units of idle credit; IDLE_TOTAL "
                 f"{idle_total}, {expected_total} from the sources' counts, IDLE_BUDGET {budget}")
    problems = []
    if idle_total != expected_total:
        problems.append(f"IDLE_TOTAL {idle_total}, the sources hold {held} units on "
                        f"{len(holders) + (a_room > 0)} flows, so {expected_total} expected")

    # Stop B's output and fill its buffer from A through every port
    rtl_b.sink.pause = True
    samples = []
    watching = [True]
    watch = cocotb.start_soon(buffer_watch(env, rtl_b, samples, lambda: watching[0],
                                           LEVEL_POLL))
    stop_fill = [False]
    fill = cocotb.start_soon(fill_from_a(env, ports, stop_fill, fill_length, fill_gap))
    baseline = sum(ledger.granted.values()) - sum(ledger.arrived.values())
    in_flight = 0
    start = env.now
    env.log.info(f"cycle {start}: B's output stopped, A fills B through ports {list(ports)} "
                 f"with {fill_length}-byte packets")
    while not samples or samples[-1][1] > full_level:
        assert env.now - start < 8000, f"B's free buffers at {samples[-1][1]} after 8,000 cycles"
        outstanding = sum(ledger.granted.values()) - sum(ledger.arrived.values()) - baseline
        in_flight = max(in_flight, outstanding)
        await env.cycles(1)
    level_at = env.now
    level_free = samples[-1][1]

    # Spend every flow's idle credit at once
    spent = {}
    spenders = [cocotb.start_soon(spend_idle_credit(env, peer, voq, port, tclass, spent,
                                                    spend_length, last_length))
                for (peer, voq), (port, tclass, _) in holders.items()]
    stop_fill[0] = True
    await fill
    env.log.info(f"cycle {level_at}: {level_free} free buffers, at or below FULL_LEVEL "
                 f"{full_level}, {env.now - start} cycles into the fill; up to {in_flight} units "
                 f"granted and not yet arrived; {len(spenders)} flows start spending")
    for spender in spenders:
        await spender
    env.log.info(f"cycle {env.now}: idle credit spent, {sum(spent.values())} units on "
                 f"{len(spent)} flows")
    await env.cycles(SPEND_SETTLE)
    watching[0] = False
    await watch

    # Give the fullest point, then let B's output run again
    after = [sample for sample in samples if sample[0] >= level_at]
    fewest = min(after, key=lambda sample: sample[1])
    drops = samples[-1][2]
    env.log.info(f"fewest free buffers {fewest[1]} at cycle {fewest[0]}, "
                 f"{level_free - fewest[1]} taken after the level was reached; ADMIT_DROPS "
                 f"{drops}; {len(samples)} reads")
    rtl_b.sink.pause = False

    # Check the sizing rule with the reset values and the measured credit in flight
    shaped = sum(rates) / (CREDIT_PHASE / SHAPER_CREDIT_UNITS)
    need = (buffers_per_unit * (in_flight + 64 * len(ports))
            + IDLE_BUFFERS_PER_UNIT * budget)
    env.log.info(f"sizing rule: FULL_LEVEL - RESERVE = {full_level - reserve}, "
                 f"b x (S x T + 64 x P) + 2/5 x IDLE_BUDGET = {buffers_per_unit:g} x "
                 f"({in_flight} + 64 x {len(ports)}) + 2/5 x {budget} = {need:.0f}, "
                 f"S {shaped:.3f} units a cycle, T about {in_flight / shaped:.0f} cycles")
    if full_level - reserve < need:
        problems.append(f"FULL_LEVEL {full_level} less RESERVE {reserve} is "
                        f"{full_level - reserve} buffers, the sizing rule asks for {need:.0f}")
    for (peer, voq), (_, _, room) in holders.items():
        if spent.get((peer, voq), 0) < room:
            problems.append(f"peer {peer} VOQ {voq} spent {spent.get((peer, voq), 0)} of its "
                            f"{room} units of idle credit")
    if fewest[1] <= reserve or drops:
        problems.append(f"B's free buffers fell to {fewest[1]} (RESERVE {reserve}) and B counted "
                        f"{drops} ADMIT_DROPS")

    # Name the sources of any packet not delivered before the end-of-test checks
    drained = await env.wait_idle(20000, quiet=4000)
    lost = lost_by_source(env)
    env.log.info(f"drained {drained}; lost packets by source "
                 f"{ {source: len(packets) for source, packets in lost.items()} }")
    await conclude(env, problems)


# A source that ignores its credit toward A

ROGUE = PEER
HONEST = (B, FAR_PEER)
ROGUE_PORT = 0
ROGUE_CLASS = 7
ROGUE_LENGTH = 1500

# The peer offers 100 bytes a cycle, above the 62.5 that A's output drains at quarter tready,
# while the other two sources offer half the line rate between them on classes 0 to 3
ROGUE_GAP = 15
HONEST_LOAD = 0.5
HONEST_CLASSES = 4
HONEST_LENGTHS = (1000, 2000)
QUARTER_READY = (False, True, True, True)
BASE_CYCLES = 3000
FLOOD_CYCLES = 6000
AFTER_CYCLES = 3000
FLOOD_POLL = 32
HONEST_KEPT = 0.95


async def offer_steady(env, pacer, stop):
    while not stop[0]:
        pacer.step()
        await env.cycles(PacedOffer.STEP)


@cocotb.test()
async def source_ignores_credit_toward_a(dut):
    """Peer 2 ignores its credit and floods one VOQ toward A at 100 bytes a cycle for 6,000
    cycles, while B and peer 3 send A half the line rate within their credit. A's output is
    ready one cycle in four, so it drains less than the flood alone.

    A must refuse the flood's packets beyond the flow's grants and POLICE_START, count each of
    them in POLICE_DROPS and lose nothing of B and peer 3. Over the flood and the 3,000 cycles
    after it, the honest sources must carry at least 0.95 of the rate out of A that they reached
    before the flood. A's output drains 62.5 bytes a cycle, more than their offered 39.2 and the
    flood's granted share. The flood still shares A's links and port 0 with them, so part of
    their traffic is late during the flood and leaves after it.
    """
    env = FeatureEnv(dut, "source_ignores_credit_toward_a", forfeit=0, max_cycles=60000)
    rogue = env.peers[ROGUE]
    rogue.__class__ = RogueModel
    await env.bring_up()
    rtl_a = env.rtl_of(A)
    depth = await env.rtl_of(B).read(regs.IBUF_DEPTH_LIMIT)
    for peer in env.peers.values():
        peer.depth_limit = depth
    ebufs = await rtl_a.read(regs.EBUF_FREE_BUFFERS)
    reserve = await rtl_a.read(regs.EBUF_RESERVE)
    full_level = await rtl_a.read(regs.EBUF_FULL_LEVEL)
    voq = env.config.voq_base(A, ROGUE_PORT) + ROGUE_CLASS

    # Open every reorder context at A before the load
    for tclass in range(HONEST_CLASSES):
        for source in HONEST:
            env.offer(env.packet(source, A, 1000, port=tclass, tclass=tclass,
                                 seed=f"open-{source}-{tclass}"))
    env.offer(env.packet(ROGUE, A, ROGUE_LENGTH, port=ROGUE_PORT, tclass=ROGUE_CLASS,
                         seed="open-rogue"))
    assert await env.wait_idle(8000), "first packets not delivered"

    # Run the honest load against A's output at quarter tready
    rtl_a.sink.set_pause_generator(itertools.cycle(QUARTER_READY))
    meter = OutputBySource(env, rtl_a)
    pacer = PacedOffer(env, HONEST, A, "honest-plover", HONEST_LENGTHS, HONEST_CLASSES,
                       "honest")
    pacer.rate = HONEST_LOAD * LINE_BYTES_PER_CYCLE / len(HONEST)
    stop = [False]
    load = cocotb.start_soon(offer_steady(env, pacer, stop))
    samples = []
    watching = [True]
    watch = cocotb.start_soon(buffer_watch(env, rtl_a, samples, lambda: watching[0],
                                           FLOOD_POLL))
    base_start = env.now
    env.log.info(f"cycle {base_start}: B and peer 3 offer A {HONEST_LOAD} of the line rate, "
                 f"A ready one cycle in four; A has {ebufs} buffers, RESERVE {reserve}, "
                 f"FULL_LEVEL {full_level}")
    await env.cycles(BASE_CYCLES)

    # Flood one VOQ of the peer past its credit
    flood_start = env.now
    queue = rogue.voqs[voq]
    rogue.rogue_voqs = (voq,)
    excess = 0
    flood_packets = 0
    while env.now < flood_start + FLOOD_CYCLES:
        env.offer(env.packet(ROGUE, A, ROGUE_LENGTH, port=ROGUE_PORT, tclass=ROGUE_CLASS,
                             seed=f"flood-{flood_packets}"))
        flood_packets += 1
        for _ in range(ROGUE_GAP):
            excess = max(excess, count_diff(queue.dequeued, queue.credit))
            await env.cycles(1)
        if flood_packets % 100 == 0:
            env.log.info(f"cycle {env.now}: {flood_packets} flood packets offered, up to "
                         f"{excess} units beyond the credit, A's free buffers "
                         f"{samples[-1][1]}, ADMIT_DROPS {samples[-1][2]}")
    while queue.packets:
        excess = max(excess, count_diff(queue.dequeued, queue.credit))
        await env.cycles(1)
    rogue.rogue_voqs = ()
    flood_end = env.now

    # Let the honest load run on, then drain A
    await env.cycles(AFTER_CYCLES)
    stop[0] = True
    await load
    after_end = env.now
    watching[0] = False
    await watch
    rtl_a.sink.set_pause_generator(None)
    rtl_a.sink.pause = False

    # Give the occupancy, the drops and the honest sources' delivery in each phase
    flood_samples = [sample for sample in samples if flood_start <= sample[0]]
    fewest = min(flood_samples, key=lambda sample: sample[1])
    at_reserve = sum(1 for sample in flood_samples if sample[1] <= reserve)
    phases = {"before": (base_start, flood_start), "flood": (flood_start, flood_end),
              "after": (flood_end, after_end)}
    rates = {name: meter.bytes_between(HONEST, start, end) / (end - start)
             for name, (start, end) in phases.items()}
    env.log.info(f"peer {ROGUE} sent up to {excess} units beyond its credit in "
                 f"{flood_packets} packets; A's free buffers down to {fewest[1]} at cycle "
                 f"{fewest[0]} ({ebufs - fewest[1]} taken), at or below RESERVE in {at_reserve} "
                 f"of {len(flood_samples)} reads; honest bytes a cycle out of A: "
                 + ", ".join(f"{name} {rate:.1f}" for name, rate in rates.items()))

    # Wait for everything owed, then compare the losses with POLICE_DROPS
    drained = await env.wait_idle(30000, quiet=4000)
    police = await rtl_a.read(regs.EBUF_POLICE_DROPS)
    drops = await rtl_a.read(regs.EBUF_ADMIT_DROPS)
    lost = lost_by_source(env)
    env.log.info(f"drained {drained}; lost packets by source "
                 f"{ {source: len(packets) for source, packets in lost.items()} }, "
                 f"POLICE_DROPS at A {police}, ADMIT_DROPS at A {drops}")
    problems = []
    for source in HONEST:
        if lost.get(source):
            first = lost[source][0]
            problems.append(f"{len(lost[source])} packets of source {source}, which keeps to its "
                            f"credit, were not delivered, first packet {first.ident} offered at "
                            f"cycle {first.time}")
    flood_lost = len(lost.get(ROGUE, []))
    if flood_lost == 0:
        problems.append("A delivered every packet of the flood")
    if police != flood_lost:
        problems.append(f"{flood_lost} packets of the flood not delivered against {police} "
                        f"POLICE_DROPS at A")
    if drops:
        problems.append(f"A counted {drops} ADMIT_DROPS")
    kept = (meter.bytes_between(HONEST, flood_start, after_end)
            / (after_end - flood_start))
    env.log.info(f"honest bytes a cycle out of A over the flood and the {AFTER_CYCLES} cycles "
                 f"after it: {kept:.1f}")
    if kept < HONEST_KEPT * rates["before"]:
        problems.append(f"the honest sources carried {kept:.1f} bytes a cycle out of A over the "
                        f"flood and the {AFTER_CYCLES} cycles after it, below {HONEST_KEPT} of "
                        f"the {rates['before']:.1f} before it")
    if excess < ebufs * 4:
        problems.append(f"the peer sent only {excess} units beyond its credit, less than A's "
                        f"whole buffer")
    await conclude(env, problems, allow_loss=True)


# Resets of one peer inside one purge walk of A's reorder engine

RESETTING = PEER
STEADY = (B, FAR_PEER)
RESET_CLASS = 1
RESET_LENGTH = 1000
RESETS = 8

# Sequence numbers the resetting peer's stream skips before the first reset, as if a run of its
# cells were lost. A then holds the next cell 4,000 past its expected number, and the purge walk
# at the reset looks up four numbers a step, so it runs at least 1,000 steps of 3 cycles.
SEQ_SKIP = 4000
WALK_STEPS = SEQ_SKIP // 4
WALK_CYCLES = 3 * WALK_STEPS

# The peer's own quiet time, longer than the longest fabric path of 68 cycles. A reset peer
# sends nothing until a row names A, so the fabric sends its rows every 150 cycles instead of
# 425 to let the eight resets fit in one walk.
PEER_QUIET = 150
REACH_PERIOD = 150
RESET_SPACING = 40
# B and peer 3 offer 0.85 of the line rate and the resetting peer 0.1, spread over the ports
STEADY_LOAD = 0.85
STEADY_LENGTHS = (1000, 2000)
STEADY_CLASSES = 8
RESET_PEER_GAP = 128
WARM_CYCLES = 8000
WINDOW = 4500

# The steady streams are paced by A's shaped ports, so their bytes in a window differ from one
# window to the next by the credit in flight over a round trip of about 300 cycles, under 7
# percent of a 4,500-cycle window. A stall of the reorder intake for 2,200 cycles would take half.
RATE_TOLERANCE = 0.1


async def offer_resetting_peer(env, stop):
    """Offer packets from the resetting peer toward A on one class until stop is set."""
    index = 0
    while not stop[0]:
        env.offer(env.packet(RESETTING, A, RESET_LENGTH, port=index % env.config.ports_used,
                             tclass=RESET_CLASS, seed=f"reset-wren-{index}"))
        index += 1
        await env.cycles(RESET_PEER_GAP)


@cocotb.test()
async def peer_resets_in_one_walk(dut):
    """Peer 2 resets eight times within one purge walk of A's reorder engine while B and peer 3
    load A at 0.85 of the line rate on every class and the peer adds 0.1.

    The peer's stream on class 1 skips 4,000 sequence numbers just before the first reset, so
    A's context for it holds a cell 4,000 ahead and the walk at the reset takes at least 3,000
    cycles. Each further reset follows once A has received a cell of the peer's new session. The
    bytes a cycle that A delivers from B and peer 3 over the 4,500 cycles from the first reset
    must stay within RATE_TOLERANCE of the 4,500 cycles before it, GAP_TIMEOUTS of A must not
    grow, PEER_RESETS must count each reset, and only the peer's own streams may lose packets.
    """
    env = FeatureEnv(dut, "peer_resets_in_one_walk", max_cycles=70000,
                     fabric_args={"reach_period": REACH_PERIOD})
    peer = env.peers[RESETTING]
    peer.config = dataclasses.replace(env.config, timers=dict(env.config.timers))
    peer.config.timers["quiet"] = PEER_QUIET
    await env.bring_up()
    rtl_a = env.rtl_of(A)
    depth = await rtl_a.read(regs.IBUF_DEPTH_LIMIT)
    for model in env.peers.values():
        model.depth_limit = depth

    # Watch what reaches A from the resetting peer
    skip_base = [-1]
    skipped = []
    epochs = []
    data = []

    def arrival(adapter, link, cell, now):
        if adapter != A or cell.source != RESETTING:
            return
        epochs.append((now, cell.epoch))
        if cell.is_data and cell.tclass == RESET_CLASS:
            data.append((now, cell.epoch))
        if cell.is_data and cell.tclass == RESET_CLASS and not skipped \
                and (cell.seq - skip_base[0]) & SEQ_MASK < SEQ_SKIP // 2 and skip_base[0] >= 0:
            skipped.append(now)

    env.fabric.rtl_delivery_listeners.append(arrival)

    # Load A on every class and let every context start
    meter = OutputBySource(env, rtl_a)
    pacer = PacedOffer(env, STEADY, A, "steady-linnet", STEADY_LENGTHS, STEADY_CLASSES, "steady")
    pacer.rate = STEADY_LOAD * LINE_BYTES_PER_CYCLE / len(STEADY)
    stop = [False]
    load = cocotb.start_soon(offer_steady(env, pacer, stop))
    own = cocotb.start_soon(offer_resetting_peer(env, stop))
    env.log.info(f"cycle {env.now}: B and peer 3 offer A {STEADY_LOAD} of the line rate, peer "
                 f"{RESETTING} a packet every {RESET_PEER_GAP} cycles on class {RESET_CLASS}")
    await env.cycles(WARM_CYCLES + WINDOW)
    gaps_before = await rtl_a.read(regs.REORDER_GAP_TIMEOUTS)
    resets_before = await rtl_a.read(regs.REACH_PEER_RESETS)

    # Skip sequence numbers, then reset once the far cell has reached A
    key = (A, RESET_CLASS)
    skip_base[0] = (peer.seq[key] + SEQ_SKIP) & SEQ_MASK
    peer.seq[key] += SEQ_SKIP
    skip_at = env.now
    while not skipped:
        assert env.now - skip_at < 2000, "no cell past the skipped numbers reached A"
        await env.cycles(1)
    resets = []
    walk = None
    for index in range(RESETS):
        peer.reset(env.now)
        resets.append(env.now)

        # Queue a packet at once, so its status leaves as soon as the quiet time ends
        env.offer(env.packet(RESETTING, A, RESET_LENGTH, tclass=RESET_CLASS,
                             seed=f"reset-kick-{index}"))

        # The first data cell of the new session starts the walk, later resets need any cell
        epoch = peer.epoch
        watched = data if index == 0 else epochs
        seen = len(watched)
        while not any(cell_epoch == epoch for _, cell_epoch in watched[seen:]):
            assert env.now - resets[-1] < 3000, f"A saw no cell of the peer after reset {index}"
            await env.cycles(1)
        if index == 0:
            walk = env.now
        if index < RESETS - 1:
            await env.cycles(RESET_SPACING)
    env.log.info(f"far cell at A at cycle {skipped[0]}; resets at cycles {resets}; the walk "
                 f"starts with the first data cell after the first reset at cycle {walk}, "
                 f"{resets[-1] - walk} cycles before the last reset, and takes at least "
                 f"{WALK_CYCLES} cycles")

    # Run past the window, stop the load and drain
    first = resets[0]
    while env.now < first + WINDOW:
        await env.cycles(100)
    stop[0] = True
    await load
    await own
    before = meter.bytes_between(STEADY, first - WINDOW, first) / WINDOW
    during = meter.bytes_between(STEADY, first, first + WINDOW) / WINDOW
    beats = [cycle for cycle, source, _ in meter.beats
             if source in STEADY and first - WINDOW <= cycle < first + WINDOW]
    pause = max(zip((later - earlier for earlier, later in zip(beats, beats[1:])), beats))
    drained = await env.wait_idle(30000, quiet=4000)
    gaps_after = await rtl_a.read(regs.REORDER_GAP_TIMEOUTS)
    resets_after = await rtl_a.read(regs.REACH_PEER_RESETS)
    lost = lost_by_source(env)
    env.log.info(f"B and peer 3 to A: {before:.1f} bytes a cycle before the first reset, "
                 f"{during:.1f} after it, longest pause in their output {pause[0]} cycles from "
                 f"cycle {pause[1]}; GAP_TIMEOUTS at A {gaps_before} then {gaps_after}; "
                 f"PEER_RESETS {resets_before} then {resets_after}; drained {drained}; lost by "
                 f"source { {source: len(packets) for source, packets in lost.items()} }")
    problems = []
    if during < (1 - RATE_TOLERANCE) * before:
        problems.append(f"B and peer 3 delivered {during:.1f} bytes a cycle at A during the "
                        f"resets against {before:.1f} before, {during / before:.2f} of it")
    if gaps_after != gaps_before:
        problems.append(f"GAP_TIMEOUTS at A grew from {gaps_before} to {gaps_after}")
    if resets_after - resets_before != RESETS:
        problems.append(f"PEER_RESETS at A counted {resets_after - resets_before} of {RESETS} "
                        f"resets")
    for source in STEADY:
        if lost.get(source):
            problems.append(f"{len(lost[source])} packets from source {source} lost, first "
                            f"offered at cycle {lost[source][0].time}")
    await conclude(env, problems, allow_loss=True)


# Control cells toward A faster than its control queues drain

FLOODER = PEER
DATA_SOURCES = (B, FAR_PEER)
DATA_LOAD = 0.3
DATA_LENGTHS = (1000, 2000)
DATA_CLASSES = 8

# Bursts of one control type from every link of the flooding peer, with pauses that let the
# data held behind them in the fabric drain
FLOOD_BURST = 500
FLOOD_PAUSE = 700
FLOOD_KINDS = ("status", "credit") * 3
FLOOD_BACKLOG = 16
CREDIT_ENTRIES = 8

# Each control queue hands its reader at most one cell a cycle, so in a burst the status queue
# takes at most the burst's cycles and its 32 cells. The allowance covers the lane and register
# delay and one cell held at each link's control output.
STATUS_QUEUE_DEPTH = 32
QUEUE_DELAY = 16
FLOOD_SETTLE = 600


class FloodModel(AdapterModel):
    """Reference peer that keeps its control queue toward A full of one kind of control cell.

    Status cells are the peer's own statuses of its groups toward A, which show nothing queued.
    Credit cells carry eight entries for A's VOQs toward the peer, each granting 0 in A's
    session, so A checks and ignores every entry."""

    flood_kind = None
    flood_session = 0
    flood_target = A

    def flood_cell(self, now):
        if self.flood_kind == "status":
            groups = [group for group, (dest, _) in sorted(self.groups.items())
                      if dest == self.flood_target]
            self.send_status(groups[self.counters["flood_cells"] % len(groups)], now)
        else:
            base = self.config.voq_base(self.adapter_id, 0)
            entries = [(base + index, 0) for index in range(CREDIT_ENTRIES)]
            payload = credit_payload(self.flood_session, entries)
            self.ctrl_fifo.append(control_cell(CELL_CREDIT, self.adapter_id, self.flood_target,
                                               payload, self.epoch))
        self.counters["flood_cells"] += 1

    def tick(self, now, xoff=None):
        if self.flood_kind is not None and self.running(now):
            while len(self.ctrl_fifo) < FLOOD_BACKLOG:
                self.flood_cell(now)
        super().tick(now, xoff)


class ControlTally:
    """Counts the control cells that reach an RTL adapter by type, and the credit entries."""

    def __init__(self, env, adapter):
        self.adapter = adapter
        self.cells = collections.Counter()
        self.credit_entries = 0
        self.odd_credit_cells = 0
        env.fabric.rtl_delivery_listeners.append(self.on_delivery)

    def on_delivery(self, adapter, link, cell, now):
        if adapter != self.adapter or cell.is_data:
            return
        self.cells[cell.cell_type] += 1
        if cell.cell_type == CELL_CREDIT:
            entries = len(parse_credit(cell.payload)["entries"])
            self.credit_entries += entries
            self.odd_credit_cells += entries != CREDIT_ENTRIES


# Control queue registers of the link window, read as 0 by a design without the queues
QUEUE_REGISTERS = {
    "status_drops": regs.address(regs.WIN_LINK, 0x010),
    "credit_drops": regs.address(regs.WIN_LINK, 0x011),
    "reach_drops": regs.address(regs.WIN_LINK, 0x012),
    "status_peak": regs.address(regs.WIN_LINK, 0x014),
    "credit_peak": regs.address(regs.WIN_LINK, 0x015),
    "reach_peak": regs.address(regs.WIN_LINK, 0x016),
}


async def read_queue_counts(rtl):
    counts = {name: await rtl.read(addr) for name, addr in QUEUE_REGISTERS.items()}
    counts["credits_checked"] = (await rtl.read(regs.ISCHED_CREDITS_ACCEPTED)
                                 + await rtl.read(regs.ISCHED_CREDITS_IGNORED))
    return counts


@cocotb.test()
async def control_flood_beside_data(dut):
    """Peer 2 sends A bursts of status cells and bursts of credit cells on all its links, each
    burst faster than the queue of its type at A drains, while B and peer 3 send A 0.3 of the
    line rate.

    Every data packet must be delivered whole and in order, and A must deliver the data sources'
    bytes a cycle over the bursts within RATE_TOLERANCE of the same span before them. The credit
    queue drops must equal the credit cells that reached A less those that A's isched checked,
    eight entries each, and the status queue drops must lie between the status cells that reached
    A in each burst beyond one a cycle and the queue's depth, and all the status cells that
    reached A.
    """
    env = FeatureEnv(dut, "control_flood_beside_data", max_cycles=60000)
    flooder = env.peers[FLOODER]
    flooder.__class__ = FloodModel
    await env.bring_up()
    rtl_a = env.rtl_of(A)
    depth = await env.rtl_of(B).read(regs.IBUF_DEPTH_LIMIT)
    for model in env.peers.values():
        model.depth_limit = depth
    flooder.flood_session = await rtl_a.read(regs.CSR_SESSION)
    tally = ControlTally(env, A)

    # Run the data load alone first
    meter = OutputBySource(env, rtl_a)
    pacer = PacedOffer(env, DATA_SOURCES, A, "flood-data-gannet", DATA_LENGTHS, DATA_CLASSES,
                       "flood-data")
    pacer.rate = DATA_LOAD * LINE_BYTES_PER_CYCLE / len(DATA_SOURCES)
    stop = [False]
    load = cocotb.start_soon(offer_steady(env, pacer, stop))
    span = len(FLOOD_KINDS) * (FLOOD_BURST + FLOOD_PAUSE)
    env.log.info(f"cycle {env.now}: B and peer 3 offer A {DATA_LOAD} of the line rate")
    await env.cycles(WARM_CYCLES)
    gaps_before = await rtl_a.read(regs.REORDER_GAP_TIMEOUTS)
    before = await read_queue_counts(rtl_a)
    cells_before = dict(tally.cells)
    await env.cycles(span)

    # Flood A in bursts of one type at a time
    flood_start = env.now
    bursts = []
    for kind in FLOOD_KINDS:
        cells = dict(tally.cells)
        start = env.now
        flooder.flood_kind = kind
        await env.cycles(FLOOD_BURST)
        flooder.flood_kind = None
        await env.cycles(QUEUE_DELAY)
        arrived = {cell_type: tally.cells[cell_type] - cells.get(cell_type, 0)
                   for cell_type in (CELL_STATUS, CELL_CREDIT, CELL_REACH)}
        bursts.append((kind, start, arrived))
        counts = await read_queue_counts(rtl_a)
        env.log.info(f"cycle {env.now}: {kind} burst from cycle {start}, A received "
                     f"{arrived[CELL_STATUS]} status, {arrived[CELL_CREDIT]} credit and "
                     f"{arrived[CELL_REACH]} reachability cells; queue drops "
                     f"{counts['status_drops'] - before['status_drops']} status, "
                     f"{counts['credit_drops'] - before['credit_drops']} credit, "
                     f"{counts['reach_drops'] - before['reach_drops']} reachability")
        await env.cycles(FLOOD_PAUSE - QUEUE_DELAY)
    flood_end = env.now
    await env.cycles(FLOOD_SETTLE)
    after = await read_queue_counts(rtl_a)
    cells = {cell_type: count - cells_before.get(cell_type, 0)
             for cell_type, count in tally.cells.items()}
    stop[0] = True
    await load

    # Compare the data rate and the queue drops with what reached A
    before_rate = meter.bytes_between(DATA_SOURCES, flood_start - span, flood_start) / span
    flood_rate = meter.bytes_between(DATA_SOURCES, flood_start, flood_end) / span
    dropped = {name: after[name] - before[name] for name in after}
    credit_cells = cells.get(CELL_CREDIT, 0)
    taken = dropped["credits_checked"] / CREDIT_ENTRIES
    status_cells = cells.get(CELL_STATUS, 0)
    status_floor = sum(max(arrived[CELL_STATUS] - FLOOD_BURST - 2 * QUEUE_DELAY
                           - STATUS_QUEUE_DEPTH - LINKS, 0)
                       for kind, _, arrived in bursts if kind == "status")
    env.log.info(f"data from B and peer 3: {before_rate:.1f} bytes a cycle before the flood, "
                 f"{flood_rate:.1f} during it; credit cells {credit_cells} reached A, "
                 f"{taken:.2f} checked, CREDIT_QUEUE_DROPS {dropped['credit_drops']}; status "
                 f"cells {status_cells} reached A in the run, at least {status_floor} beyond the "
                 f"queue in the bursts, STATUS_QUEUE_DROPS {dropped['status_drops']}; "
                 f"REACH_QUEUE_DROPS {dropped['reach_drops']}; peaks "
                 f"{after['status_peak']}, {after['credit_peak']}, {after['reach_peak']}")
    problems = []
    if flood_rate < (1 - RATE_TOLERANCE) * before_rate:
        problems.append(f"B and peer 3 delivered {flood_rate:.1f} bytes a cycle at A during the "
                        f"flood against {before_rate:.1f} before")
    if tally.odd_credit_cells:
        problems.append(f"{tally.odd_credit_cells} credit cells reached A without "
                        f"{CREDIT_ENTRIES} entries")
    if dropped["credit_drops"] != credit_cells - taken:
        problems.append(f"CREDIT_QUEUE_DROPS {dropped['credit_drops']}, {credit_cells} credit "
                        f"cells reached A and {taken:.2f} were checked")
    if not status_floor:
        problems.append("no status burst reached A faster than one cell a cycle")
    if not status_floor <= dropped["status_drops"] <= status_cells:
        problems.append(f"STATUS_QUEUE_DROPS {dropped['status_drops']}, expected from "
                        f"{status_floor} to {status_cells}")
    gaps_after = await rtl_a.read(regs.REORDER_GAP_TIMEOUTS)
    if gaps_after != gaps_before:
        problems.append(f"GAP_TIMEOUTS at A grew from {gaps_before} to {gaps_after}")
    await conclude(env, problems)

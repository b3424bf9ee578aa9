"""Unit tests of the ingress credit scheduler."""

import cocotb

from isched_env import (ABANDONED_CELLS, ADAPTERS, CELLS_SENT, CLASS_WEIGHT, CREDIT_TABLE,
                        DEQUEUED_TABLE, FLUSHES, MC_WEIGHT, IschedEnv, LinkModel,
                        check_counters, check_multicast_delivered, check_packets_apart,
                        groups_by_link, mc_bucket)
from isched_model import DEQ_FLUSH, DEQ_FREE, DEQ_SEND, MAX_PKT_UNITS


def sends_of(env, voq):
    return [c for c, op, mcast, v, _ in env.deq_log if op == DEQ_SEND and not mcast and v == voq]


@cocotb.test()
async def credit_intake(dut):
    """Newer counts are taken, old counts, wrong sessions and unknown VOQs are ignored."""
    env = IschedEnv(dut, "credit-intake")
    await env.start()
    env.log.info("sending credit cells with good, old and foreign entries")
    env.send_credit([(5, 100), (6, 50), (200, 7)])
    env.send_credit([(7, 10)], session=0x5B)
    env.send_credit([(5, 90), (5, 100), (5, (100 + (1 << 23) + 5) % (1 << 24)), (6, 60)])
    env.send_credit([(9, 0x600000), (9, 0xC00000)])
    env.send_credit([(9, 0x000010), (9, 0xFFFFF8)])
    await env.wait_until(env.idle, 200, "credit cells taken")
    await env.wait_cycles(20)
    env.check()
    assert env.model.accepted == 6 and env.model.ignored == 6
    for voq, expected in ((5, 100), (6, 60), (7, 0), (9, 0x10)):
        value = await env.read(CREDIT_TABLE + voq)
        env.log.info(f"CREDIT[{voq}] = {value:#x}")
        assert value == expected, f"CREDIT[{voq}] reads {value:#x}, expected {expected:#x}"
    await check_counters(env)


@cocotb.test()
async def credit_intake_rate(dut):
    """Credit cells are taken back to back, one entry a cycle with no gap between cells."""
    env = IschedEnv(dut, "credit-intake-rate")
    await env.start()
    for entries_per_cell, cells in ((1, 120), (3, 40), (8, 15)):
        for index in range(cells):
            entries = [((index * entries_per_cell + k) % 64, 16 * (index + 1) + k)
                       for k in range(entries_per_cell)]
            env.send_credit(entries)
        # Time from the first cell taken to the last, which spans the entries of all but the last
        await env.wait_until(lambda: len(env.credit_cells) < cells, 100, "first credit cell taken")
        first = env.cycle
        await env.wait_until(lambda: not env.credit_cells, 4000, "credit cells taken")
        span = env.cycle - first
        rate = (cells - 1) * entries_per_cell / span
        env.log.info(f"{cells} cells of {entries_per_cell} entries taken in {span} cycles, "
                     f"{rate:.3f} entries a cycle")
        assert rate >= 0.99, f"{entries_per_cell}-entry cells taken at {rate:.3f} entries a cycle"
        await env.wait_cycles(20)
        env.check()
    await check_counters(env)


@cocotb.test()
async def start_rule_complete(dut):
    """A complete head packet waits until C - Q covers it."""
    env = IschedEnv(dut, "start-complete")
    await env.start()
    voq = 10
    env.add_packet(voq, 4)
    big = env.add_packet(voq, 40)
    await env.wait_until(env.idle, 200, "arrivals")
    env.log.info("first packet gets exactly its credit")
    env.grant(voq, 4)
    await env.wait_until(lambda: len(sends_of(env, voq)) == 1, 200, "first packet sent")
    env.grant(voq, 39)
    await env.wait_cycles(150)
    assert len(sends_of(env, voq)) == 1, "second packet started with C - Q one unit short"
    env.log.info("one more unit lets the 40-unit packet start")
    env.grant(voq, 1)
    await env.wait_until(lambda: big.sent == big.cells, 300, "second packet sent")
    env.check()
    assert env.model.starts["complete"] >= 1
    await check_counters(env)


@cocotb.test()
async def start_rule_arriving(dut):
    """A packet still arriving starts on a maximum packet of credit, not on less."""
    env = IschedEnv(dut, "start-arriving")
    await env.start()
    voq = 20
    env.add_packet(voq, 4)
    await env.wait_until(env.idle, 50, "blocking packet")
    env.grant(voq, 4 + MAX_PKT_UNITS)
    await env.wait_until(lambda: len(sends_of(env, voq)) == 1, 200, "blocking packet sent")
    env.arrival_probability = 0.2
    slow = env.add_packet(voq, 100)
    await env.wait_until(lambda: len(sends_of(env, voq)) == 2, 300, "arriving packet started")
    env.log.info(f"arriving packet started after {slow.arrived} of {slow.cells} cells")
    assert slow.arrived < slow.cells, "packet with a full maximum of credit waited for its end"
    await env.wait_until(lambda: slow.sent == slow.cells, 1000, "arriving packet sent")

    env.log.info("C - Q of 143 must wait for the end of an arriving packet")
    env.grant(voq, 4 + 143 - (env.model.voq[voq].C - env.model.voq[voq].Q))
    env.add_packet(voq, 4)
    short = env.add_packet(voq, 100)
    await env.wait_until(lambda: short.sent > 0, 2000, "second arriving packet started")
    assert short.arrived == short.cells, "packet started while arriving with C - Q below 144"
    await env.drain()
    env.check()
    assert env.model.starts["arriving"] >= 1
    await check_counters(env)


@cocotb.test()
async def idle_start_and_overdraft(dut):
    """A packet into an empty VOQ starts on any credit and overdraws by less than 144."""
    env = IschedEnv(dut, "idle-start")
    await env.start()
    voq = 30
    env.grant(voq, 1)
    await env.wait_cycles(20)
    first = env.add_packet(voq, MAX_PKT_UNITS)
    await env.wait_until(lambda: first.sent > 0, 100, "idle start")
    assert first.arrived < first.cells, "idle start waited for the whole packet"
    await env.wait_until(lambda: first.sent == first.cells, 300, "jumbo sent")
    state = env.model.voq[voq]
    env.log.info(f"after the jumbo Q - C = {state.Q - state.C}")
    assert 0 < state.Q - state.C < MAX_PKT_UNITS
    second = env.add_packet(voq, 8)
    await env.wait_cycles(200)
    assert second.sent == 0, "packet started with C - Q below zero"
    env.grant(voq, state.Q - state.C + 8)
    await env.wait_until(lambda: second.sent == second.cells, 200, "second packet sent")
    env.check()
    assert env.model.starts["idle"] >= 1
    assert await env.read(DEQUEUED_TABLE + voq) == state.Q


@cocotb.test()
async def back_to_back_cells(dut):
    """Two queued jumbo packets of one VOQ leave at one cell a cycle."""
    env = IschedEnv(dut, "back-to-back")
    await env.start()
    voq = 41
    packets = [env.add_packet(voq, MAX_PKT_UNITS) for _ in range(2)]
    await env.wait_until(env.idle, 200, "arrivals")
    env.grant(voq, 2 * MAX_PKT_UNITS)
    await env.wait_until(lambda: packets[1].sent == packets[1].cells, 400, "both packets sent")
    cycles = sends_of(env, voq)
    for k in range(2):
        run = cycles[36 * k:36 * (k + 1)]
        env.log.info(f"packet {k}: cells in cycles {run[0]} to {run[-1]}")
        assert run[-1] - run[0] == 35, f"packet {k} was not sent at one cell a cycle"
    env.check()


@cocotb.test()
async def stream_lock(dut):
    """A stream stays with its packet while it waits for cells, and other streams run."""
    env = IschedEnv(dut, "stream-lock")
    env.set_group_dest(3, 2)
    await env.start()
    slow_voq, same_stream, other = 2 * 8 + 1, 3 * 8 + 1, 4 * 8 + 3
    locked = [env.add_packet(same_stream, 60) for _ in range(2)]
    for _ in range(3):
        env.add_packet(other, MAX_PKT_UNITS)
    await env.wait_until(env.idle, 300, "preloaded packets")
    env.arrival_probability = 0.25
    env.grant(slow_voq, 500)
    slow = env.add_packet(slow_voq, MAX_PKT_UNITS)
    await env.wait_until(lambda: slow.sent > 0, 100, "slow packet started")
    env.grant(same_stream, 500)
    env.grant(other, 500)
    await env.wait_until(lambda: slow.sent == slow.cells, 1000, "slow packet sent")
    first, last = sends_of(env, slow_voq)[0], sends_of(env, slow_voq)[-1]
    blocked = [c for c in sends_of(env, same_stream) if first <= c <= last]
    running = [c for c in sends_of(env, other) if first <= c <= last]
    env.log.info(f"slow packet cycles {first}-{last}: same stream {len(blocked)}, other {len(running)}")
    assert not blocked, "another VOQ of the stream was served inside a packet"
    assert len(running) >= 36, "other streams did not run while the stream waited"
    await env.wait_until(lambda: locked[1].sent == locked[1].cells, 1000, "locked packets sent")
    env.check()


@cocotb.test()
async def class_weights(dut):
    """Classes share the cell rate by CLASS_WEIGHT, two streams per class."""
    env = IschedEnv(dut, "class-weights")
    await env.start()
    await env.write(CLASS_WEIGHT, 0x11111113)
    assert await env.read(CLASS_WEIGHT) == 0x11111113
    heavy, light = [5 * 8 + 0, 7 * 8 + 0], [6 * 8 + 1, 8 * 8 + 1]
    for _ in range(4):
        for voq in heavy + light:
            env.add_packet(voq, MAX_PKT_UNITS)
    await env.wait_until(env.idle, 800, "arrivals")
    for voq in heavy + light:
        env.grant(voq, 4 * MAX_PKT_UNITS)
    await env.wait_cycles(100)
    start = env.cycle
    await env.wait_cycles(200)
    heavy_cells = sum(len([c for c in sends_of(env, v) if c > start]) for v in heavy)
    light_cells = sum(len([c for c in sends_of(env, v) if c > start]) for v in light)
    env.log.info(f"class 0 weight 3: {heavy_cells} cells, class 1 weight 1: {light_cells} cells")
    assert heavy_cells + light_cells >= 190, "cell rate below one a cycle"
    assert 2.5 <= heavy_cells / max(light_cells, 1) <= 3.5
    await env.drain()
    env.check()


@cocotb.test()
async def random_traffic(dut):
    """Random packets, credits, dest_ok and dequeue backpressure against the model."""
    env = IschedEnv(dut, "random-traffic")
    await env.start()
    rng = env.rng
    env.ready_probability = 0.8
    voqs = [rng.randrange(128) for _ in range(24)]
    for round_index in range(12):
        env.log.info(f"round {round_index}: {env.model.sent} cells sent so far")
        for _ in range(12):
            env.add_packet(rng.choice(voqs), rng.randint(1, MAX_PKT_UNITS))
        for _ in range(30):
            env.dest_ok = rng.getrandbits(16) | rng.getrandbits(16) | (((1 << 240) - 1) << 16)
            if rng.random() < 0.3:
                v = rng.choice(voqs)
                env.grant(v, rng.randint(0, 200))
            await env.wait_cycles(10)
    env.dest_ok = (1 << 256) - 1
    for v in set(voqs):
        state = env.model.voq[v]
        env.grant(v, max(0, state.E - state.C) + 200)
    await env.drain(20000)
    env.check()
    await check_counters(env)
    env.log.info(f"sent {env.model.sent} cells, starts {env.model.starts}")


@cocotb.test()
async def abandon_and_flush(dut):
    """An unreachable destination abandons its packet, then ages out and is flushed."""
    env = IschedEnv(dut, "abandon-flush")
    await env.start(age_out=320)
    dest = 3
    voq, waiting = dest * 8 + 0, dest * 8 + 1
    env.grant(waiting, 0)
    env.add_packet(waiting, 40)
    await env.wait_until(env.idle, 100, "waiting packet")
    env.arrival_probability = 0.25
    env.grant(voq, 400)
    jumbo = env.add_packet(voq, MAX_PKT_UNITS)
    await env.wait_until(lambda: jumbo.sent >= 8, 300, "jumbo in progress")
    env.log.info("destination becomes unreachable")
    env.reachable &= ~(1 << dest)
    env.dest_ok &= ~(1 << dest)
    cut = env.cycle
    await env.wait_until(lambda: jumbo.sent == jumbo.cells, 400, "rest of the jumbo freed")
    late_sends = [c for c, mcast, d, _ in env.pick_log if not mcast and d == dest and c > cut + 2]
    frees = [e for e in env.deq_log if e[1] == DEQ_FREE and e[3] == voq]
    env.log.info(f"{len(frees)} cells freed after the cut")
    assert not late_sends, "cells sent to an unreachable destination"
    assert len(frees) == jumbo.cells - len(sends_of(env, voq))
    assert await env.read(ABANDONED_CELLS) == len(frees)

    env.log.info("waiting for the age-out flush")
    await env.wait_until(lambda: sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH) >= 8, 600,
                         "flush of the destination's VOQs")
    flushed = sorted(e[3] for e in env.deq_log if e[1] == DEQ_FLUSH)
    assert flushed == list(range(dest * 8, dest * 8 + 8)), f"flushed VOQs {flushed}"
    flush_cycle = min(e[0] for e in env.deq_log if e[1] == DEQ_FLUSH)
    env.log.info(f"flush {flush_cycle - cut} cycles after the destination was lost")
    assert 320 <= flush_cycle - cut <= 340 + 40
    await env.wait_cycles(20)
    assert await env.read(DEQUEUED_TABLE + waiting) == env.model.voq[waiting].E
    assert not sends_of(env, waiting), "packet started toward an unreachable destination"

    env.log.info("a packet arriving while aged out is flushed again")
    env.arrival_probability = 1.0
    env.add_packet(dest * 8 + 2, 12)
    await env.wait_until(lambda: sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH) >= 9, 200,
                         "second flush")
    assert await env.read(FLUSHES) == 9

    env.log.info("destination reachable again")
    env.reachable |= 1 << dest
    env.dest_ok |= 1 << dest
    await env.wait_cycles(10)
    env.grant(dest * 8 + 3, 100)
    after = env.add_packet(dest * 8 + 3, 20)
    await env.wait_until(lambda: after.sent == after.cells, 200, "packet after recovery")
    await env.wait_cycles(20)
    env.check()


@cocotb.test()
async def multicast_pinned_link(dut):
    """Multicast packets take their pinned link only when it has a free slot."""
    env = IschedEnv(dut, "multicast")
    await env.start()
    await env.write(MC_WEIGHT, 2)
    flows = [(0x123, 2), (0x007, 5), (0x1F40, 7)]
    for group, tclass in flows:
        for _ in range(2):
            env.add_packet(tclass, 20, mcast=True, group=group)
    env.add_packet(12, 100)
    env.grant(12, 200)
    for step in range(60):
        env.link_ok = env.rng.getrandbits(8) | (((1 << 16) - 1) << 8)
        await env.wait_cycles(5)
    env.link_ok = (1 << 24) - 1
    await env.drain()
    mc = [e for e in env.pick_log if e[1]]
    assert len(mc) == 6 * 5, f"{len(mc)} multicast cells picked"
    links = {env.bucket_link[mc_bucket(g, c)] for g, c in flows}
    assert {e[3] for e in mc} <= links
    for _, op, mcast, voq, link in env.deq_log:
        if mcast:
            assert op == DEQ_SEND and voq in (2, 5, 7) and link == env.bucket_link[mc_bucket(
                dict((c, g) for g, c in flows)[voq], voq)]
    env.check()


@cocotb.test()
async def reset_in_traffic(dut):
    """A core reset in mid-traffic clears the scheduler, and it runs again at once."""
    env = IschedEnv(dut, "reset-in-traffic")
    await env.start()
    rng = env.rng
    env.ready_probability = 0.8
    for _ in range(20):
        voq = rng.randrange(128)
        env.grant(voq, 300)
        env.add_packet(voq, rng.randint(1, MAX_PKT_UNITS))
    await env.wait_cycles(150)
    env.log.info(f"core reset after {len(env.deq_log)} dequeues")
    await env.core_reset()
    env.log.info("register read in the first cycle after reset")
    assert await env.read(CELLS_SENT) == 0
    assert await env.read(CREDIT_TABLE + 3) == 0
    voqs = [rng.randrange(128) for _ in range(10)]
    for voq in voqs:
        env.add_packet(voq, rng.randint(1, MAX_PKT_UNITS))
    for voq in set(voqs):
        env.grant(voq, 2 * MAX_PKT_UNITS)
    await env.drain(5000)
    env.check()
    await check_counters(env)


@cocotb.test()
async def mesh_self_destination(dut):
    """In mesh mode the adapter's own destination counts as reachable."""
    env = IschedEnv(dut, "mesh-self")
    await env.start(age_out=320)
    dut.mesh_mode.value = 1
    dut.adapter_id.value = 6
    env.reachable &= ~(1 << 6)
    await env.wait_cycles(600)
    flushes = [e for e in env.deq_log if e[1] == DEQ_FLUSH]
    assert not flushes, "own destination aged out in mesh mode"
    env.grant(6 * 8 + 2, 200)
    packet = env.add_packet(6 * 8 + 2, 60)
    await env.wait_until(lambda: packet.sent == packet.cells, 300, "packet to the adapter itself")
    assert not [e for e in env.deq_log if e[1] == DEQ_FREE], "cells to itself were freed"
    env.check()


def line_rate_span(arrivals):
    """Cycles from first to last departure of a server that sends one queued cell a cycle."""
    departure = arrivals[0]
    for arrival in arrivals[1:]:
        departure = max(departure + 1, arrival)
    return departure - arrivals[0]


async def run_stream(env, voq, name, sizes, extra_credit):
    """Send one back-to-back packet stream to a VOQ with credit in place and measure its rate."""
    total = sum(sizes)
    env.grant(voq, total + extra_credit)
    await env.wait_until(env.idle, 50, "credit taken")
    first_arrival = len(env.enqueue_log)
    first_send = len(sends_of(env, voq))
    packets = [env.add_packet(voq, units) for units in sizes]
    await env.wait_until(lambda: packets[-1].sent == packets[-1].cells, 20 * len(sizes) + 4000,
                         f"{name} stream sent")
    arrivals = [c for c, v in env.enqueue_log[first_arrival:] if v == voq]
    sends = sends_of(env, voq)[first_send:]
    assert len(sends) == len(arrivals) == sum(p.cells for p in packets)
    expected = len(sends) / (line_rate_span(arrivals) + 1)
    measured = len(sends) / (sends[-1] - sends[0] + 1)
    env.log.info(f"{name}: {len(packets)} packets, {len(sends)} cells, {measured:.3f} cells a "
                 f"cycle, {expected:.3f} expected")
    gaps = [(k, sends[k] - sends[k - 1] - 1) for k in range(1, len(sends))
            if sends[k] - sends[k - 1] > 1]
    if gaps:
        env.log.info(f"{name}: idle cycles after cell (index, cycles): {gaps[:12]}")
    assert measured >= 0.99 * expected, f"{name} stream at {measured:.3f} cells a cycle"
    await env.wait_cycles(30)


@cocotb.test()
async def one_voq_line_rate(dut):
    """One VOQ sends back-to-back packets of every size at one cell a cycle when credit covers."""
    env = IschedEnv(dut, "one-voq-line-rate")
    await env.start()
    rng = env.rng
    voq = 52
    await run_stream(env, voq, "single-cell", [4] * 150, 0)
    await run_stream(env, voq, "packed-size", [rng.randint(1, 4) for _ in range(150)], 0)
    await run_stream(env, voq, "multi-cell", [rng.randint(5, MAX_PKT_UNITS) for _ in range(25)],
                     MAX_PKT_UNITS)
    await run_stream(env, voq, "mixed", [rng.choice((rng.randint(1, 4), rng.randint(5, 40)))
                                         for _ in range(150)], MAX_PKT_UNITS)

    env.log.info("a backlog of eight single-cell packets waits for credit, then leaves at once")
    voq = 53
    backlog = [env.add_packet(voq, rng.randint(1, 4)) for _ in range(8)]
    await env.wait_until(env.idle, 50, "backlog queued")
    await env.wait_cycles(30)
    assert not any(p.sent for p in backlog), "backlog started without credit"
    env.grant(voq, sum(p.units for p in backlog))
    await env.wait_until(lambda: backlog[-1].sent == 1, 200, "backlog sent")
    sends = sends_of(env, voq)[-8:]
    env.log.info(f"backlog left in cycles {sends[0]} to {sends[-1]}")
    assert sends[-1] - sends[0] == 7, "backlog did not leave at one cell a cycle"
    env.check()
    await check_counters(env)


@cocotb.test()
async def shared_stream_turns(dut):
    """Two VOQs of one stream take turns by packet instead of one chaining its whole backlog."""
    env = IschedEnv(dut, "shared-stream")
    env.set_group_dest(5, env.group_dest[3])
    await env.start()
    first, second = 3 * 8 + 2, 5 * 8 + 2
    packets = {voq: [env.add_packet(voq, 4) for _ in range(30)] for voq in (first, second)}
    await env.wait_until(env.idle, 200, "backlogs queued")
    env.grant(first, 30 * 4)
    await env.wait_cycles(20)
    env.grant(second, 30 * 4)
    await env.wait_until(lambda: all(p.sent for p in packets[first] + packets[second]), 2000,
                         "both backlogs sent")
    first_sends, second_sends = sends_of(env, first), sends_of(env, second)
    before = sum(1 for c in first_sends if c < second_sends[0])
    env.log.info(f"{before} cells of VOQ {first} left before VOQ {second} got its first turn")
    assert before < 30, "one VOQ kept the stream for its whole backlog"
    turns = sum(1 for c in second_sends if first_sends[0] < c < first_sends[-1])
    env.log.info(f"VOQ {second} sent {turns} cells while VOQ {first} was still sending")
    assert turns >= 10, "the stream did not alternate between its VOQs"

    env.log.info("packets arriving without credit on one VOQ do not hold up the other")
    env.grant(first, 30 * 4)
    await env.wait_cycles(10)
    first_arrival = len(env.enqueue_log)
    packets = {first: [], second: []}
    for _ in range(30):
        for voq in (first, second):
            packets[voq].append(env.add_packet(voq, 4))
    await env.wait_until(lambda: all(p.sent for p in packets[first]), 500, "credited VOQ sent")
    arrivals = [c for c, v in env.enqueue_log[first_arrival:] if v == first]
    sends = sends_of(env, first)[-30:]
    expected = line_rate_span(arrivals)
    env.log.info(f"30 cells in {sends[-1] - sends[0] + 1} cycles beside a VOQ without credit, "
                 f"{expected + 1} expected")
    assert sends[-1] - sends[0] <= expected + 8, "a VOQ without credit slowed its stream"
    assert not any(p.sent for p in packets[second]), "a VOQ sent without credit"
    env.grant(second, 30 * 4)
    await env.wait_until(lambda: all(p.sent for p in packets[second]), 500, "second VOQ sent")
    env.check()


@cocotb.test()
async def flush_takes_waiting_arrivals(dut):
    """Cells that arrive while a flush waits for the dequeue FIFO are flushed with it."""
    env = IschedEnv(dut, "flush-waiting-arrivals")
    await env.start(age_out=200)
    dest = 4
    aged, busy = dest * 8 + 1, 9 * 8 + 0
    env.reachable &= ~(1 << dest)
    env.dest_ok &= ~(1 << dest)
    await env.wait_until(lambda: sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH) >= 8, 400,
                         "age-out flush of the lost destination")

    env.log.info("filling the dequeue FIFO while the ingress buffer takes nothing")
    env.ready_probability = 0.0
    env.grant(busy, 100)
    env.add_packet(busy, 40)
    await env.wait_cycles(40)
    flushes_before = sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH)
    env.arrival_probability = 0.25
    env.add_packet(aged, 60)
    await env.wait_until(env.idle, 200, "cells of the aged VOQ queued")
    env.arrival_probability = 1.0
    await env.wait_cycles(20)
    assert sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH) == flushes_before

    env.log.info("releasing the dequeue FIFO")
    env.ready_probability = 1.0
    await env.wait_until(lambda: sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH) > flushes_before,
                         100, "flush of the aged VOQ")
    await env.drain()
    dequeued = await env.read(DEQUEUED_TABLE + aged)
    env.log.info(f"Q of the aged VOQ {dequeued}, E {env.model.voq[aged].E}")
    assert dequeued == env.model.voq[aged].E
    env.check()


async def run_deep_backlog(env, voq, name, next_units, backlog=1000, window=2000):
    """Queue a backlog on one VOQ, credit it, keep it fed at one cell a cycle and measure."""
    env.log.info(f"{name}: queueing {backlog} packets on VOQ {voq} before any credit")
    queued = [env.add_packet(voq, next_units()) for _ in range(backlog)]
    await env.wait_until(env.idle, 40 * backlog, f"{name} backlog queued")
    assert not sends_of(env, voq), f"{name}: packets left without credit"

    # Keep the backlog deep while the window is measured
    feed = []
    while sum(p.cells for p in feed) < window:
        feed.append(env.add_packet(voq, next_units()))
    env.grant(voq, sum(p.units for p in queued + feed))
    await env.wait_until(lambda: sends_of(env, voq), 200, f"{name} first cell")
    first = sends_of(env, voq)[0]
    await env.wait_cycles(window + 10)
    sent = [c for c in sends_of(env, voq) if c < first + window]
    rate = len(sent) / window
    sent_packets = sum(1 for p in queued + feed if p.sent == p.cells)
    backlog_left = len(queued) + len(feed) - sent_packets
    env.log.info(f"{name}: {len(sent)} cells in {window} cycles, {rate:.4f} cells a cycle, "
                 f"{backlog_left} packets still queued")
    gaps = [(k, sent[k] - sent[k - 1] - 1) for k in range(1, len(sent)) if sent[k] - sent[k - 1] > 1]
    if gaps:
        env.log.info(f"{name}: idle cycles after cell (index, cycles): {gaps[:12]}")
    assert backlog_left >= 0.9 * backlog, f"{name}: the backlog ran down during the window"
    assert rate >= 0.99, f"{name}: {rate:.4f} cells a cycle behind a backlog of {backlog} packets"

    await env.wait_until(lambda: feed[-1].sent == feed[-1].cells, 4 * window + 1000,
                         f"{name} backlog sent")
    await env.wait_cycles(30)
    env.check()
    assert await env.read(DEQUEUED_TABLE + voq) == env.model.voq[voq].Q
    return rate


@cocotb.test()
async def backlog_deeper_than_length_list(dut):
    """Single-cell packets of 200 bytes behind a backlog of 1,000 leave at one cell a cycle."""
    env = IschedEnv(dut, "deep-backlog-200-bytes")
    await env.start()
    await run_deep_backlog(env, 60, "200-byte packets", lambda: 4)


@cocotb.test()
async def backlog_two_cell_packets(dut):
    """Two-cell packets of 257 bytes behind a backlog of 1,000 leave at one cell a cycle."""
    env = IschedEnv(dut, "deep-backlog-257-bytes")
    await env.start()
    await run_deep_backlog(env, 61, "257-byte packets", lambda: 5)


@cocotb.test()
async def backlog_mixed_sizes(dut):
    """Packets of mixed sizes behind a backlog of 1,000 leave at one cell a cycle."""
    env = IschedEnv(dut, "deep-backlog-mixed")
    await env.start()
    rng = env.rng
    sizes = [1, 2, 3, 4, 4, 4, 5, 5, 8, 12, 20, 36]
    await run_deep_backlog(env, 62, "mixed sizes", lambda: rng.choice(sizes))


async def run_one_destination(env, name, voqs, next_units, backlog_cells=160, window=2000):
    """Keep several VOQs of one destination backlogged with ample credit, and return the cells a
    cycle sent toward it in the window and each VOQ's cells in that window."""
    env.log.info(f"{name}: queueing {backlog_cells} cells on each of VOQs {voqs}")
    queued = []
    for voq in voqs:
        cells = 0
        while cells < backlog_cells:
            queued.append(env.add_packet(voq, next_units()))
            cells += queued[-1].cells
    await env.wait_until(env.idle, 4 * len(queued) + 40 * backlog_cells, f"{name} backlog queued")

    # Feed the VOQs in turn at one cell a cycle, so no backlog runs down during the window
    feed = []
    while sum(p.cells for p in feed) < window + 100:
        feed.append(env.add_packet(voqs[len(feed) % len(voqs)], next_units()))
    for voq in voqs:
        env.grant(voq, sum(p.units for p in queued + feed if p.voq == voq) + MAX_PKT_UNITS)
    start = env.cycle

    def sends():
        return sorted(c for voq in voqs for c in sends_of(env, voq) if c >= start)

    await env.wait_until(sends, 200, f"{name} first cell")
    first = sends()[0]
    await env.wait_cycles(window + 10)

    # Count the cells of the window, by VOQ, and the packets still queued at its end
    sent = [c for c in sends() if c < first + window]
    rate = len(sent) / window
    shares = [sum(1 for c in sends_of(env, voq) if first <= c < first + window) for voq in voqs]
    left = {voq: sum(1 for p in queued + feed if p.voq == voq and p.sent < p.cells) for voq in voqs}
    env.log.info(f"{name}: {len(sent)} cells in {window} cycles, {rate:.4f} cells a cycle")
    env.log.info(f"{name}: cells by VOQ {shares}, packets left by VOQ {list(left.values())}")
    gaps = [(k, sent[k] - sent[k - 1] - 1) for k in range(1, len(sent)) if sent[k] - sent[k - 1] > 1]
    if gaps:
        env.log.info(f"{name}: {len(gaps)} gaps, idle cycles after cell (index, cycles): {gaps[:12]}")
    assert min(left.values()) > 0, f"{name}: a backlog ran empty during the window"

    env.log.info(f"{name}: draining")
    await env.wait_until(lambda: all(p.sent == p.cells for p in queued + feed), 8 * window + 2000,
                         f"{name} backlog sent")
    await env.wait_cycles(30)
    env.check()
    return rate, shares


def check_fair(name, shares, window, turn_slack):
    """Expect every VOQ within turn_slack cells of an even share of the window."""
    even = window / len(shares)
    spread = max(abs(share - even) for share in shares)
    assert spread <= turn_slack, (f"{name}: cells by VOQ {shares} stray {spread:.0f} cells from an "
                                  f"even share of {even:.0f}, more than {turn_slack}")


# A turn ends at the first packet boundary after TURN_CELLS cells, so over a window a VOQ can stray
# from an even share by up to two turns that end with the longest packet
TURN_CELLS = 16


async def run_one_stream_and_four(env, label, next_units, longest_cells):
    ports = [2, 6, 10, 14]
    for group in ports:
        env.set_group_dest(group, 2)
    await env.start()
    slack = 2 * (TURN_CELLS + longest_cells)

    env.log.info(f"{label}, one class: four VOQs share one stream")
    voqs = [8 * g for g in ports]
    one_class, shares = await run_one_destination(env, f"{label}, one class", voqs, next_units)
    assert one_class >= 0.99, f"{label}: one stream of four VOQs sent {one_class:.4f} cells a cycle"
    check_fair(f"{label}, one class", shares, 2000, slack)

    env.log.info(f"{label}, four classes: sixteen VOQs in four streams")
    voqs = [8 * g + c for g in ports for c in range(4)]
    four_classes, shares = await run_one_destination(env, f"{label}, four classes", voqs,
                                                     next_units)
    assert four_classes >= 0.99, (f"{label}: four streams of four VOQs sent {four_classes:.4f} "
                                  "cells a cycle")
    check_fair(f"{label}, four classes", shares, 2000, slack)
    await check_counters(env)


@cocotb.test()
async def one_destination_200_bytes(dut):
    """VOQs of four ports toward one destination send 200-byte packets at one cell a cycle."""
    env = IschedEnv(dut, "one-destination-200-bytes")
    await run_one_stream_and_four(env, "200-byte packets", lambda: 4, 1)


@cocotb.test()
async def one_destination_257_bytes(dut):
    """VOQs of four ports toward one destination send 257-byte packets at one cell a cycle."""
    env = IschedEnv(dut, "one-destination-257-bytes")
    await run_one_stream_and_four(env, "257-byte packets", lambda: 5, 2)


@cocotb.test()
async def one_destination_mixed_sizes(dut):
    """VOQs of four ports toward one destination send mixed packets at one cell a cycle."""
    env = IschedEnv(dut, "one-destination-mixed")
    sizes = [1, 2, 3, 4, 4, 4, 5, 5, 8, 12, 20, 36]
    await run_one_stream_and_four(env, "mixed sizes", lambda: env.rng.choice(sizes), 9)


def standby_slots(env):
    return bin(int(env.dut.slots_standby.value)).count("1")


def stream_idle_cycles(env, voqs, first, last):
    """Idle cycles of a stream between two cycles in which it sent."""
    sends = sorted(c for voq in voqs for c in sends_of(env, voq) if first <= c <= last)
    return (last - first + 1) - len(sends)


@cocotb.test()
async def standby_voq_runs_empty(dut):
    """A standby VOQ with two packets takes its turn, runs empty and hands the stream back."""
    env = IschedEnv(dut, "standby-runs-empty")
    dest = env.group_dest[3]
    for group in (5, 7):
        env.set_group_dest(group, dest)
    await env.start()
    owner, short, late = 3 * 8 + 1, 5 * 8 + 1, 7 * 8 + 1
    stream = [owner, short, late]

    # Keep the owner busy with single-cell packets
    backlog = [env.add_packet(owner, 4) for _ in range(700)]
    await env.wait_until(env.idle, 3000, "owner backlog queued")
    env.grant(owner, 700 * 4)
    await env.wait_until(lambda: backlog[20].sent, 200, "owner running")

    env.log.info("two packets on a second VOQ of the stream")
    packets = [env.add_packet(short, 4) for _ in range(2)]
    env.grant(short, 8)
    await env.wait_until(lambda: standby_slots(env) == 1, 100, "standby slot of the short VOQ")
    await env.wait_until(lambda: all(p.sent for p in packets), 200, "short VOQ sent")
    await env.wait_cycles(40)
    short_sends = sends_of(env, short)
    after = [c for c in sends_of(env, owner) if c > short_sends[-1]]
    assert after, "the owner did not get the stream back"
    idle = stream_idle_cycles(env, stream, short_sends[0] - 20, after[0])
    env.log.info(f"short VOQ sent in cycles {short_sends}, owner again from cycle {after[0]}, "
                 f"{idle} idle cycles in the stream around the turn")
    # The owner starts again through the start pipeline while the two cells leave
    assert idle <= 8, f"{idle} idle cycles when the short VOQ ran empty"

    env.log.info("a third VOQ of the stream gets a standby slot and a turn")
    late_packets = [env.add_packet(late, 4) for _ in range(40)]
    env.grant(late, 40 * 4)
    await env.wait_until(lambda: standby_slots(env) == 1, 200, "standby slot of the third VOQ")
    await env.wait_until(lambda: all(p.sent for p in late_packets), 600, "third VOQ sent")
    late_sends = sends_of(env, late)
    owner_sends = sends_of(env, owner)
    turns = sum(1 for c in owner_sends if late_sends[0] < c < late_sends[-1])
    env.log.info(f"third VOQ sent in cycles {late_sends[0]} to {late_sends[-1]}, owner sent {turns} "
                 "cells in between")
    assert late_sends[0] < owner_sends[-1], "the third VOQ waited for the owner to run empty"
    assert turns > 0, "the owner and the third VOQ did not take turns"

    await env.wait_until(lambda: all(p.sent for p in backlog), 2000, "owner backlog sent")
    idle = stream_idle_cycles(env, stream, owner_sends[0], sends_of(env, owner)[-1])
    env.log.info(f"{idle} idle cycles in the stream while the owner had a backlog")
    assert idle <= 16, f"{idle} idle cycles in a stream with a backlog"
    await env.wait_cycles(30)
    env.check()


async def stall_owner_with_standby(env, owner, standby):
    """Start a jumbo packet on owner whose cells arrive at a quarter of the cell rate, and give
    standby two complete packets, which wait in a standby slot. Return the jumbo and the two."""
    waiting = [env.add_packet(standby, 40) for _ in range(2)]
    await env.wait_until(env.idle, 200, "standby packets queued")
    env.arrival_probability = 0.25
    env.grant(owner, 400)
    jumbo = env.add_packet(owner, MAX_PKT_UNITS)
    await env.wait_until(lambda: jumbo.sent >= 4, 300, "jumbo in progress")
    env.grant(standby, 80)
    await env.wait_until(lambda: standby_slots(env) == 1, 100, "standby slot")
    return jumbo, waiting


def ops_of(env, voq, op):
    return [c for c, o, mcast, v, _ in env.deq_log if o == op and not mcast and v == voq]


@cocotb.test()
async def standby_destination_unreachable(dut):
    """A lost destination abandons the owner's packet, and the standby packet stays queued."""
    env = IschedEnv(dut, "standby-unreachable")
    dest = env.group_dest[3]
    for group in (5, 7):
        env.set_group_dest(group, dest)
    await env.start(age_out=4000)
    owner, standby, third = 3 * 8 + 2, 5 * 8 + 2, 7 * 8 + 2
    jumbo, waiting = await stall_owner_with_standby(env, owner, standby)

    env.log.info("destination becomes unreachable with a standby slot")
    env.reachable &= ~(1 << dest)
    env.dest_ok &= ~(1 << dest)
    await env.wait_until(lambda: standby_slots(env) == 0, 20, "standby slot withdrawn")
    await env.wait_until(lambda: jumbo.sent == jumbo.cells, 600, "rest of the jumbo freed")
    frees = ops_of(env, owner, DEQ_FREE)
    env.log.info(f"{len(frees)} cells of the jumbo freed, standby packets untouched")
    assert len(frees) == jumbo.cells - len(sends_of(env, owner))
    assert not ops_of(env, standby, DEQ_FREE), "cells freed from a packet that had not started"
    assert not sends_of(env, standby), "standby VOQ sent toward an unreachable destination"
    assert await env.read(ABANDONED_CELLS) == len(frees)

    env.log.info("destination reachable again before it ages out")
    env.arrival_probability = 1.0
    env.reachable |= 1 << dest
    env.dest_ok |= 1 << dest
    await env.wait_until(lambda: all(p.sent == p.cells for p in waiting), 400,
                         "standby packets sent")
    assert len(sends_of(env, standby)) == sum(p.cells for p in waiting)
    await env.wait_cycles(20)
    env.check()

    rate, shares = await run_one_destination(env, "after the loss", [owner, standby, third],
                                             lambda: 4, window=1200)
    assert rate >= 0.99, f"{rate:.4f} cells a cycle after the destination came back"
    check_fair("after the loss", shares, 1200, 2 * (TURN_CELLS + 1))


@cocotb.test()
async def standby_destination_aged(dut):
    """A destination ages out with an owner stalled mid-packet and a standby slot, and its stream
    runs at one cell a cycle once it is back."""
    age_out = 320
    env = IschedEnv(dut, "standby-aged")
    dest = env.group_dest[3]
    for group in (5, 7):
        env.set_group_dest(group, dest)
    await env.start(age_out=age_out)
    owner, standby, third = 3 * 8 + 2, 5 * 8 + 2, 7 * 8 + 2
    jumbo, waiting = await stall_owner_with_standby(env, owner, standby)

    # Stop the dequeues, so the owner keeps its slot until the age-out kills it
    env.log.info("dequeues stop and the destination becomes unreachable")
    env.ready_probability = 0.0
    env.reachable &= ~(1 << dest)
    env.dest_ok &= ~(1 << dest)
    cut = env.cycle
    await env.wait_until(lambda: standby_slots(env) == 0, 20, "standby slot withdrawn")
    assert int(dut.slots_valid.value) != 0, "the owner left its slot without dequeues"
    await env.wait_until(lambda: int(dut.slots_valid.value) == 0, age_out * 17 // 16 + 200,
                         "owner slot killed at age-out")
    env.log.info(f"owner slot killed {env.cycle - cut} cycles after the loss")
    assert env.cycle - cut >= age_out, "owner slot left before the destination aged out"

    env.ready_probability = 1.0
    env.arrival_probability = 1.0
    await env.wait_until(lambda: sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH) >= 24, 400,
                         "flush of the three groups")
    flushed = sorted(e[3] for e in env.deq_log if e[1] == DEQ_FLUSH)
    expected = sorted(8 * g + c for g in (3, 5, 7) for c in range(8))
    assert flushed == expected, f"flushed VOQs {flushed}"
    assert not ops_of(env, standby, DEQ_FREE), "cells freed from a packet that had not started"
    assert not sends_of(env, standby), "standby VOQ sent toward an unreachable destination"
    await env.wait_cycles(20)
    assert await env.read(ABANDONED_CELLS) == len(ops_of(env, owner, DEQ_FREE))
    assert await env.read(DEQUEUED_TABLE + standby) == env.model.voq[standby].E
    env.check()

    env.log.info("destination reachable again")
    env.reachable |= 1 << dest
    env.dest_ok |= 1 << dest
    await env.wait_cycles(20)
    rate, shares = await run_one_destination(env, "after age-out", [owner, standby, third],
                                             lambda: 4, window=1200)
    assert rate >= 0.99, f"{rate:.4f} cells a cycle after the destination aged out"
    check_fair("after age-out", shares, 1200, 2 * (TURN_CELLS + 1))


@cocotb.test()
async def age_out_waits_for_running(dut):
    """No destination ages while the adapter is stopped, and ages count from running."""
    age_out, dest = 320, 5
    env = IschedEnv(dut, "age-out-running")
    await env.start(age_out=age_out, running=False)

    def flushes():
        return [e for e in env.deq_log if e[1] == DEQ_FLUSH]

    # Keep every destination unreachable through a slow bring-up
    env.log.info("stopped with no destination reachable for three age-out times")
    env.reachable = 0
    env.dest_ok = 0
    await env.wait_cycles(3 * age_out)
    assert not flushes(), f"{len(flushes())} VOQs flushed while stopped"

    # Start running, and bring every destination but one up soon after
    env.log.info(f"running from cycle {env.cycle}, destination {dest} stays unreachable")
    dut.running.value = 1
    started = env.cycle
    await env.wait_cycles(40)
    env.reachable = ((1 << ADAPTERS) - 1) & ~(1 << dest)
    env.dest_ok = ((1 << 256) - 1) & ~(1 << dest)
    await env.wait_until(lambda: len(flushes()) >= 8, 2 * age_out, "age-out flush")
    await env.wait_cycles(40)
    first = min(e[0] for e in flushes())
    flushed = sorted(e[3] for e in flushes())
    env.log.info(f"first flush {first - started} cycles after running rose, VOQs {flushed}")
    assert flushed == list(range(dest * 8, dest * 8 + 8)), f"flushed VOQs {flushed}"
    # The flush trails the age-out by the group sweep and the scan for pending flushes, at most
    # 16 and 128 cycles at full size
    assert age_out <= first - started <= age_out * 17 // 16 + 160
    assert await env.read(FLUSHES) == 8

    # Stop again and queue a packet for the lost destination, which must stay queued
    env.log.info("stopped again, a packet for the lost destination stays queued")
    dut.running.value = 0
    await env.wait_cycles(4)
    voq = dest * 8 + 2
    packet = env.add_packet(voq, 20)
    await env.wait_cycles(3 * age_out)
    assert len(flushes()) == 8, "VOQ flushed while stopped"

    # Run with the destination back, and the packet leaves on new credit
    env.reachable = (1 << ADAPTERS) - 1
    env.dest_ok = (1 << 256) - 1
    dut.running.value = 1
    await env.wait_cycles(10)
    env.grant(voq, 100)
    await env.wait_until(lambda: packet.sent == packet.cells, 300, "queued packet sent")
    await env.wait_cycles(20)
    assert len(flushes()) == 8
    env.check()


@cocotb.test()
async def flush_window_arrivals(dut):
    """Cells enqueued while a flush is on its way to the buffer are counted in Q."""
    env = IschedEnv(dut, "flush-window")
    await env.start(age_out=200)
    dest = 5
    voq = dest * 8 + 3
    env.reachable &= ~(1 << dest)
    env.dest_ok &= ~(1 << dest)
    await env.wait_until(lambda: sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH) >= 8, 400,
                         "age-out flush of the lost destination")
    base = sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH)

    # Arrivals every cycle, with the buffer taking each flush late and running it later still
    window_cells = []
    for hold, delay in ((0, 1), (2, 1), (0, 4), (3, 3), (1, 6)):
        env.flush_hold, env.flush_delay = hold, delay
        env.log.info(f"each flush held {hold} cycles at the handshake and run {delay} cycles later")
        first_window = len(env.flush_windows)
        first_arrival = len(env.enqueue_log)
        for _ in range(60):
            env.add_packet(voq, env.rng.choice((4, 4, 2, 7)))
        await env.wait_until(env.idle, 400, "arrivals and flushes of the round")
        arrivals = [c for c, v in env.enqueue_log[first_arrival:] if v == voq]
        assert arrivals[-1] - arrivals[0] == len(arrivals) - 1, "arrivals were not back to back"
        for _, presented, run in env.flush_windows[first_window:]:
            inside = [c for c in arrivals if presented <= c < run]
            window_cells.append(len(inside))
            if arrivals[0] <= presented and run <= arrivals[-1]:
                assert len(inside) == run - presented, "a cycle of the flush window had no enqueue"
        env.log.info(f"{len(env.flush_windows) - first_window} flushes, cells enqueued between "
                     f"presenting and running each: {window_cells[-8:]}")

    env.log.info("waiting for the last flush of the lost destination's VOQ")
    await env.wait_until(lambda: not env.queues[("u", voq)] and not env.pending_flushes, 400,
                         "every cell flushed")
    assert sum(window_cells) >= 40, "too few cells enqueued inside flush windows"
    await env.wait_cycles(40)
    dequeued = await env.read(DEQUEUED_TABLE + voq)
    env.log.info(f"Q {dequeued}, E {env.model.voq[voq].E}, cells in flush windows {window_cells}")
    assert dequeued == env.model.voq[voq].E, "Q differs from E after the flushes"
    assert sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH) > base
    env.check()


@cocotb.test()
async def flush_beside_multicast(dut):
    """Flush reports meet multicast walks and sends by buffer, and neither loses a count."""
    env = IschedEnv(dut, "flush-beside-multicast")
    await env.start(age_out=200)
    await env.write(MC_WEIGHT, 4)
    dest = 6
    voq = dest * 8 + 1
    env.reachable &= ~(1 << dest)
    env.dest_ok &= ~(1 << dest)
    await env.wait_until(lambda: sum(1 for e in env.deq_log if e[1] == DEQ_FLUSH) >= 8, 400,
                         "age-out flush of the lost destination")

    # Interleave the lost VOQ's arrivals with multicast packets of two classes
    multicast = []
    for hold, delay in ((0, 1), (2, 3), (1, 5)):
        env.flush_hold, env.flush_delay = hold, delay
        first_window = len(env.flush_windows)
        for index in range(24):
            env.add_packet(voq, env.rng.choice((4, 2, 7)))
            tclass = (1, 6)[index % 2]
            multicast.append(env.add_packet(tclass, env.rng.choice((4, 8, 12)), mcast=True,
                                            group=0x30 + index % 5))
        await env.wait_until(env.idle, 1500, "arrivals, flushes and multicast of the round")
        runs = [run for _, _, run in env.flush_windows[first_window:]]
        env.log.info(f"flushes held {hold} and run {delay} cycles later, reported in cycles {runs}")

    # Count multicast commands taken within two cycles of a flush report
    reports = [run for _, _, run in env.flush_windows]
    commands = [c for c, *_ in env.walk_log] + [c for c, op, mcast, *_ in env.deq_log if mcast]
    beside = sum(1 for c in commands if any(abs(c - run) <= 2 for run in reports))
    await env.wait_cycles(40)
    dequeued = await env.read(DEQUEUED_TABLE + voq)
    env.log.info(f"{len(reports)} flush reports, {beside} multicast walks and sends by buffer beside them, "
                 f"Q {dequeued}, E {env.model.voq[voq].E}")
    assert beside > 0, "no multicast command met a flush report"
    assert dequeued == env.model.voq[voq].E, "Q differs from E after the flushes"
    check_multicast_delivered(env, multicast)
    env.check()
    await check_counters(env)


@cocotb.test()
async def short_reset_during_table_read(dut):
    """A one-cycle reset that cuts off a CREDIT read leaves no answer behind for later reads."""
    env = IschedEnv(dut, "short-reset-during-table-read")
    await env.start()

    # Place the reset at each cycle of the read's trip through the start pipeline
    for offset in range(7):
        voq = 8 * offset + 5
        env.grant(voq, 60 + offset)
        await env.wait_until(lambda: not env.credit_cells, 200, "credit intake")
        await env.wait_cycles(10)
        assert await env.read(CREDIT_TABLE + voq) == 60 + offset, f"C of VOQ {voq} before reset"

        env.reg_request = (CREDIT_TABLE + voq, False, 0)
        env.reg_result = None
        await env.wait_cycles(offset)
        await env.core_reset(cycles=0)

        # Nothing may answer a read that the reset abandoned
        for _ in range(30):
            await env.wait_cycles(1)
            assert not int(dut.reg_ack.value), f"register ack with no request, reset at offset {offset}"
        assert await env.read(FLUSHES) == 0, f"FLUSHES after reset at offset {offset}"
        value = await env.read(CREDIT_TABLE + voq)
        assert value == 0, f"C of VOQ {voq} reads {value} after reset at offset {offset}"
        env.log.info(f"reset at offset {offset} of the read, no stray answer")
    env.check()


@cocotb.test()
async def multicast_link_xoff(dut):
    """A link held in XOFF holds only its own flow, which resumes in order when released."""
    env = IschedEnv(dut, "multicast-link-xoff")
    env.links = LinkModel(8)
    await env.start()
    held_link = 3
    table = groups_by_link(env, 2, 256)
    held = table[held_link][0]
    same_class = table[5][0]
    other_flows = [(4, groups_by_link(env, 4, 256)[link][0]) for link in (1, 6, 7)]

    # The held flow's backlog fits its descriptor FIFO, so its class keeps walking
    env.links.xoff.add(held_link)
    held_packets = [env.add_packet(2, 12, mcast=True, group=held) for _ in range(2)]
    others = []
    for round_index in range(12):
        others.append(env.add_packet(2, 16, mcast=True, group=same_class))
        for tclass, group in other_flows:
            others.append(env.add_packet(tclass, 4 * (1 + round_index % 4), mcast=True, group=group))
        if round_index == 1:
            held_packets.append(env.add_packet(2, 8, mcast=True, group=held))
    start = env.cycle
    per_link = {}
    for packet in others:
        link = env.bucket_link[mc_bucket(packet.group, packet.voq)]
        per_link[link] = per_link.get(link, 0) + packet.cells
    # Each other link needs 17 cycles a cell, allow 10 percent and the time to queue them
    bound = max(per_link.values()) * 17 * 11 // 10 + 300
    env.log.info(f"held link {held_link}, others {per_link}, bound {bound} cycles")
    await env.wait_until(lambda: all(p.sent == p.cells for p in others), bound,
                         "flows on free links while one link is held")
    env.log.info(f"other flows finished in {env.cycle - start} cycles")
    assert env.links.cells_sent[held_link] == 0, "a cell left the link in XOFF"
    dispatched = sum(p.sent for p in held_packets)
    assert dispatched <= 3, f"{dispatched} cells of the held flow dispatched, only 3 slots were free"

    env.links.xoff.clear()
    await env.wait_until(lambda: all(p.sent == p.cells for p in held_packets), 400,
                         "held flow after release")
    order = [(number, index) for _, number, index, _ in env.mc_sent[(held, 2)]]
    env.log.info(f"held flow resumed with {len(order)} cells")
    assert order == [(p.id, i) for p in held_packets for i in range(p.cells)]
    await env.wait_cycles(30)
    check_multicast_delivered(env, held_packets + others)
    env.check()
    await check_counters(env)


def spray_moves(buckets, lost, links):
    """Buckets in the order afa_spray moves them off a lost link: lowest bucket first, each to
    the next link of the set after the link that took the one before, starting after link 0."""
    moves = []
    last = 0
    for bucket, link in enumerate(buckets):
        if link != lost:
            continue
        last = next(candidate for candidate in ((last + step) % links for step in range(1, links + 1))
                    if candidate != lost)
        moves.append((bucket, last))
    return moves


def check_relinked(env, packets, lost_link):
    """A packet with a cell sent on the lost link loses the rest of its cells, freed. Every other
    packet is sent whole, in order, on the link its bucket names now. Returns the packets of each
    kind."""
    started, relinked = [], []
    for packet in packets:
        flow = (packet.group, packet.voq)
        cells = [(index, link) for _, number, index, link in env.mc_sent.get(flow, [])
                 if number == packet.id]
        freed = sorted(index for _, number, index in env.mc_freed if number == packet.id)
        on_lost = [index for index, link in cells if link == lost_link]
        if on_lost:
            assert [index for index, _ in cells] == on_lost == list(range(len(on_lost))), \
                f"packet {packet.id} started on link {lost_link} but went on elsewhere: {cells}"
            assert freed == list(range(len(on_lost), packet.cells)), \
                f"packet {packet.id}: {len(on_lost)} cells sent on the lost link, freed {freed}"
            started.append(packet)
        else:
            want = env.bucket_link[mc_bucket(packet.group, packet.voq)]
            assert not freed, f"packet {packet.id} freed cells {freed} with none on the lost link"
            assert cells == [(index, want) for index in range(packet.cells)], \
                f"packet {packet.id} should go whole on link {want}, sent {cells}"
            relinked.append(packet)
    return started, relinked


async def lose_link_with_backlog(env, lost_link, spread):
    """Queue packets on a link held in XOFF so that some are in progress, take the link down and
    move its buckets, at once or one a cycle, while more packets of its flows arrive."""
    env.links = LinkModel(8)
    env.skew_hold = 150
    await env.start()
    table_one = groups_by_link(env, 1, 256)
    table_five = groups_by_link(env, 5, 256)
    lost_flows = [(1, table_one[lost_link][0]), (1, table_one[lost_link][1]),
                  (5, table_five[lost_link][0])]
    steady = (1, table_one[4][0])

    # Backlog on the held link, the first packet of each flow longer than the free slots
    env.links.xoff.add(lost_link)
    packets = []
    for round_index in range(4):
        for tclass, group in lost_flows:
            units = 32 if round_index == 0 else 4 * (1 + (round_index + tclass) % 4)
            packets.append(env.add_packet(tclass, units, mcast=True, group=group))
        packets.append(env.add_packet(steady[0], 8, mcast=True, group=steady[1]))
    await env.wait_cycles(120)
    sent_before = {p.id: p.sent for p in packets}
    env.log.info(f"link {lost_link} held with cells sent {sent_before}")

    # Link down first, buckets later, and more packets arrive while they move
    env.links.down.add(lost_link)
    await env.wait_cycles(3)
    moves = spray_moves(env.bucket_link, lost_link, 8)
    if spread:
        moves_at = []
        for number, (bucket, link) in enumerate(moves):
            env.bucket_link[bucket] = link
            moves_at.append(env.cycle)
            if number % 3 == 1:
                for tclass, group in lost_flows:
                    packets.append(env.add_packet(tclass, 8, mcast=True, group=group))
            await env.wait_cycles(1)
    else:
        for bucket, link in moves:
            env.bucket_link[bucket] = link
        moves_at = [env.cycle]
    env.log.info(f"buckets of link {lost_link} moved {moves} at cycles {moves_at}")
    for round_index in range(3):
        for tclass, group in lost_flows:
            packets.append(env.add_packet(tclass, 4 * (1 + round_index), mcast=True, group=group))
    await env.wait_until(lambda: all(p.sent == p.cells for p in packets), 3000,
                         "every cell sent or freed")
    await env.wait_cycles(30)

    # Expected outcome from the relink rule, and the skew hold on every link that took a bucket
    started, relinked = check_relinked(env, packets, lost_link)
    env.log.info(f"{len(started)} packets had started on link {lost_link} and lost "
                 f"{len(env.mc_freed)} cells, {len(relinked)} went whole on their new links")
    assert started, "no packet was in progress on the lost link"
    queued = [p for p in relinked if p.id in sent_before and (p.voq, p.group) != steady]
    assert len(queued) >= 6, f"only {len(queued)} packets were queued behind the lost link's"
    gained = {link for _, link in moves}
    early = [(cycle, link) for cells in env.mc_sent.values() for cycle, _, _, link in cells
             if link in gained and moves_at[0] + 4 < cycle < moves_at[-1] + env.skew_hold]
    assert not early, f"links that took a bucket sent during the skew hold: {early[:4]}"
    abandoned = await env.read(ABANDONED_CELLS)
    assert abandoned == len(env.mc_freed), \
        f"ABANDONED_CELLS {abandoned}, {len(env.mc_freed)} multicast cells freed"
    env.check()


@cocotb.test()
async def multicast_link_lost(dut):
    """A lost link's buckets move at once: the packets in progress on it lose their remaining
    cells, and every packet queued behind them goes whole and in order to its flow's new link."""
    env = IschedEnv(dut, "multicast-link-lost")
    await lose_link_with_backlog(env, 2, spread=False)


@cocotb.test()
async def multicast_link_lost_spread(dut):
    """A lost link's buckets move one a cycle after the link goes down, spread over the other
    links, while its flows keep sending. No moved flow overtakes its relinked cells."""
    env = IschedEnv(dut, "multicast-link-lost-spread")
    await lose_link_with_backlog(env, 3, spread=True)


@cocotb.test()
async def multicast_link_lost_full_target(dut):
    """The relinked cells find their new link's queue full during its skew hold. The relink waits
    for room while that link sends, and every packet still leaves whole and in order."""
    env = IschedEnv(dut, "multicast-link-lost-full-target")
    env.links = LinkModel(8)
    env.skew_hold = 100
    await env.start()
    lost_link, new_link = 2, 6
    lost_group = groups_by_link(env, 1, 256)[lost_link][0]
    full_group = groups_by_link(env, 2, 256)[new_link][0]

    # Fill the new link's queue while both links are held
    env.links.xoff.update((lost_link, new_link))
    full = [env.add_packet(2, 16, mcast=True, group=full_group) for _ in range(10)]
    lost = [env.add_packet(1, 16, mcast=True, group=lost_group) for _ in range(4)]
    await env.wait_cycles(150)
    env.log.info(f"cells sent before the loss: held flow {[p.sent for p in full]}, lost flow "
                 f"{[p.sent for p in lost]}")

    # Lose the link, move its buckets to the full link, and release that link during its hold
    env.links.down.add(lost_link)
    await env.wait_cycles(2)
    env.bucket_link = [new_link if link == lost_link else link for link in env.bucket_link]
    moved_at = env.cycle
    lost += [env.add_packet(1, 8, mcast=True, group=lost_group) for _ in range(3)]
    await env.wait_cycles(40)
    env.links.xoff.discard(new_link)
    await env.wait_until(lambda: all(p.sent == p.cells for p in full + lost), 4000,
                         "every cell sent or freed")
    await env.wait_cycles(30)

    # Expected outcome from the relink rule, and the held flow untouched
    started, relinked = check_relinked(env, lost, lost_link)
    env.log.info(f"{len(started)} packets started on link {lost_link}, {len(relinked)} relinked "
                 f"to link {new_link}, first relinked cell at cycle "
                 f"{min(c for c, n, _, _ in env.mc_sent[(lost_group, 1)] if n == relinked[0].id)}, "
                 f"buckets moved at {moved_at}")
    assert started and len(relinked) >= 5, "the loss did not leave packets started and queued"
    order = [(number, index) for _, number, index, _ in env.mc_sent[(full_group, 2)]]
    assert order == [(p.id, i) for p in full for i in range(p.cells)], "held flow out of order"
    abandoned = await env.read(ABANDONED_CELLS)
    assert abandoned == len(env.mc_freed), \
        f"ABANDONED_CELLS {abandoned}, {len(env.mc_freed)} multicast cells freed"
    env.check()


@cocotb.test()
async def multicast_relink_behind_locked_packet(dut):
    """A packet queued for a lost link is relinked to a link on which a long packet of its class
    is still being moved. The long packet moves in whole first, so the two never interleave on
    that link and both leave whole."""
    env = IschedEnv(dut, "multicast-relink-behind-locked")
    env.links = LinkModel(8)
    env.skew_hold = 100
    await env.start()
    lost_link, kept_link = 3, 5
    table = groups_by_link(env, 2, 256)
    lost_group, kept_group = table[lost_link][0], table[kept_link][0]

    # Queue a short packet for a link that is already down, then a long one for a working link
    env.links.down.add(lost_link)
    short = env.add_packet(2, 28, mcast=True, group=lost_group)
    long = env.add_packet(2, 128, mcast=True, group=kept_group)
    later = [env.add_packet(2, 4 * (2 + number), mcast=True, group=group)
             for number, group in enumerate((lost_group, kept_group, lost_group))]
    packets = [short, long] + later

    # Stop the buffer once the long packet has started on its link, most of it not yet walked
    await env.wait_until(lambda: long.sent > 0, 600, "first cell of the long packet")
    env.ready_probability = 0.0
    await env.wait_cycles(20)
    walked = sum(1 for _, _, number, _ in env.walk_log if number == long.id)
    env.log.info(f"long packet {long.id}: {long.sent} cells sent and {walked} of {long.cells} "
                 f"walked on link {kept_link} when the buffer stopped at cycle {env.cycle}")
    assert walked < long.cells - 4, "the long packet was walked in whole before the loss"

    # Move the lost link's buckets to the kept link while the long packet is locked there
    moved = [bucket for bucket, link in enumerate(env.bucket_link) if link == lost_link]
    for bucket in moved:
        env.bucket_link[bucket] = kept_link
    env.log.info(f"{len(moved)} buckets of link {lost_link} moved to link {kept_link} at cycle "
                 f"{env.cycle}")
    await env.wait_cycles(60)
    env.ready_probability = 1.0
    await env.wait_until(lambda: all(p.sent == p.cells for p in packets), 3000,
                         "every cell sent")
    await env.wait_cycles(30)

    # Each packet whole on its flow's link, and the packets of class 2 one after another there
    order = [(number, index) for _, number, index, link in
             sorted(cell for cells in env.mc_sent.values() for cell in cells) if link == kept_link]
    env.log.info(f"class 2 on link {kept_link}: " + ", ".join(
        f"packet {number} from cell {index}" for position, (number, index) in enumerate(order)
        if position == 0 or order[position - 1][0] != number))
    check_packets_apart(env, packets)
    started, relinked = check_relinked(env, packets, lost_link)
    assert not started and not env.mc_freed, "a packet with no cell on the lost link lost cells"
    check_multicast_delivered(env, packets)
    assert await env.read(ABANDONED_CELLS) == 0
    env.check()


@cocotb.test()
async def multicast_relink_second_loss(dut):
    """A second link is lost while the relink of the first moves a long packet onto it, and the
    packet's bucket moves on to a third link. The packet still goes whole to one link at a time,
    so it leaves whole and in order on the third link."""
    env = IschedEnv(dut, "multicast-relink-second-loss")
    env.links = LinkModel(8)
    env.skew_hold = 100
    await env.start()
    first_link, second_link, third_link = 2, 4, 6
    group = groups_by_link(env, 1, 256)[first_link][0]
    bucket = mc_bucket(group, 1)

    # Queue a long packet and a short one behind it for a link that is already down
    env.links.down.add(first_link)
    packets = [env.add_packet(1, 128, mcast=True, group=group),
               env.add_packet(1, 12, mcast=True, group=group)]
    await env.wait_cycles(150)
    assert not env.mc_sent, "a cell left before the loss"

    # Move the first link's buckets to the second, and lose that one in mid-relink
    env.bucket_link = [second_link if link == first_link else link for link in env.bucket_link]
    env.log.info(f"bucket {bucket} of group {group:#x} moved to link {second_link} at cycle "
                 f"{env.cycle}")
    await env.wait_cycles(24)
    env.links.down.add(second_link)
    env.bucket_link = [third_link if link == second_link else link for link in env.bucket_link]
    env.log.info(f"link {second_link} lost, bucket {bucket} moved to link {third_link} at cycle "
                 f"{env.cycle}")
    await env.wait_until(lambda: all(p.sent == p.cells for p in packets), 3000, "every cell sent")
    await env.wait_cycles(30)

    # Both packets whole and in order on the third link, nothing freed
    cells = [(number, index, link) for _, number, index, link in env.mc_sent[(group, 1)]]
    env.log.info(f"{len(cells)} cells sent, first on link {cells[0][2]} at cycle "
                 f"{env.mc_sent[(group, 1)][0][0]}")
    assert cells == [(p.id, index, third_link) for p in packets for index in range(p.cells)], \
        f"packets split or reordered: {cells}"
    assert not env.mc_freed, f"{len(env.mc_freed)} cells freed with none sent on a lost link"
    check_packets_apart(env, packets)
    env.check()


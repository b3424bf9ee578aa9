"""Ingress buffer unit tests."""

import itertools
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from ibuf_env import (ECC_CORRECTED, ECC_UNCORRECTABLE, FREE_BUFFERS, INJECT_IBUF_DATA,
                      INJECT_IBUF_PTR_A, INJECT_IBUF_PTR_B, POINTER_REPAIRED, IbufEnv)
from ibuf_model import BUFFERS, DEQ_FLUSH, DEQ_SEND, HEAD_LOOKAHEAD, queue_of


async def setup(dut, seed):
    env = IbufEnv(dut, seed)
    await env.start()
    return env


async def expect_free(env, expected):
    free = await env.register(FREE_BUFFERS)
    env.dut._log.info("FREE_BUFFERS reads %d, expected %d", free, expected)
    assert free == expected, f"FREE_BUFFERS {free}, expected {expected}"


@cocotb.test()
async def random_traffic(dut):
    """Random enqueue and dequeue at full rate over many VOQs."""
    env = await setup(dut, "random_traffic")
    rng = env.rng
    queues = [(0, voq) for voq in range(0, 128, 9)] + [(1, 2), (1, 5)]
    state = {"cells": 0, "idle": 0.45}

    def enqueue(env):
        if state["cells"] >= 5000:
            return
        if rng.random() < 0.1:
            env.enq_source.append(None)
            return
        mcast, voq = rng.choice(queues)
        packet = env.make_packet(mcast, voq, rng.randint(1, 6), mc_group=rng.getrandbits(13))
        env.enq_source.extend(packet)
        state["cells"] += len(packet)

    def dequeue(env):
        ready = [key for key in env.seen if env.available(key) > 0]
        if not ready or rng.random() < state["idle"]:
            env.deq_source.append(None)
            return
        kind, number = rng.choice(ready)
        mcast = int(kind == "mc")
        if rng.random() < 0.01:
            env.deq_source.append(env.flush(mcast, number))
            return
        for _ in range(min(rng.randint(1, 4), env.available((kind, number)))):
            if rng.random() < 0.1:
                env.deq_source.append(env.free(mcast, number))
            else:
                env.deq_source.append(env.send(mcast, number, rng.getrandbits(5)))

    env.enq_generator = enqueue
    env.deq_generator = dequeue
    for step in range(1, 7):
        state["idle"] = 0.65 if step % 3 == 1 else 0.02
        await env.wait_cycles(1000)
        dut._log.info("cycle %d: %d cells queued in the model, %d sent so far", env.cycle,
                      env.model.queued, len(env.icell_cycles))
    env.enq_generator = None
    while env.model.queued:
        await env.wait_cycles(200)
        dut._log.info("draining, %d cells left", env.model.queued)
    env.deq_generator = None
    await env.drain()
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def back_to_back_one_voq(dut):
    """Dequeues of one VOQ issued every cycle come out one a cycle, with enqueues alongside."""
    env = await setup(dut, "back_to_back")
    for _ in range(8):
        env.enq_source.extend(env.make_packet(0, 17, 8))
    await env.drain()
    dut._log.info("64 cells queued, dequeuing one a cycle")
    start = len(env.icell_cycles)
    env.deq_source.extend(env.send(0, 17, 3) for _ in range(64))
    for _ in range(8):
        env.enq_source.extend(env.make_packet(0, 17, 8))
    await env.drain()
    run = env.icell_cycles[start:start + 64]
    gaps = [b - a for a, b in zip(run, run[1:]) if b - a != 1]
    dut._log.info("64 cells sent over %d cycles", run[-1] - run[0] + 1)
    assert not gaps, f"dequeue stream had gaps: {gaps}"
    env.deq_source.extend(env.send(0, 17, 3) for _ in range(64))
    await env.drain()
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def bank_yield_nearly_full(dut):
    """A nearly full buffer with the dequeue reading one bank loses no cell."""
    env = await setup(dut, "bank_yield")
    # Alternate two VOQs every cycle so that each fills one bank
    for _ in range(236):
        env.enq_source.append(env.make_cell(0, 1, 1, 1, 256, pkt_units=4))
        env.enq_source.append(env.make_cell(0, 2, 1, 1, 256, pkt_units=4))
    await env.drain()
    env.deq_source.extend(env.free(0, 2) for _ in range(20))
    await env.drain()
    await expect_free(env, 60)
    dut._log.info("reading VOQ 2 while writing VOQ 3")
    stalls = env.deq_stall_cycles
    env.deq_source.extend(env.send(0, 2, 1) for _ in range(216))
    env.enq_source.extend(env.make_packet(0, 3, 36))
    await env.drain()
    yields = env.deq_stall_cycles - stalls
    dut._log.info("dequeue yielded %d cycles", yields)
    assert yields > 0, "the read never yielded, so the bank case was not reached"
    env.deq_source.extend(env.send(0, 1, 2) for _ in range(236))
    env.deq_source.extend(env.send(0, 3, 2) for _ in range(36))
    await env.drain()
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def pointer_copy_repaired(dut):
    """A double-bit error in one pointer copy of a queued packet is repaired from the other."""
    env = await setup(dut, "pointer_repair")
    for target, name in ((INJECT_IBUF_PTR_A, "A"), (INJECT_IBUF_PTR_B, "B")):
        env.inject_request = (target, True)
        await env.wait_cycles(2)
        env.enq_source.extend(env.make_packet(0, 40, 12))
        await env.drain()
        dut._log.info("double error placed in pointer copy %s, dequeuing", name)
        env.deq_source.extend(env.send(0, 40, 4) for _ in range(12))
        await env.drain()
    repaired = await env.register(POINTER_REPAIRED)
    dut._log.info("POINTER_REPAIRED reads %d", repaired)
    assert repaired == 2, f"POINTER_REPAIRED {repaired}, expected 2"
    assert env.events_seen[2] == 2, f"pointer repair events {env.events_seen[2]}, expected 2"
    env.inject_request = (INJECT_IBUF_PTR_B, False)
    await env.wait_cycles(2)
    env.enq_source.extend(env.make_packet(0, 41, 6))
    await env.drain()
    env.deq_source.extend(env.send(0, 41, 4) for _ in range(6))
    await env.drain()
    corrected = await env.register(ECC_CORRECTED)
    assert corrected == 1, f"ECC_CORRECTED {corrected}, expected 1"
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def data_double_error_poisons(dut):
    """A double-bit data error sends the cell poisoned as zeros with their CRC-32, a single-bit
    error is corrected."""
    env = await setup(dut, "data_poison")
    env.inject_request = (INJECT_IBUF_DATA, True)
    await env.wait_cycles(2)
    packet = env.make_packet(0, 60, 3)
    packet[0].poison_expected = True
    env.enq_source.extend(packet)
    await env.drain()
    env.inject_request = (INJECT_IBUF_DATA, False)
    await env.wait_cycles(2)
    env.enq_source.extend(env.make_packet(0, 60, 2))
    await env.drain()
    env.deq_source.extend(env.send(0, 60, 7) for _ in range(5))
    await env.drain()

    # Poison a short single-cell packet, sent as four zero words
    env.inject_request = (INJECT_IBUF_DATA, True)
    await env.wait_cycles(2)
    short = env.make_cell(0, 60, 1, 1, 40, pkt_units=1)
    short.poison_expected = True
    env.enq_source.append(short)
    await env.drain()
    env.deq_source.append(env.send(0, 60, 7))
    await env.drain()

    lost = await env.register(ECC_UNCORRECTABLE)
    corrected = await env.register(ECC_CORRECTED)
    dut._log.info("ECC_UNCORRECTABLE %d, ECC_CORRECTED %d", lost, corrected)
    assert lost == 2 and corrected == 1
    assert env.events_seen[1] == 2 and env.events_seen[0] == 1
    env.check_clean()


@cocotb.test()
async def flush_frees_queue(dut):
    """A flush frees every cell of a queue without sending, and the queue works afterwards."""
    env = await setup(dut, "flush")
    for _ in range(5):
        env.enq_source.extend(env.make_packet(0, 90, env.rng.randint(2, 9)))
        env.enq_source.extend(env.make_packet(0, 91, 3))
    await env.drain()
    env.deq_source.extend(env.send(0, 90, 1) for _ in range(3))
    env.deq_source.append(env.flush(0, 90))
    env.deq_source.extend(env.send(0, 91, 1) for _ in range(15))
    await env.drain()
    await expect_free(env, BUFFERS)
    dut._log.info("queue flushed, reusing it")
    env.enq_source.extend(env.make_packet(0, 90, 7))
    await env.drain()
    env.deq_source.extend(env.send(0, 90, 1) for _ in range(7))
    await env.drain()
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def head_announcements(dut):
    """A complete packet is announced once it reaches the head of its queue."""
    env = await setup(dut, "heads")
    first = env.make_packet(1, 3, 4, mc_group=0x155)
    second = env.make_packet(1, 3, 2, mc_group=0x0AA)
    third = env.make_packet(1, 3, 5, mc_group=0x1F0)
    env.enq_source.extend(first[:2])
    await env.drain()
    assert env.seen_heads.get(queue_of(1, 3), 0) == 0, "packet announced before its last cell"
    env.enq_source.extend(first[2:] + second + third)
    await env.drain()
    assert env.seen_heads[queue_of(1, 3)] == 1, "only the head packet may be announced"
    env.deq_source.extend(env.send(1, 3, 5) for _ in range(4))
    await env.drain()
    assert env.seen_heads[queue_of(1, 3)] == 2, "second packet not announced after the first"
    env.deq_source.extend(env.send(1, 3, 5) for _ in range(7))
    await env.drain()
    assert env.seen_heads[queue_of(1, 3)] == 3
    env.check_clean()


@cocotb.test()
async def admission_answers(dut):
    """The depth check answers two cycles after the query and free_low follows RESERVE."""
    env = await setup(dut, "admission")
    await env.register(0x002, 5)
    env.enq_source.extend(env.make_packet(0, 33, 6))
    await env.drain()
    env.adm_queries.extend([(0, 33), (0, 34)])
    await env.wait_cycles(6)
    answers = list(env.adm_answers)
    dut._log.info("answers %s", answers)
    assert [over for over, _ in answers] == [1, 0]
    assert all(low == 0 for _, low in answers)
    await env.register(0x001, BUFFERS)
    env.adm_answers.clear()
    env.adm_queries.append((0, 33))
    await env.wait_cycles(6)
    assert env.adm_answers and env.adm_answers[0][1] == 1, "free_low not raised below RESERVE"
    env.deq_source.extend(env.send(0, 33, 0) for _ in range(6))
    await env.drain()
    env.check_clean()


@cocotb.test()
async def stream_one_voq(dut):
    """One VOQ enqueued and dequeued at one cell a cycle, dequeue right behind the enqueue."""
    env = await setup(dut, "stream")
    cells = 600
    state = {"left": cells}

    def enqueue(env):
        if state["left"]:
            packet = env.make_packet(0, 77, min(state["left"], env.rng.randint(1, 36)))
            state["left"] -= len(packet)
            env.enq_source.extend(packet)

    def dequeue(env):
        if env.available((("uc", 77))) > 0:
            env.deq_source.append(env.send(0, 77, 9))

    start = env.cycle
    env.enq_generator = enqueue
    env.deq_generator = dequeue
    while len(env.icell_cycles) < cells and env.cycle - start < 5 * cells:
        await env.wait_cycles(100)
    env.enq_generator = None
    env.deq_generator = None
    run = env.icell_cycles[-cells:]
    dut._log.info("%d cells through one VOQ in %d cycles, %d enqueue and %d dequeue stalls",
                  cells, run[-1] - start, env.enq_stall_cycles, env.deq_stall_cycles)
    assert run[-1] - run[0] + 1 == cells, "the stream did not run at one cell a cycle"
    await env.drain()
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def reset_mid_traffic(dut):
    """A core reset in mid-traffic empties every queue and the unit starts clean."""
    env = await setup(dut, "reset")
    rng = env.rng

    def enqueue(env):
        env.enq_source.extend(env.make_packet(0, rng.randrange(128), rng.randint(1, 8)))

    def dequeue(env):
        ready = [key for key in env.seen if env.available(key) > 0]
        if ready and rng.random() < 0.5:
            kind, number = rng.choice(ready)
            env.deq_source.append(env.send(int(kind == "mc"), number, 1))
        else:
            env.deq_source.append(None)

    env.enq_generator = enqueue
    env.deq_generator = dequeue
    await env.wait_cycles(400)
    dut._log.info("resetting with %d cells queued", env.model.queued)
    assert not env.errors, f"mismatch before the reset: {env.errors[0]}"
    await env.reset()
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert not int(dut.enq_ready.value) and not int(dut.deq_ready.value), \
        "ready high in the first cycle after reset"
    await FallingEdge(dut.clk)
    free = await env.register(FREE_BUFFERS)
    dut._log.info("FREE_BUFFERS right after reset reads %d", free)
    assert free == BUFFERS
    while not int(dut.enq_ready.value):
        await RisingEdge(dut.clk)
    env.enq_source.extend(env.make_packet(0, 5, 6))
    await env.drain()
    env.deq_source.extend(env.send(0, 5, 2) for _ in range(6))
    await env.drain()
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def head_announcements_back_to_back(dut):
    """Single-cell packets sent one a cycle, the first 16 told on enqueue and the rest announced."""
    env = await setup(dut, "heads_back_to_back")
    key = queue_of(0, 21)
    for _ in range(40):
        env.enq_source.extend(env.make_packet(0, 21, 1))
    for _ in range(6):
        env.enq_source.extend(env.make_packet(0, 21, 3))
    await env.drain()
    env.deq_source.extend(env.send(0, 21, 6) for _ in range(58))
    await env.drain()
    ahead = sum(1 for _, k, _, told in env.qevt_log if k == key and told)
    dut._log.info("%d packets told on enqueue, %d announced", ahead, env.seen_heads[key])
    assert ahead == HEAD_LOOKAHEAD and env.seen_heads[key] == 46 - HEAD_LOOKAHEAD
    env.check_clean()


@cocotb.test()
async def announcements_run_ahead(dut):
    """A deep unicast packet is announced when it comes within the lookahead, at a fixed delay."""
    env = await setup(dut, "announcements_ahead")
    voq = 45
    key = queue_of(0, voq)
    sizes = []
    while sum(sizes) < 300:
        sizes.append(env.rng.choice((1, 1, 2)))
        env.enq_source.extend(env.make_packet(0, voq, sizes[-1]))
    await env.drain()
    ahead = sum(1 for _, k, _, told in env.qevt_log if k == key and told)
    dut._log.info("%d packets in %d cells queued, %d told on enqueue, %d announced", len(sizes),
                  sum(sizes), ahead, env.seen_heads.get(key, 0))
    assert ahead == HEAD_LOOKAHEAD and not env.seen_heads.get(key), \
        "packets within the lookahead not told on enqueue, or deeper ones announced early"

    dut._log.info("dequeuing one cell a cycle")
    env.deq_source.extend(env.send(0, voq, 2) for _ in range(sum(sizes)))
    await env.drain()
    assert env.seen_heads[key] == len(sizes) - HEAD_LOOKAHEAD, "not every deep packet announced"

    # Packet n + HEAD_LOOKAHEAD is announced six cycles after the dequeue ending packet n is taken
    sends = [cycle for cycle, op, k, _ in env.command_log if op == DEQ_SEND and k == key]
    ends = list(itertools.accumulate(sizes))
    heads = {number: cycle for cycle, k, number in env.head_log if k == key}
    delays = [heads[n + HEAD_LOOKAHEAD] - sends[ends[n] - 1]
              for n in range(len(sizes) - HEAD_LOOKAHEAD)]
    dut._log.info("announcement %d to %d cycles after the dequeue that brings it within reach",
                  min(delays), max(delays))
    assert set(delays) == {6}, f"announcement delays {sorted(set(delays))}"
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def flush_report_window(dut):
    """deq.flushed separates the enqueue events of the cells a flush freed from those it left."""
    env = await setup(dut, "flush_report")
    for offset in range(8):
        voq = 100 + offset
        key = queue_of(0, voq)
        env.enq_source.extend(env.make_packet(0, voq, 3) + env.make_packet(0, voq, 2))
        await env.drain()

        # One cell a cycle for eight cycles, the flush in any one of them
        env.enq_source.extend(cell for _ in range(4) for cell in env.make_packet(0, voq, 2))
        env.deq_source.extend([None] * offset + [env.flush(0, voq)])
        await env.drain()
        flush_cycle, model_e = [(c, e) for c, op, k, e in env.command_log
                                if op == DEQ_FLUSH and k == key][0]
        report = [c for c in env.flushed_cycles if c > flush_cycle][0]
        events = [(c, e) for c, k, e, _ in env.qevt_log if k == key]
        before = [e for c, e in events if c < report]
        left = [e for c, e in events if c >= report]
        dut._log.info("flush driven in cycle %d, report in cycle %d, E %d at the report, "
                      "%d cells left", flush_cycle, report, before[-1], len(left))
        assert report == flush_cycle + 2, "deq.flushed not two cycles after the flush was taken"
        assert before[-1] == model_e, f"E {before[-1]} before the report, {model_e} flushed"
        assert len(left) == env.available(key), "cells left do not match the report"

        # The cells left are sent, the freed ones never
        env.deq_source.extend(env.send(0, voq, 3) for _ in range(env.available(key)))
        await env.drain()
        await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def announcements_keep_up(dut):
    """A deep VOQ dequeued at full rate beside arrivals for many shallow queues loses no announcement."""
    env = await setup(dut, "announcements_keep_up")
    deep = queue_of(0, 50)
    for _ in range(180):
        env.enq_source.extend(env.make_packet(0, 50, 1))
    await env.drain()

    # Single-cell packets for twelve shallow VOQs and every multicast class, one a cycle
    dut._log.info("dequeuing the deep VOQ one cell a cycle while 180 packets arrive elsewhere")
    for index in range(180):
        if index % 6 == 5:
            env.enq_source.extend(env.make_packet(1, index % 8, 1, mc_group=index))
        else:
            env.enq_source.extend(env.make_packet(0, 51 + index % 12, 1))
    env.deq_source.extend(env.send(0, 50, 1) for _ in range(180))
    await env.drain()
    sends = [cycle for cycle, op, k, _ in env.command_log if op == DEQ_SEND and k == deep]
    heads = {number: cycle for cycle, k, number in env.head_log if k == deep}
    delays = [heads[n + HEAD_LOOKAHEAD] - sends[n] for n in range(180 - HEAD_LOOKAHEAD)]
    dut._log.info("deep announcements %d to %d cycles after their dequeue, %d heads in all",
                  min(delays), max(delays), len(env.head_log))
    assert max(delays) <= 6 + 8, "announcements of the deep VOQ fell behind"

    # Empty every queue
    for key, count in list(env.seen.items()):
        env.deq_source.extend(env.send(int(key[0] == "mc"), key[1], 2)
                              for _ in range(env.available(key)))
    await env.drain()
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def multicast_walk_ahead(dut):
    """Walks take multicast cells off their queue, later commands send or free them by buffer."""
    env = await setup(dut, "multicast_walk_ahead")
    rng = env.rng
    for index in range(6):
        env.enq_source.extend(env.make_packet(1, 3, rng.randint(1, 3), mc_group=100 + index))
    for index in range(4):
        env.enq_source.extend(env.make_packet(1, 5, 2, mc_group=200 + index))
    await env.drain()
    class_3 = env.available(queue_of(1, 3))
    dut._log.info("%d cells in class 3, 8 in class 5", class_3)

    # Walk ahead without sending, one a cycle across both queues
    env.deq_source.extend(env.walk(3) for _ in range(class_3 - 4))
    env.deq_source.extend(env.walk(5) for _ in range(3))
    await env.drain()
    walked = list(env.walk_reports)
    assert len(walked) == class_3 - 1, f"{len(walked)} walks reported"
    assert len(set(walked)) == len(walked), "a buffer was reported twice"
    await expect_free(env, BUFFERS - class_3 - 8)

    # Walk the rest while sending earlier buffers out of queue order, then free two
    later = walked[::-1]
    env.deq_source.extend(env.walk(3, later.pop(0), link=index + 1) for index in range(4))
    env.deq_source.extend(env.walk(5, later.pop(0), link=9) for _ in range(5))
    env.deq_source.extend(env.by_buffer(3, later.pop(0), free=True) for _ in range(2))
    await env.drain()
    walked = list(env.walk_reports)
    later += walked[len(walked) - 9:]
    env.deq_source.extend(env.by_buffer(5, buffer, link=20) for buffer in later)
    await env.drain()
    dut._log.info("%d walks reported, %d cells sent by buffer", len(walked), len(env.icell_cycles))
    assert len(walked) == class_3 + 8
    assert len(env.icell_cycles) == class_3 + 8 - 2
    assert env.seen_heads[queue_of(1, 3)] == 6 and env.seen_heads[queue_of(1, 5)] == 4
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def announcements_beside_walks(dut):
    """Multicast announcements at enqueue and after walks share the queue with deep unicast ones."""
    env = await setup(dut, "announcements_beside_walks")
    deep = queue_of(0, 50)
    for _ in range(200):
        env.enq_source.extend(env.make_packet(0, 50, 1))
    await env.drain()

    # Fill every empty class while the deep VOQ announces one packet a cycle, then walk each class
    # empty again, sending an earlier walked cell by buffer with each walk
    rounds = 12
    for round_index in range(rounds):
        for tclass in range(8):
            env.enq_source.extend(env.make_packet(1, tclass, 1, mc_group=16 * round_index + tclass))
        env.enq_source.extend([None] * 8)
    plan = deque()
    for _ in range(rounds):
        plan.extend([None] * 8)
        plan.extend(range(8))
    # Take walk reports by position, because a freed buffer can be walked again
    taken = [0]

    def next_command(env):
        if not plan:
            return
        step = plan.popleft()
        if step is None:
            env.deq_source.append(env.send(0, 50, 1))
            return
        buffer = None
        if taken[0] < len(env.walk_reports):
            buffer = env.walk_reports[taken[0]]
            taken[0] += 1
        env.deq_source.append(env.walk(step, buffer, link=2 + step))

    # Count announcements the model expects and the buffer has not given yet, pipeline included
    peak = 0
    env.deq_generator = next_command
    start = env.cycle
    while plan or env.deq_source or env.enq_source:
        await RisingEdge(dut.clk)
        peak = max(peak, sum(len(heads) for heads in env.model.expected_heads.values()))
    env.deq_generator = None
    await env.drain()
    dut._log.info("%d rounds in %d cycles, at most %d announcements outstanding",
                  rounds, env.cycle - start, peak)

    sends = [cycle for cycle, op, key, _ in env.command_log if op == DEQ_SEND and key == deep]
    heads = {number: cycle for cycle, key, number in env.head_log if key == deep}
    delays = [heads[n + HEAD_LOOKAHEAD] - sends[n] for n in range(8 * rounds)]
    dut._log.info("deep announcements %d to %d cycles after their dequeue", min(delays),
                  max(delays))
    assert max(delays) <= 6 + 16, "a deep announcement waited longer than the queue is deep"
    for tclass in range(8):
        assert env.seen_heads[queue_of(1, tclass)] == rounds, f"class {tclass} announcements"

    # Send the walked cells still held, then empty the deep VOQ
    held = env.walk_reports[taken[0]:]
    env.deq_source.extend(env.by_buffer(0, buffer, link=7) for buffer in held)
    env.deq_source.extend(env.send(0, 50, 1) for _ in range(env.available(deep)))
    await env.drain()
    assert len(env.icell_cycles) == 200 + 8 * rounds
    await expect_free(env, BUFFERS)
    env.check_clean()


@cocotb.test()
async def flush_beside_walks(dut):
    """A flush reported between walks and sends by buffer leaves every buffer accounted for."""
    env = await setup(dut, "flush_beside_walks")
    voq = 60
    key = queue_of(0, voq)
    for tclass in (1, 2):
        for index in range(4):
            env.enq_source.extend(env.make_packet(1, tclass, 3, mc_group=0x40 * tclass + index))
    env.enq_source.extend(env.make_packet(0, voq, 3) + env.make_packet(0, voq, 4))
    await env.drain()
    env.deq_source.extend(env.walk(1) for _ in range(6))
    await env.drain()

    # Place the flush between two walks that carry sends by buffer, and follow it with a send or
    # free by buffer alone, while its VOQ takes a new cell every cycle
    for offset in range(4):
        held = list(env.model.walked)
        env.enq_source.extend(cell for _ in range(3) for cell in env.make_packet(0, voq, 2))
        env.deq_source.extend([env.walk(1, held[0], link=4)] + [None] * offset
                              + [env.flush(0, voq), env.walk(2, held[1], link=5),
                                 env.by_buffer(1, held[2], free=offset == 3)])
        await env.drain()
        flush_cycle, model_e = [(c, e) for c, op, k, e in env.command_log
                                if op == DEQ_FLUSH and k == key][-1]
        report = [c for c in env.flushed_cycles if c > flush_cycle][0]
        before = [e for c, k, e, _ in env.qevt_log if k == key and c < report]
        dut._log.info("flush in cycle %d beside walks, report in cycle %d, %d cells left",
                      flush_cycle, report, env.available(key))
        assert report == flush_cycle + 2, "deq.flushed not two cycles after the flush was taken"
        assert before[-1] == model_e, f"E {before[-1]} before the report, {model_e} flushed"

    # Send what is left and check that no buffer went missing
    env.deq_source.extend(env.by_buffer(2, buffer, link=6) for buffer in list(env.model.walked))
    env.deq_source.extend(env.send(0, voq, 3) for _ in range(env.available(key)))
    for tclass in (1, 2):
        env.deq_source.extend(env.send(1, tclass, 3)
                              for _ in range(env.available(queue_of(1, tclass))))
    await env.drain()
    await expect_free(env, BUFFERS)
    env.check_clean()

"""Admission answers of the ingress buffer, beside enqueues and at the reserve."""

import itertools

import afa_regs as regs
import cocotb

from ibuf_env import DEPTH_LIMIT, FREE_BUFFERS, RESERVE, IbufEnv
from ibuf_model import BUFFERS

CELLS = 24
LIMIT = 10
QUERIES = CELLS + 16


def check_answers(answers, queries, rising):
    """Check the flags against the cell count that the stimulus allows at each query.

    Query i goes out in the cycle of cell command i, so at most i + 1 cells have entered (or left)
    the queue when it is asked. The flag must also move only once, as the queue only grows or
    only shrinks.
    """
    flags = [over for over, _ in answers]
    assert len(flags) == queries, f"{len(flags)} answers to {queries} queries"
    for index, over in enumerate(flags):
        moved = index + 1
        if rising and moved <= LIMIT:
            assert over == 0, f"answer {index} over the limit with at most {moved} cells, {flags}"
        if not rising and CELLS - moved > LIMIT:
            left = CELLS - moved
            assert over == 1, f"answer {index} under the limit with at least {left} cells, {flags}"
    assert flags[-1] == (1 if rising else 0), f"answers {flags}"
    turns = sum(1 for older, newer in zip(flags, flags[1:]) if older != newer)
    assert turns == 1, f"over_limit should {'rise' if rising else 'fall'} once, answers {flags}"


@cocotb.test()
async def admission_beside_enqueue(dut):
    """Queries every cycle on the VOQ being enqueued and then dequeued."""
    env = IbufEnv(dut, "admission_beside_enqueue")
    await env.start()
    await env.register(DEPTH_LIMIT, LIMIT)

    # Query while the queue grows past the limit
    env.enq_source.extend(env.make_packet(0, 33, CELLS))
    env.adm_queries.extend([(0, 33)] * QUERIES)
    await env.wait_cycles(CELLS + 24)
    answers = list(env.adm_answers)
    dut._log.info("%d answers while enqueueing, %d over the limit", len(answers),
                  sum(over for over, _ in answers))
    check_answers(answers, QUERIES, rising=True)

    # Query while the queue drains below the limit
    await env.drain()
    env.adm_answers.clear()
    env.deq_source.extend(env.send(0, 33) for _ in range(CELLS))
    env.adm_queries.extend([(0, 33)] * QUERIES)
    await env.wait_cycles(CELLS + 24)
    answers = list(env.adm_answers)
    dut._log.info("%d answers while dequeueing, %d over the limit", len(answers),
                  sum(over for over, _ in answers))
    check_answers(answers, QUERIES, rising=False)

    await env.drain()
    env.check_clean()


MAX_PACKET_CELLS = 36
FILL_VOQS = (40, 41, 42, 43)
BURST_VOQ = 50
PROBE_VOQ = 60
# A cell driven on enq in cycle t is counted in free_low and free_spare from cycle t + 3
ADM_COUNT_LAG = 3


async def fill_to(env, free):
    """Queue single-VOQ packets until exactly free buffers are left, and return the cells."""
    cells = dict.fromkeys(FILL_VOQS, 0)
    left = BUFFERS - free
    voqs = itertools.cycle(FILL_VOQS)
    while left:
        voq = next(voqs)
        size = min(left, MAX_PACKET_CELLS)
        env.enq_source.extend(env.make_packet(0, voq, size))
        cells[voq] += size
        left -= size
    await env.drain()
    reading = await env.register(FREE_BUFFERS)
    assert reading == free, f"FREE_BUFFERS {reading} after the fill, expected {free}"
    return cells


async def empty(env, cells):
    """Send every queued cell and check that the buffer is whole again."""
    for voq, count in cells.items():
        env.deq_source.extend(env.send(0, voq) for _ in range(count))
    await env.drain()
    reading = await env.register(FREE_BUFFERS)
    assert reading == BUFFERS, f"FREE_BUFFERS {reading} after emptying, expected {BUFFERS}"


async def probe(env, free, send_anyway=False):
    """Ask for admission with exactly free buffers and every earlier cell counted, then send a
    maximum packet if it is admitted (or anyway), with one idle cycle before its last cell.
    Return the answer, free_spare in the cycle of the answer and the cycles that enq.ready was
    low meanwhile."""
    cells = await fill_to(env, free)
    env.adm_answers.clear()
    env.adm_queries.append((0, PROBE_VOQ))
    await env.wait_cycles(4)
    assert len(env.adm_answers) == 1, f"{len(env.adm_answers)} admission answers"
    answer = env.adm_answers.popleft()
    spare = env.level_log[-1][2]
    stalls = env.enq_stall_cycles
    sent = send_anyway or answer == (0, 0)
    if sent:
        packet = env.make_packet(0, PROBE_VOQ, MAX_PACKET_CELLS)
        env.enq_source.extend(packet[:-1] + [None] + packet[-1:])
        cells[PROBE_VOQ] = MAX_PACKET_CELLS

    # A stalled packet waits for the dequeues below, so give it only the time it needs
    await env.drain(limit=MAX_PACKET_CELLS + 200)
    stalled = env.enq_stall_cycles - stalls
    env.dut._log.info("%d free: answer over_limit %d free_low %d, free_spare %d, maximum packet "
                      "%s, enq.ready low for %d cycles", free, *answer, spare,
                      "sent" if sent else "not sent", stalled)
    await empty(env, cells)
    return answer, spare, stalled


@cocotb.test()
async def admitted_packet_fits(dut):
    """A maximum packet admitted at RESERVE free buffers never meets enq.ready low, for every
    value RESERVE takes, and one buffer fewer stalls it."""
    env = IbufEnv(dut, "admitted_packet_fits")
    await env.start()

    # Admit at the reset value, with exactly RESERVE free
    reserve = await env.register(RESERVE)
    dut._log.info("RESERVE reads %d after reset", reserve)
    assert reserve == regs.IBUF_RESERVE_DEFAULT, \
        f"RESERVE resets to {reserve}, expected {regs.IBUF_RESERVE_DEFAULT}"
    answer, spare, stalled = await probe(env, reserve)
    assert answer == (0, 0) and spare == 0, \
        f"{reserve} free with RESERVE {reserve}: answer {answer}, free_spare {spare}"
    assert stalled == 0, \
        f"maximum packet admitted at RESERVE {reserve} met enq.ready low for {stalled} cycles"

    # Refuse one buffer below RESERVE
    answer, spare, _ = await probe(env, reserve - 1)
    assert answer == (0, 1) and spare == 0, \
        f"{reserve - 1} free with RESERVE {reserve}: answer {answer}, free_spare {spare}"

    # Keep the minimum against lower writes, and take any higher value
    least = regs.IBUF_RESERVE_MIN
    for written, kept in ((0, least), (least - 1, least), (least + 7, least + 7), (least, least)):
        await env.register(RESERVE, written)
        reading = await env.register(RESERVE)
        dut._log.info("RESERVE written %d reads %d", written, reading)
        assert reading == kept, f"RESERVE written {written} reads {reading}, expected {kept}"
        answer, spare, stalled = await probe(env, reading + 3)
        assert answer == (0, 0) and spare == 3 and stalled == 0, \
            f"RESERVE {reading}, {reading + 3} free: answer {answer}, free_spare {spare}, " \
            f"enq.ready low for {stalled} cycles"

    # Show that the case reaches the bound, one buffer fewer stalls the packet
    _, _, stalled = await probe(env, least - 1, send_anyway=True)
    assert stalled > 0, \
        f"sent at {least - 1} free the packet never met enq.ready low, so the case does not " \
        "reach the minimum"
    env.check_clean()


@cocotb.test()
async def free_levels_count_enqueues(dut):
    """free_low and free_spare count every cell driven on enq exactly ADM_COUNT_LAG cycles
    later, as the pkt_in count of cells on their way expects."""
    env = IbufEnv(dut, "free_levels_count_enqueues")
    await env.start()
    reserve = await env.register(RESERVE)
    start = reserve + 24
    cells = await fill_to(env, start)

    # Send cells in runs with gaps, across RESERVE
    begin = env.cycle
    pattern = [1, 1, 1, None, 1, None, None, 1, 1, 1, 1, 1, None, 1] * 3
    sent = 0
    for step in pattern:
        if step is None:
            env.enq_source.append(None)
        else:
            env.enq_source.extend(env.make_packet(0, BURST_VOQ, 1))
            sent += 1
    cells[BURST_VOQ] = sent
    await env.drain()

    # Compare every cycle with the cells driven ADM_COUNT_LAG or more cycles before
    driven = [cycle for cycle in env.enq_cycles if cycle >= begin]
    checked = 0
    for cycle, free_low, free_spare in env.level_log:
        if cycle < begin:
            continue
        free = start - sum(1 for sent_cycle in driven if sent_cycle <= cycle - ADM_COUNT_LAG)
        want = (int(free < reserve), max(0, free - reserve))
        assert (free_low, free_spare) == want, \
            f"cycle {cycle}: free_low {free_low} free_spare {free_spare}, expected {want} " \
            f"with {free} free"
        checked += 1
    dut._log.info("%d cells driven from %d free, levels checked over %d cycles down to %d free",
                  sent, start, checked, start - sent)
    assert start - sent < reserve, "the run did not cross RESERVE"
    await empty(env, cells)
    env.check_clean()

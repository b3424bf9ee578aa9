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


# From the cycle of a packet's admission query on, which the answer's free count leaves out,
# afa_pkt_in places up to six cells of earlier packets on enq, one a cycle, and the packet's first
# cell right behind them (test_cells_behind_query of the pkt_in bench).
EARLIER_CELLS = 6
MAX_PACKET_CELLS = 36
FILL_VOQS = (40, 41, 42, 43)
EARLIER_VOQ = 50
PROBE_VOQ = 60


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


async def probe_worst_case(env, free, send_anyway=False):
    """Ask for admission with free buffers counted and six earlier cells on their way, then send
    a maximum packet from the first cycle afa_pkt_in could, with one idle cycle before its last
    cell. Return the admission answer and the cycles the buffer held enq.ready low meanwhile."""
    cells = await fill_to(env, free)
    state = {"answer": None, "sent": False}

    def after_earlier(env):
        # Runs in the first free cycle behind the earlier cells
        env.enq_generator = None
        assert len(env.adm_answers) == 1, f"{len(env.adm_answers)} admission answers"
        state["answer"] = env.adm_answers.popleft()
        over_limit, free_low = state["answer"]
        if send_anyway or not (over_limit or free_low):
            packet = env.make_packet(0, PROBE_VOQ, MAX_PACKET_CELLS)
            env.enq_source.extend(packet[:-1] + [None] + packet[-1:])
            state["sent"] = True

    env.adm_answers.clear()
    stalls = env.enq_stall_cycles
    env.enq_source.extend(env.make_packet(0, EARLIER_VOQ, EARLIER_CELLS))
    env.adm_queries.append((0, PROBE_VOQ))
    env.enq_generator = after_earlier
    while env.enq_generator is not None:
        await env.wait_cycles(1)

    # A stalled packet waits for the dequeues below, so give it only the time it needs
    await env.drain(limit=MAX_PACKET_CELLS + 200)
    stalled = env.enq_stall_cycles - stalls
    env.dut._log.info("%d free: answer over_limit %d free_low %d, maximum packet %s, enq.ready "
                      "low for %d cycles", free, *state["answer"],
                      "sent" if state["sent"] else "not sent", stalled)

    # Empty the buffer again
    cells[EARLIER_VOQ] = EARLIER_CELLS
    if state["sent"]:
        cells[PROBE_VOQ] = MAX_PACKET_CELLS
    for voq, count in cells.items():
        env.deq_source.extend(env.send(0, voq) for _ in range(count))
    await env.drain()
    reading = await env.register(FREE_BUFFERS)
    assert reading == BUFFERS, f"FREE_BUFFERS {reading} after emptying, expected {BUFFERS}"
    return state["answer"], stalled


@cocotb.test()
async def admitted_packet_fits(dut):
    """A maximum packet admitted at RESERVE free buffers, with the most cells afa_pkt_in can still
    have on their way, never meets enq.ready low, for every value RESERVE takes."""
    env = IbufEnv(dut, "admitted_packet_fits")
    await env.start()

    # Admit at the reset value, with exactly RESERVE free
    reserve = await env.register(RESERVE)
    dut._log.info("RESERVE reads %d after reset", reserve)
    answer, stalled = await probe_worst_case(env, reserve)
    assert answer == (0, 0), f"refused with RESERVE {reserve} buffers free, answer {answer}"
    assert stalled == 0, \
        f"maximum packet admitted at RESERVE {reserve} met enq.ready low for {stalled} cycles"
    assert reserve == regs.IBUF_RESERVE_DEFAULT, \
        f"RESERVE resets to {reserve}, expected {regs.IBUF_RESERVE_DEFAULT}"

    # Refuse one buffer below RESERVE
    answer, _ = await probe_worst_case(env, reserve - 1)
    assert answer == (0, 1), f"answer {answer} with {reserve - 1} buffers free, RESERVE {reserve}"

    # Keep the minimum against lower writes, and take any higher value
    for written, kept in ((0, regs.IBUF_RESERVE_MIN), (regs.IBUF_RESERVE_MIN - 1,
                                                       regs.IBUF_RESERVE_MIN),
                          (regs.IBUF_RESERVE_MIN + 7, regs.IBUF_RESERVE_MIN + 7),
                          (regs.IBUF_RESERVE_MIN, regs.IBUF_RESERVE_MIN)):
        await env.register(RESERVE, written)
        reading = await env.register(RESERVE)
        dut._log.info("RESERVE written %d reads %d", written, reading)
        assert reading == kept, f"RESERVE written {written} reads {reading}, expected {kept}"
        answer, stalled = await probe_worst_case(env, reading)
        assert answer == (0, 0) and stalled == 0, \
            f"RESERVE {reading}: answer {answer}, enq.ready low for {stalled} cycles"

    # Show that the case reaches the bound, one buffer fewer stalls the packet
    answer, stalled = await probe_worst_case(env, regs.IBUF_RESERVE_MIN - 1, send_anyway=True)
    assert stalled > 0, \
        f"sent at {regs.IBUF_RESERVE_MIN - 1} free the packet never met enq.ready low, so the " \
        "case does not reach the minimum"
    env.check_clean()

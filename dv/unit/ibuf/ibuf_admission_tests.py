"""Admission answers for a VOQ whose counts change in the cycle of the query."""

import cocotb

from ibuf_env import DEPTH_LIMIT, IbufEnv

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

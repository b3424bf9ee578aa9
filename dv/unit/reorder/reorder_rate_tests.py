"""Reorder arrival rate of one context."""

import cocotb

from reorder_tests import Bench, start_context


@cocotb.test()
async def single_context_rate(dut):
    """One context offered one cell a cycle, each cell up to 60 cycles late, taken at 0.98 or more."""
    bench = Bench(dut, "single_context_rate")
    await bench.start()
    await start_context(bench, 6, 5, 33000)

    # Give every cell a slot at one cell a cycle, then move it up to 60 slots later
    cells = bench.packet_cells(6, 5, 33001, [bench.rng.randint(1, 12) for _ in range(400)])
    keyed = sorted(((slot + bench.rng.uniform(0, 60), cell) for slot, cell in enumerate(cells)),
                   key=lambda item: item[0])
    merged = [cell for _, cell in keyed]
    dut._log.info("offering %d cells to one context, spread 60 cycles", len(merged))

    start = bench.cycle
    taken = len(bench.accepted)
    stalls = bench.stall_cycles
    bench.send(merged)
    await bench.wait_sent()
    span = bench.cycle - start
    rate = (len(bench.accepted) - taken) / span
    dut._log.info("took %d cells in %d cycles, %.3f cells a cycle, %d stalls", len(merged), span, rate,
                  bench.stall_cycles - stalls)
    await bench.wait_cycles(600)
    model = bench.check()
    assert model.counts["gap_timeouts"] == 0
    await bench.check_counters(model)
    assert rate >= 0.98, f"arrivals taken at {rate:.3f} cells a cycle, below 0.98"

"""Egress buffer under the credit-overshoot onset, at full size."""

import afa_regs as regs
import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from ebuf_env import ADMIT_DROPS, FREE_BUFFERS, EbufEnv
from ebuf_model import split_cells
from ebuf_reset_case import tables_after_core_reset

# Credit rules: every flow holding idle credit counts one maximum packet of 144 units against
# IDLE_BUDGET, so the reset budget of the full-size build (3,072 units) lets 21 sources start a
# packet at once
FULL_EBUFS = 6144
IDLE_BUDGET_DEFAULT = regs.idle_budget_default({"ebufs": FULL_EBUFS})
MAX_PACKET_UNITS = 144
MAX_PACKET_BYTES = 9216
HOT_PORT = 7


def random_bytes(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


def spray(packets):
    """Interleave the cells of every packet one at a time, as the fabric delivers them."""
    cells = []
    for index in range(max(len(p) for p in packets)):
        cells += [p[index] for p in packets if index < len(p)]
    return cells


@cocotb.test()
async def credit_overshoot_onset(dut):
    """Every source the idle budget admits starts a 9,216-byte packet to one port at once."""
    env = EbufEnv(dut, "overshoot-onset")
    await env.start()
    sources = IDLE_BUDGET_DEFAULT // MAX_PACKET_UNITS
    stalls = 0
    peak = 0

    async def watch():
        nonlocal stalls, peak
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rx_valid.value) and not int(dut.rx_ready.value):
                stalls += 1
            peak = max(peak, env.ebufs - int(dut.u_ebuf.free_total.value))

    cocotb.start_soon(watch())

    for phase, ready in (("output stalled", 0.0), ("output at 0.3", 0.3)):
        env.ready_probability = ready
        peak = 0
        first = len(env.output)
        packets = [split_cells(random_bytes(env.rng, MAX_PACKET_BYTES), source, source % 8,
                               HOT_PORT) for source in range(1, sources + 1)]
        cells = spray(packets)
        dut._log.info("%s: %d sources send %d cells to port %d", phase, sources, len(cells),
                      HOT_PORT)
        await env.send_all(cells)
        await env.clocks(50)
        held = env.ebufs - await env.reg_read(FREE_BUFFERS)
        dut._log.info("%s: %d buffers held after the onset, peak %d, %d arrival stalls", phase,
                      held, peak, stalls)
        env.ready_probability = 1.0
        await env.drain(100_000)
        delivered = len(env.output) - first
        dut._log.info("%s: %d of %d packets delivered", phase, delivered, sources)
        assert stalls == 0, "the egress buffer refused a cell the credits admitted"
        assert delivered == sources, "a packet admitted by credit was lost"

    env.compare()
    refused = await env.reg_read(ADMIT_DROPS)
    dut._log.info("ADMIT_DROPS %d", refused)
    assert refused == 0, "a packet was refused at the reserve"


@cocotb.test()
async def first_accesses_after_reset(dut):
    """Releases and MC_PORT accesses in the first cycles after a core reset, at full size."""
    await tables_after_core_reset(dut, EbufEnv(dut, "tables-after-reset-full"))

"""Releases and MC_PORT accesses from the first cycle after a core reset."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from ebuf_env import MC_PORT, MC_UNMAPPED_DROPS
from ebuf_model import split_cells

# Egress buffer and CSR rules: an MC_PORT access is acknowledged within 8 cycles and holds
# releases for one cycle, and the CSR ends an access that takes 256 cycles with PSLVERR
ACCESS_LIMIT = 8
CSR_TIMEOUT = 256
RESET_CYCLES = 16
PORTS = 4


def random_bytes(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


async def timed_access(env, addr, value=None):
    """Do one register access and return its result and the cycles to its acknowledge."""
    dut = env.dut
    dut.reg_req.value = 1
    dut.reg_write.value = int(value is not None)
    dut.reg_addr.value = addr
    dut.reg_wdata.value = value or 0
    cycles = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycles += 1
        if int(dut.reg_ack.value):
            break
        assert cycles < CSR_TIMEOUT, f"access to 0x{addr:04x} not served in {CSR_TIMEOUT} cycles"
    result = int(dut.reg_rdata.value)
    await RisingEdge(dut.clk)
    dut.reg_req.value = 0
    return result, cycles


async def tables_after_core_reset(dut, env):
    """Leave entries and open packets, reset the core and use both tables at once."""
    await env.start()

    # Leave two multicast entries and five open packets behind
    await env.reg_write(MC_PORT + 3, 0x20 | 2)
    await env.reg_write(MC_PORT + 40, 0x20 | 1)
    tails = []
    for source in range(1, 5):
        cells = split_cells(random_bytes(env.rng, 900), source, 1, source % PORTS)
        await env.send_all(cells[:2])
        tails += cells[2:]
    cells = split_cells(random_bytes(env.rng, 700), 9, 2, 0, mcast=True, group=3, entry=2)
    await env.send_all(cells[:1])
    tails += cells[1:]
    await env.clocks(40)
    dut._log.info("reset with 5 packets open and MC_PORT 3 and 40 set")
    await env.reset(RESET_CYCLES)

    waits = 0
    releases = 0

    async def watch_releases():
        nonlocal waits, releases
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rel_valid.value):
                releases += 1
                waits += not int(dut.rel_ready.value)

    watcher = cocotb.start_soon(watch_releases())

    # From the first cycle: the tails of the open packets, then new packets on the same contexts
    # and multicast packets to the groups set before reset
    traffic = list(tails)
    for source in range(1, 5):
        traffic += split_cells(random_bytes(env.rng, 600), source, 1, source % PORTS)
    traffic += split_cells(random_bytes(env.rng, 500), 9, 2, 0, mcast=True, group=3, entry=2)
    traffic += split_cells(random_bytes(env.rng, 300), 9, 3, 0, mcast=True, group=40, entry=5)
    sender = cocotb.start_soon(env.send_all(traffic))

    # The first accesses after reset
    accesses = []
    value, cycles = await timed_access(env, MC_PORT + 3)
    accesses.append(cycles)
    assert value == 0, f"MC_PORT 3 reads 0x{value:02x} after reset"
    _, cycles = await timed_access(env, MC_PORT + 1, 0x21)
    accesses.append(cycles)
    value, cycles = await timed_access(env, MC_PORT + 1)
    accesses.append(cycles)
    assert value == 0x21, f"MC_PORT 1 reads 0x{value:02x} after its write"
    value, cycles = await timed_access(env, MC_PORT + 40)
    accesses.append(cycles)
    assert value == 0, f"MC_PORT 40 reads 0x{value:02x} after reset"
    dut._log.info("first MC_PORT accesses after reset took %s cycles", accesses)
    assert max(accesses) <= ACCESS_LIMIT, "an MC_PORT access waited on the table clear"

    await sender
    env.model.mc_port[1] = 1
    mapped = split_cells(random_bytes(env.rng, 800), 10, 2, 0, mcast=True, group=1, entry=1)
    await env.send_all(mapped)
    await env.drain(100_000)
    watcher.cancel()
    dut._log.info("%d release cycles after reset, %d of them waiting", releases, waits)
    assert waits <= len(accesses), "releases waited on the table clear"

    env.compare()
    unmapped = await env.reg_read(MC_UNMAPPED_DROPS)
    dut._log.info("%d packets out of %d, MC_UNMAPPED_DROPS %d", len(env.output),
                  env.model.expected_count(), unmapped)
    assert len(env.output) == env.model.expected_count() == 5
    assert unmapped == 2, "a multicast group set before reset was used after it"

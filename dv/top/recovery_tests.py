"""Core reset and poisoned cell tests of the pair"""

import afa_regs as regs
import cocotb

from apb_access import ApbProbe
from pair_env import RTL_IDS, PairEnv
from recovery_checks import (access_faults, first_access_rounds, poisoned_faults,
                             watch_poisoned)

A, B = RTL_IDS
PEER = 2

# pclk periods of the first-access rounds, against the 2,352 ps core clock
PCLK_PERIODS = (4000, 9400, 2000)

# Wait after a core reset before MC_PORT is programmed for the next round, well past the
# reduced build's clearing sweep
SETTLE_CYCLES = 1000

# Ten cells of 256 bytes
VICTIM_BYTES = 2560


@cocotb.test()
async def first_access_after_reset(dut):
    """MC_PORT read, and MC_PORT write and read back, as the first access after a core reset."""
    env = PairEnv(dut, "first_access_after_reset", max_cycles=60000)
    await env.start()
    for rtl in env.rtl:
        rtl.presetn.value = 1
    await env.cycles(4)
    rtl = env.rtl[0]
    await env.release_core_reset(rtl)

    async def reset(cycles):
        env.assert_core_reset(rtl)
        await env.cycles(cycles)
        await env.release_core_reset(rtl)

    rows = await first_access_rounds(env, ApbProbe(dut, "a"), reset, SETTLE_CYCLES, PCLK_PERIODS)
    faults = access_faults(rows)
    assert not faults, f"{len(faults)} of {len(rows)} accesses failed, first: {faults[0]}"


async def receiver_counts(env, dest):
    """POISON_DROPS, CRC_ERRORS and GAP_TIMEOUTS of an RTL adapter or a peer."""
    if dest in RTL_IDS:
        values = await env.counters(env.rtl_of(dest))
        return {name: values[name] for name in ("poison_drops", "crc_errors", "gap_timeouts")}
    counters = env.peers[dest].counters
    return {name: counters[name] for name in ("poison_drops", "gap_timeouts")}


@cocotb.test()
async def poisoned_cell_crc(dut):
    """A cell poisoned for an uncorrectable ingress word carries the CRC-32 of its bytes, and B
    and a peer discard its packet by the poison."""
    env = PairEnv(dut, "poisoned_cell_crc", max_cycles=60000)
    await env.bring_up()
    poisoned = watch_poisoned(env.fabric, A)
    rtl = env.rtl[0]
    faults = []
    for dest in (B, PEER):
        # Warm the stream, then inject and send the victim with four packets behind it
        for index in range(2):
            env.offer(env.packet(A, dest, 1000, port=1, tclass=2, seed=f"warm-{dest}-{index}"))
        assert await env.wait_idle(8000), f"warm-up packets to {dest} not delivered"
        ecc_before = await rtl.read(regs.IBUF_ECC_UNCORRECTABLE)
        before = await receiver_counts(env, dest)
        seen = len(poisoned)
        await rtl.write(regs.CSR_INJECT, regs.inject_word(regs.INJECT_IBUF_DATA, 1))
        env.offer(env.packet(A, dest, VICTIM_BYTES, port=1, tclass=2, seed=f"victim-{dest}"),
                  expect_drop=True)
        for index in range(4):
            env.offer(env.packet(A, dest, 300 + 100 * index, port=1, tclass=2))
        drained = await env.wait_idle(12000, quiet=3000)

        # Compare the cell on the link and the counters at both ends
        ecc = await rtl.read(regs.IBUF_ECC_UNCORRECTABLE) - ecc_before
        after = await receiver_counts(env, dest)
        moved = {name: after[name] - before[name] for name in after}
        cells = poisoned[seen:]
        env.log.info(f"cycle {env.now}: toward {dest}, poisoned cells {cells}, "
                     f"ECC_UNCORRECTABLE +{ecc}, receiver {moved}")
        faults += poisoned_faults(dest, drained, env.scoreboard.outstanding(), cells, ecc, moved)

    # Only the two victims may be missing, and they must be
    try:
        await env.finish(allow_loss=False)
    except AssertionError as error:
        faults.append(str(error))
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"

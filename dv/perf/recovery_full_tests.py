"""Full-size core and APB reset and poisoned cell tests"""

import collections
import random

import afa_regs as regs
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from apb_access import ApbProbe
from apb_reset_checks import ApbResetRounds, expected_registers, table_registers
from perf_env import ALL_LINKS, FAST_TIMERS, LINE_BYTES, LINKS, PCLK_PS, RTL_IDS, PerfEnv
from perf_tests import drain
from recovery_checks import (access_faults, first_access_rounds, poisoned_faults,
                             watch_poisoned)

A, B = RTL_IDS
PEER = 2

# Links come up after 300 cycles, as in the bench's other tests, so that A reaches itself before
# its first ready cycle and its cells arrive from then on
LINK_UP_CYCLES = 300

# Spread the fabric paths over 20 to 400 cycles, well within the 2 us of path skew that SKEW_HOLD
# covers. With the bench's paths of at most 60 cycles, cells held at A's egress after the reset
# still reach the reorder engine in order, and a loss there goes unseen.
FABRIC_ARGS = {"min_delay": 20, "max_delay": 400}

# A's traffic toward itself from its first ready cycle
SELF_LOAD = 0.5
SELF_SIZES = (64, 9216)
SELF_CYCLES = 6000

# pclk periods of the first-access rounds, against the 2,352 ps core clock
PCLK_PERIODS = (4000, 9400, 2000)

# Wait after a core reset before MC_PORT is programmed for the next round, past the clearing
# sweep of the egress buffer, which is 8,192 cycles long at full size
SETTLE_CYCLES = 10000

# Ten cells of 256 bytes
VICTIM_BYTES = 2560

# Packets from each adapter during the APB resets, one every STEADY_GAP cycles
STEADY_SIZES = (64, 3000)
STEADY_GAP = 60


async def release_resets(env):
    """Start the clocks, release both resets and return the cycle rst_n rose."""
    await env.start()
    for rtl in env.rtl:
        rtl.presetn.value = 1
    await ClockCycles(env.dut.clk, 4)
    for rtl in env.rtl:
        rtl.rst_n.value = 1
    await RisingEdge(env.dut.clk)
    for rtl in env.rtl:
        rtl.in_reset = False
    return env.now


async def configure(env, rtl, quiet):
    """Write the mode registers and tables, with the timers at their reset values but
    QUIET_CYCLES and LINK_UP_CYCLES."""
    config = env.config
    await rtl.write(regs.CSR_ADAPTER, rtl.adapter_id | config.system_size << 8)
    await rtl.write(regs.CSR_PLANES, config.plane_count | config.size["classes"] << 8)
    await rtl.write(regs.CSR_QUIET_CYCLES, quiet)
    await rtl.write(regs.CSR_LINK_UP_CYCLES, LINK_UP_CYCLES)
    for table, index, word in config.table_writes(rtl.adapter_id):
        await rtl.write(regs.TABLE_ADDRESS[table](index), word)


async def offer_from_first_ready(env, record):
    """Offer packets from A to itself, the first one queued so that its first beat enters in the
    first cycle s_axis_tready is high, then at SELF_LOAD for SELF_CYCLES."""
    rtl = env.rtl[0]
    rng = random.Random(f"{env.name}-traffic")
    ports = env.config.ports_used
    rate = SELF_LOAD * LINE_BYTES
    count = 0

    def offer_next():
        nonlocal count
        length = rng.randint(*SELF_SIZES)
        env.offer(env.make_packet(A, A, length, port=count % ports, tclass=rng.randrange(8)))
        count += 1
        return length

    # Wait for the first accepted beat, which the byte count shows one cycle later
    length = offer_next()
    while not rtl.bytes_accepted.value.to_unsigned():
        await RisingEdge(env.dut.clk)
    record["ready"] = env.now - 1
    env.log.info(f"cycle {env.now - 1}: first beat of A accepted")

    # Offer the rest at the load
    when = env.now + length / rate
    stop = env.now + SELF_CYCLES
    while env.now < stop:
        while when <= env.now:
            when += offer_next() / rate
        await ClockCycles(env.dut.clk, 8)
    record["offered"] = count
    env.log.info(f"cycle {env.now}: {count} packets offered from A to itself")


async def traffic_from_first_ready(dut, name, quiet):
    env = PerfEnv(dut, name, system_size=4, seed=f"{name}-fabric", fabric_args=FABRIC_ARGS,
                  max_cycles=80000)
    released = await release_resets(env)
    env.log.info(f"cycle {released}: rst_n released, QUIET_CYCLES {quiet}")
    await cocotb.triggers.gather(*(configure(env, rtl, quiet) for rtl in env.rtl))
    for rtl in env.rtl:
        await rtl.write(regs.CSR_CONTROL, regs.CONTROL_ENABLE)
    enabled = env.now
    env.log.info(f"cycle {enabled}: tables written and both adapters enabled")

    # Note the first packet out of A
    record = {}

    def note_first_output(now):
        if "output" not in record and env.scoreboard.delivered_packets:
            record["output"] = now

    env.cycle_hooks.append(note_first_output)
    traffic = cocotb.start_soon(offer_from_first_ready(env, record))

    # Time STATUS.running of A
    rtl = env.rtl[0]
    while not await rtl.read(regs.CSR_STATUS) & regs.STATUS_RUNNING:
        assert env.now - enabled < quiet + 5000, "STATUS.running of A did not rise"
        await ClockCycles(dut.clk, 16)
    record["running"] = env.now
    env.log.info(f"cycle {env.now}: STATUS.running of A read 1")

    # Run the traffic out and check every packet
    await env.mark_traffic_start()
    await traffic
    drained = await drain(env, 40000, quiet=4000)
    stalls = await rtl.read(regs.REORDER_INTAKE_STALLS)
    problems, counts = await env.finish()
    board = env.scoreboard
    for key, (ident, length, time) in board.lost[:5]:
        env.log.info(f"lost: packet {ident} from {key[1]} port {key[2]} class {key[3]}, "
                     f"{length} bytes, offered at cycle {time - released}")
    relative = {key: record[key] - released for key in ("running", "ready", "output")
                if key in record}
    figures = (f"from rst_n: running {relative.get('running')}, first beat in "
               f"{relative.get('ready')}, first packet out {relative.get('output')}; "
               f"{board.delivered_packets} of {board.offered_packets} packets delivered, "
               f"{len(board.lost)} lost; INTAKE_STALLS {stalls}, RESYNCS {counts[A]['resyncs']}, "
               f"DUPLICATES {counts[A]['duplicates']}, GAP_TIMEOUTS {counts[A]['gap_timeouts']}")
    env.log.info(figures)
    assert drained, f"{board.outstanding()} packets still owed; {figures}"
    assert not problems, f"{problems[0]}; {figures}"


@cocotb.test()
async def first_ready_quiet_100(dut):
    """Core reset, traffic from the first ready cycle with QUIET_CYCLES 100."""
    await traffic_from_first_ready(dut, "first_ready_quiet_100", 100)


@cocotb.test()
async def first_ready_quiet_reset_value(dut):
    """Core reset, traffic from the first ready cycle with QUIET_CYCLES at its reset value."""
    await traffic_from_first_ready(dut, "first_ready_quiet_reset_value", 1700)


@cocotb.test()
async def first_access_after_reset(dut):
    """MC_PORT read, and MC_PORT write and read back, as the first access after a core reset."""
    env = PerfEnv(dut, "first_access_after_reset", system_size=4, max_cycles=200000)
    await release_resets(env)
    rtl = env.rtl[0]

    async def reset(cycles):
        rtl.in_reset = True
        rtl.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        rtl.rst_n.value = 1
        await RisingEdge(dut.clk)
        rtl.in_reset = False

    rows = await first_access_rounds(env, ApbProbe(dut, "a"), reset, SETTLE_CYCLES, PCLK_PERIODS)
    faults = access_faults(rows)
    assert not faults, f"{len(faults)} of {len(rows)} accesses failed, first: {faults[0]}"


async def receiver_counts(env, dest):
    """POISON_DROPS, CRC_ERRORS and GAP_TIMEOUTS of an RTL adapter or a peer."""
    if dest in RTL_IDS:
        rtl = env.rtl[RTL_IDS.index(dest)]
        crc_errors = 0
        for link in range(LINKS):
            crc_errors += await rtl.read(regs.link_counter_address(link, 2))
        return {"poison_drops": await rtl.read(regs.EBUF_POISON_DROPS),
                "crc_errors": crc_errors,
                "gap_timeouts": await rtl.read(regs.REORDER_GAP_TIMEOUTS)}
    counters = env.peers[dest].counters
    return {name: counters[name] for name in ("poison_drops", "gap_timeouts")}


@cocotb.test()
async def poisoned_cell_full(dut):
    """A cell poisoned for an uncorrectable ingress word carries the CRC-32 of its bytes, and B
    and a peer discard its packet by the poison."""
    env = PerfEnv(dut, "poisoned_cell_full", system_size=4, seed="poisoned-cell-full-fabric",
                  max_cycles=60000)
    await env.bring_up()
    await env.mark_traffic_start()
    poisoned = watch_poisoned(env.fabric, A)
    rtl = env.rtl[0]
    faults = []
    victims = set()
    for dest in (B, PEER):
        # Open the stream's context with two packets, so that a lost cell leaves a gap
        for _ in range(2):
            env.offer(env.make_packet(A, dest, 1000, port=1, tclass=2))
        assert await drain(env, 8000), f"warm-up packets to {dest} not delivered"

        # Inject, then send the victim and four packets behind it in the same stream
        ecc_before = await rtl.read(regs.IBUF_ECC_UNCORRECTABLE)
        before = await receiver_counts(env, dest)
        seen = len(poisoned)
        await rtl.write(regs.CSR_INJECT, regs.inject_word(regs.INJECT_IBUF_DATA, 1))
        victim = env.make_packet(A, dest, VICTIM_BYTES, port=1, tclass=2)
        env.offer(victim)
        victims.add(victim.ident)
        for index in range(4):
            env.offer(env.make_packet(A, dest, 300 + 100 * index, port=1, tclass=2))
        drained = await drain(env, 12000, quiet=3000)
        env.collect_peers()

        # Compare the cell on the link and the counters at both ends
        ecc = await rtl.read(regs.IBUF_ECC_UNCORRECTABLE) - ecc_before
        after = await receiver_counts(env, dest)
        moved = {name: after[name] - before[name] for name in after}
        cells = poisoned[seen:]
        env.log.info(f"cycle {env.now}: toward {dest}, poisoned cells {cells}, "
                     f"ECC_UNCORRECTABLE +{ecc}, receiver {moved}")
        faults += poisoned_faults(dest, drained, env.scoreboard.outstanding(), cells, ecc, moved)

    # Only the two victims may be missing
    problems, _ = await env.finish(expected=("ibuf_ecc_uncorrectable", "poison_drops"),
                                   audited=True)
    lost = {ident for _, (ident, _, _) in env.scoreboard.lost}
    if lost != victims:
        faults.append(f"packets {sorted(lost)} lost, the victims {sorted(victims)} expected")
    faults += problems
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


async def steady_offers(env, stop, counts):
    """Offer packets from A, B and peer 2 to the other adapters until stop is set, and count them
    by source."""
    rng = random.Random(f"{env.name}-traffic")
    adapters = range(env.config.system_size)
    index = 0
    while not stop[0]:
        for source in (A, B, PEER):
            dest = rng.choice([adapter for adapter in adapters if adapter != source])
            env.offer(env.make_packet(source, dest, rng.randint(*STEADY_SIZES),
                                      port=index % env.config.ports_used,
                                      tclass=rng.randrange(8)))
            counts[source] += 1
        index += 1
        await ClockCycles(env.dut.clk, STEADY_GAP)


@cocotb.test()
async def apb_reset_in_unit_access_full(dut):
    """APB resets of A that cut a read of RX_PACKETS_LO or a write of CLASS_WEIGHT in
    mid-traffic, at the pclk period and timing of every seed: each register, SESSION and the
    traffic stay correct."""
    env = PerfEnv(dut, "apb_reset_in_unit_access_full", system_size=4, max_cycles=200000)
    await env.bring_up()
    rtl = env.rtl[0]
    await env.mark_traffic_start()
    offered = collections.Counter()
    stop = [False]
    traffic = cocotb.start_soon(steady_offers(env, stop, offered))
    await ClockCycles(dut.clk, 1000)

    # Cut the accesses and check the registers after every reset
    expected = expected_registers(env.config, rtl.adapter_id, ALL_LINKS, FAST_TIMERS)
    rounds = ApbResetRounds(env, ApbProbe(dut, "a"), rtl.presetn, expected, lambda: offered[A])
    faults = await rounds.run(table_registers(env.config, rtl.adapter_id))
    await env.set_pclk(PCLK_PS)

    # Every packet must arrive
    stop[0] = True
    await traffic
    drained = await drain(env, 40000, quiet=4000)
    problems, _ = await env.finish()
    assert drained, f"{env.scoreboard.outstanding()} packets still owed"
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"

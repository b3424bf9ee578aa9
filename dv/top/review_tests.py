"""Top-level tests of the shaper charge review cases"""

import collections
import itertools
import math

import cocotb

import afa_regs as regs
from credit_tests import PacedLoad, drain_and_check
from feature_tests import FeatureEnv
from pair_env import RTL_IDS
from port_throughput import Stream, line_bytes, shaper_rate

A, B = RTL_IDS
PEER = 2
FAR_PEER = 3
BEAT_BYTES = 256

# Packets one byte longer than two 64-byte units past a beat, so each takes two beats
ODD_LENGTH = 257
ODD_CLASS = 2
ODD_SOURCES = (A, PEER, FAR_PEER)

# Offered load as a share of the reduced build's line rate, above what m_axis carries at half
# tready and low enough that the backlog at the sources stays below DEPTH_LIMIT
ODD_LOAD = 0.9
OUTPUT_TARGET = 0.99
OUTPUT_WARMUP = 4000
OUTPUT_WINDOW = 12000
OUTPUT_PROGRESS = 3000
OCCUPANCY_POLL = 400


class OutputEnv(FeatureEnv):
    """Pair environment with some ports of B shaped at rates of their own."""

    def __init__(self, dut, name, rates, **args):
        super().__init__(dut, name, **args)
        self.shaped = dict(rates)

    async def configure(self, rtl):
        await super().configure(rtl)
        if rtl.adapter_id == B:
            for port, rate in self.shaped.items():
                await rtl.write(regs.shaper_address(port), rate)


class OutputMeter:
    """Counts B's output bytes per port and the cycles in which m_axis_tready is high."""

    def __init__(self, env):
        self.rtl = env.rtl_of(B)
        self.bus = self.rtl.sink.bus
        self.bytes = collections.Counter()
        self.ready_cycles = 0
        env.cycle_hooks.append(self.on_cycle)

    def on_cycle(self, now):
        if not self.rtl.m_tready.value:
            return
        self.ready_cycles += 1
        if not self.rtl.m_tvalid.value:
            return
        port = self.bus.tuser.value.to_unsigned() >> 1 & 0x1F
        self.bytes[port] += self.bus.tkeep.value.to_unsigned().bit_count()

    def mark(self):
        return self.ready_cycles, dict(self.bytes)


def output_limit(ready_cycles, length):
    """Bytes that m_axis can carry in `ready_cycles` cycles of tready with packets of `length`
    bytes, one packet a beat."""
    return ready_cycles / math.ceil(length / BEAT_BYTES) * length


async def occupancy_watch(env, samples, running):
    rtl_b = env.rtl_of(B)
    while running():
        samples.append(await rtl_b.read(regs.EBUF_FREE_BUFFERS))
        await env.cycles(OCCUPANCY_POLL)


async def odd_packets_through_output(dut, name, ports, seed):
    """Offer 257-byte packets from three sources to `ports` of B, which share m_axis at half
    tready, and check that the ports together carry what m_axis can, in equal shares."""
    line = line_bytes()
    rates = {port: shaper_rate(line / len(ports)) for port in ports}
    env = OutputEnv(dut, name, rates, max_cycles=OUTPUT_WARMUP + OUTPUT_WINDOW + 40000)
    await env.bring_up()
    depth = await env.rtl_of(A).read(regs.IBUF_DEPTH_LIMIT)
    for peer in env.peers.values():
        peer.depth_limit = depth
    threshold = await env.rtl_of(B).read(regs.EBUF_PORT_THRESHOLD)
    free_at_start = await env.rtl_of(B).read(regs.EBUF_FREE_BUFFERS)

    # Start every reorder context with one packet first. The first cells of a context wait for
    # SKEW_HOLD after reset, and at the full load their two cells a packet fill the reduced
    # egress buffer in that time.
    for port in ports:
        for source in ODD_SOURCES:
            env.offer(env.packet(source, B, ODD_LENGTH, port=port, tclass=ODD_CLASS,
                                 seed=f"{seed}-prime-{port}-{source}"))
    assert await env.wait_idle(4000), "priming packets not delivered"

    # Hold m_axis_tready of B low every other cycle
    env.rtl_of(B).sink.set_pause_generator(itertools.cycle([False, True]))
    meter = OutputMeter(env)
    share = ODD_LOAD * line / len(ports) / len(ODD_SOURCES)
    loads = []
    for port in ports:
        streams = [Stream(source, ODD_CLASS, ODD_LENGTH, share) for source in ODD_SOURCES]
        load = PacedLoad(env, port, streams, f"{seed}-{port}")
        loads.append(load)
        cocotb.start_soon(load.run())
    env.log.info(f"ports {ports} of B at SHAPER_RATE {rates}, {len(ODD_SOURCES)} sources each "
                 f"offering {share:.2f} bytes a cycle of {ODD_LENGTH}-byte packets, tready at half")

    # Measure the window after the warm-up
    await env.cycles(OUTPUT_WARMUP)
    samples = []
    watch = cocotb.start_soon(occupancy_watch(env, samples, lambda: loads[0].running))
    start_ready, start_bytes = meter.mark()
    start = env.now
    while env.now < start + OUTPUT_WINDOW:
        await env.cycles(min(OUTPUT_PROGRESS, start + OUTPUT_WINDOW - env.now))
        moved = sum(meter.bytes[port] - start_bytes.get(port, 0) for port in ports)
        env.log.info(f"cycle {env.now}: {moved:,} bytes out of ports {ports} since cycle {start}")
    end_ready, end_bytes = meter.mark()
    for load in loads:
        load.running = False
    await watch

    # Compare the output with what m_axis can carry at the tready seen
    cycles = env.now - start
    limit = output_limit(end_ready - start_ready, ODD_LENGTH)
    moved = {port: end_bytes.get(port, 0) - start_bytes.get(port, 0) for port in ports}
    total = sum(moved.values())
    offered = sum(load.bytes for load in loads)
    occupancy = free_at_start - min(samples)
    env.log.info(f"{total:,} bytes in {cycles:,} cycles ({total / cycles:.2f} a cycle) against "
                 f"an m_axis limit of {limit / cycles:.2f} with tready in "
                 f"{end_ready - start_ready:,} cycles, {offered:,} bytes offered in all; "
                 f"per port {moved}")
    env.log.info(f"egress occupancy up to {occupancy} buffers, PORT_THRESHOLD {threshold}")
    problems = []
    if total < OUTPUT_TARGET * limit:
        problems.append(f"ports {ports} carried {total / limit:.3f} of the m_axis limit "
                        f"({total / cycles:.2f} of {limit / cycles:.2f} bytes a cycle), "
                        f"{OUTPUT_TARGET} required")
    if total > limit + ODD_LENGTH:
        problems.append(f"ports {ports} carried {total:,} bytes, above the m_axis limit "
                        f"{limit:,.0f}")
    for port in ports:
        if moved[port] < OUTPUT_TARGET * total / len(ports):
            problems.append(f"port {port} carried {moved[port]:,} of {total:,} bytes, below an "
                            f"equal share")
    await drain_and_check(env, problems)


@cocotb.test()
async def odd_packets_one_port(dut):
    """257-byte packets toward one port of B shaped at the line rate, with m_axis_tready high
    every other cycle. m_axis carries one packet a beat, so the port carries 128.5 bytes a cycle
    of tready at most, 64.25 here, below the line rate. port_full holds the shaper back, and the
    port carries at least 0.99 of that limit with every packet delivered and nothing dropped."""
    await odd_packets_through_output(dut, "odd_packets_one_port", [1], "odd-one-lark")


@cocotb.test()
async def odd_packets_shared_output(dut):
    """The same load split over ports 1 and 2 of B, each shaped at half the line rate. The two
    ports share the m_axis limit of 257-byte packets, each taking at least 0.99 of half of it."""
    await odd_packets_through_output(dut, "odd_packets_shared_output", [1, 2], "odd-shared-finch")

"""Unit tests of afa_pkt_in against the ingress reference model."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from pkt_in_env import IngressEnv, packet_beats

# Pipeline budget from a beat at s_axis to its cell at enq, CRC included
MAX_LATENCY = 8


def payload(rng, length):
    return bytes(rng.getrandbits(8) for _ in range(length))


async def map_destinations(env, adapters=4, ports=4):
    """Give each (adapter, port) its own aligned group of eight VOQs."""
    for adapter in range(adapters):
        for port in range(ports):
            index = adapter * 32 + port
            await env.map_sysport(index, 8 * (adapter * ports + port) % 128)


def unicast(rng, adapters=4, ports=4):
    return {"adapter": rng.randrange(adapters), "port": rng.randrange(ports),
            "tclass": rng.randrange(8)}


@cocotb.test()
async def test_sizes(dut):
    """Segment each size up to 2,048 bytes, every fifth size and each 256-byte boundary up to
    9,216 bytes, and over-length packets."""
    env = IngressEnv(dut, "sizes")
    await env.start(pack_hold=0)
    await map_destinations(env)
    env.set_running(True)
    await env.wait_cycles(4)
    rng = env.rng

    sizes = list(range(1, 2049)) + list(range(2049, 9217, 5))
    for boundary in range(2304, 9217, 256):
        sizes += [boundary - 1, boundary, boundary + 1]
    sizes += [9216, 9217, 9216 + 255, 9216 + 256, 9216 + 257, 12000, 20000]
    rng.shuffle(sizes)
    dut._log.info("sending %d packets, sizes 1 to %d bytes", len(sizes), max(sizes))
    for count, size in enumerate(sizes):
        sideband = unicast(rng) if rng.random() < 0.8 else {
            "mcast": True, "mc_group": rng.randrange(64), "tclass": rng.randrange(8),
            "port": rng.randrange(4)}
        env.send(packet_beats(payload(rng, size), **sideband), gap=rng.choice([0, 0, 1, 3]))
        if count % 1000 == 999:
            await env.drain(extra=0)
            dut._log.info("  %d packets sent", count + 1)
    await env.drain()
    await env.check(dut._log)

    expected, _ = env.expected()
    latency = [seen.cycle - want.cycle for want, seen in zip(expected, env.seen)]
    dut._log.info("beat to enq latency %d to %d cycles", min(latency), max(latency))
    assert max(latency) <= MAX_LATENCY, f"cell left {max(latency)} cycles after its beat"


@cocotb.test()
async def test_packing_hold(dut):
    """Pack small packets to one VOQ under each hold setting and random gaps."""
    env = IngressEnv(dut, "packing")
    await env.start(pack_hold=2)
    await map_destinations(env, adapters=2, ports=2)
    env.set_running(True)
    rng = env.rng
    for hold in (2, 1, 3, 0, 7):
        env.set_pack_hold(hold)
        await env.wait_cycles(2)
        dut._log.info("pack hold %d cycles", hold)
        for _ in range(300):
            size = rng.choice([1, 2, 17, 64, 65, 100, 128, 191, 192, 193, 250,
                               rng.randrange(1, 193)])
            sideband = unicast(rng, adapters=2, ports=2)
            if rng.random() < 0.7:
                sideband.update(adapter=0, port=1, tclass=3)
            if rng.random() < 0.05:
                sideband = {"mcast": True, "mc_group": 5, "tclass": 3, "port": 1}
            beats = packet_beats(payload(rng, size), **sideband)
            if rng.random() < 0.05:
                beats[-1].abort = True
            env.send(beats, gap=rng.choice([0, 0, 0, 1, 1, 2, 3, 4, 8]))
        await env.drain()
    await env.check(dut._log)


@cocotb.test()
async def test_abort(dut):
    """Poison the last cell of aborted packets and never pack them."""
    env = IngressEnv(dut, "abort")
    await env.start()
    await map_destinations(env)
    env.set_running(True)
    rng = env.rng
    for _ in range(200):
        size = rng.choice([40, 100, 256, 300, 1000, 5000, 9216, 9300])
        beats = packet_beats(payload(rng, size), **unicast(rng, adapters=1, ports=1))
        beats[-1].abort = rng.random() < 0.5
        env.send(beats, gap=rng.choice([0, 1]))
    await env.drain()
    await env.check(dut._log)


@cocotb.test()
async def test_admission_drops(dut):
    """Drop whole packets for unmapped ports, full VOQs and a low free pool."""
    env = IngressEnv(dut, "admission")
    await env.start()
    await map_destinations(env, adapters=2, ports=2)
    await env.map_sysport(1 * 32 + 1, 0x40, valid=False)
    env.set_running(True)
    rng = env.rng
    env.full_voqs = {(False, 8 + 2), (False, 24 + 5), (True, 6)}
    for phase in range(6):
        low = phase % 2 == 1
        env.set_free_low(low)
        dut._log.info("phase %d, free_low %d", phase, int(low))
        await env.wait_cycles(8)
        for _ in range(60):
            size = rng.choice([30, 200, 700, 3000])
            sideband = {"adapter": rng.randrange(3), "port": rng.randrange(3),
                        "tclass": rng.randrange(8)}
            if rng.random() < 0.1:
                sideband = {"adapter": 20, "port": 0, "tclass": 0}
            if rng.random() < 0.1:
                sideband = {"mcast": True, "mc_group": 9, "tclass": rng.choice([6, 1]),
                            "port": 0}
            env.send(packet_beats(payload(rng, size), **sideband), gap=rng.choice([0, 2]))
        await env.drain(extra=10)
    await env.check(dut._log)


@cocotb.test()
async def test_table_under_traffic(dut):
    """Rewrite the system-port table and class map while single-beat packets arrive."""
    env = IngressEnv(dut, "table")
    await env.start(pack_hold=0)
    env.set_running(True)
    rng = env.rng

    dut._log.info("check the table reads back cleared after reset")
    for index in (0, 1, 17, 255, 511):
        value = await env.reg_read(0x1000 + index)
        assert value == 0, f"sysport {index} reads 0x{value:x} after reset"

    dut._log.info("write and read entries while lookups take the RAM")
    env.idle(10)
    for _ in range(400):
        env.send(packet_beats(payload(rng, 64), adapter=0, port=rng.randrange(2), tclass=0))
    written = {}
    for index in rng.sample(range(512), 40):
        value = (rng.randrange(2) << 11) | rng.randrange(2048)
        await env.reg_write(0x1000 + index, value)
        written[index] = value
    for index, value in written.items():
        read = await env.reg_read(0x1000 + index)
        assert read == value, f"sysport {index}: wrote 0x{value:x}, read 0x{read:x}"
    await env.drain()
    env.accepted.clear()
    env.seen.clear()

    dut._log.info("apply a class map and send traffic")
    for index, value in written.items():
        env.config.sysport_table[index] = (bool(value >> 11), value & 0x7FF)
    await map_destinations(env, adapters=1, ports=2)
    class_map = [rng.randrange(8) for _ in range(8)]
    await env.set_class_map(class_map)
    read = await env.reg_read(0x000)
    assert read == sum(offset << (3 * tclass) for tclass, offset in enumerate(class_map))
    base_counters = await env.read_counters()
    for _ in range(200):
        env.send(packet_beats(payload(rng, rng.choice([50, 300])),
                              adapter=rng.randrange(2), port=rng.randrange(4),
                              tclass=rng.randrange(8)), gap=rng.choice([0, 1]))
    await env.drain()
    failures, counters = env.compare_cells(dut._log)
    values = await env.read_counters()
    for name, value in values.items():
        if value - base_counters[name] != getattr(counters, name):
            failures.append(f"counter {name}: expected {getattr(counters, name)} more, read "
                            f"{value - base_counters[name]} more")
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_reset_and_running(dut):
    """Hold tready low in reset, while not running or while the buffer is not ready."""
    env = IngressEnv(dut, "reset")
    await env.start()
    await map_destinations(env, adapters=1, ports=1)
    await RisingEdge(dut.clk)
    assert not dut.s_axis_tready.value, "tready high before running"
    env.set_running(True)
    await env.wait_cycles(3)
    assert dut.s_axis_tready.value, "tready low while running"
    env.set_running(False)
    await env.wait_cycles(3)
    assert not dut.s_axis_tready.value, "tready high after running fell"
    env.set_running(True)
    dut.enq_ready.value = 0
    await env.wait_cycles(3)
    assert not dut.s_axis_tready.value, "tready high while the buffer is not ready"
    dut.enq_ready.value = 1
    await env.wait_cycles(3)
    assert dut.s_axis_tready.value, "tready low once the buffer is ready again"

    dut._log.info("core reset clears the table")
    dut.rst_n.value = 0
    await env.wait_cycles(1)
    assert not dut.s_axis_tready.value, "tready high in reset"
    await env.wait_cycles(3)
    dut.rst_n.value = 1
    value = await env.reg_read(0x1000)
    assert value == 0, f"sysport 0 reads 0x{value:x} after a core reset"


@cocotb.test()
async def test_core_reset_in_traffic(dut):
    """Reset the core in mid-traffic, then check the first cycle after and the traffic after."""
    env = IngressEnv(dut, "core_reset")
    await env.start()
    rng = env.rng
    await map_destinations(env)
    env.set_running(True)
    for round_index in range(3):
        for _ in range(60):
            size = rng.choice([20, 100, 700, 3000, 9216])
            env.send(packet_beats(payload(rng, size), **unicast(rng)), gap=rng.choice([0, 1]))
        await env.wait_cycles(rng.randrange(50, 400))
        dut._log.info("core reset %d in mid-traffic", round_index)
        await env.core_reset(4)

        await ReadOnly()
        assert not dut.s_axis_tready.value, "tready high in the first cycle after reset"
        assert await env.reg_read(0x1000 + 5) == 0, "table entry survived the reset"
        assert await env.reg_read(0x000) == 0xFAC688, "class map not back to identity"
        counters = await env.read_counters()
        assert not any(counters.values()), f"counters not cleared: {counters}"

        dut._log.info("  traffic after the reset")
        await map_destinations(env)
        for _ in range(60):
            size = rng.choice([20, 100, 700, 3000])
            env.send(packet_beats(payload(rng, size), **unicast(rng)), gap=rng.choice([0, 1]))
        await env.drain()
        await env.check(dut._log)


@cocotb.test()
async def test_class_count(dut):
    """Drop and count packets whose class is at or above the class count, before the class map."""
    env = IngressEnv(dut, "class_count")
    await env.start()
    await map_destinations(env, adapters=2, ports=2)
    await env.set_class_map([3, 2, 1, 0, 7, 6, 5, 4])
    env.set_running(True)
    rng = env.rng
    for count in (8, 4, 1, 2, 0, 3, 15):
        env.set_class_count(count)
        await env.wait_cycles(2)
        dut._log.info("class count %d", count)
        for _ in range(80):
            sideband = unicast(rng, adapters=2, ports=2)
            if rng.random() < 0.15:
                sideband = {"mcast": True, "mc_group": 3, "tclass": rng.randrange(8), "port": 0}
            if rng.random() < 0.05:
                sideband = {"adapter": 9, "port": 0, "tclass": rng.randrange(8)}
            size = rng.choice([60, 150, 256, 700, 2500])
            env.send(packet_beats(payload(rng, size), **sideband), gap=rng.choice([0, 0, 1, 2]))
        await env.drain(extra=10)
    await env.check(dut._log)
    _, counters = env.expected()
    assert counters.drop_class > 100 and counters.drop_unmapped > 0, \
        f"too few refused packets to check the order of the counts: {counters}"


@cocotb.test()
async def test_aged_destination(dut):
    """Drop and count unicast packets for a destination the scheduler reports aged out."""
    env = IngressEnv(dut, "aged")
    await env.start()
    await map_destinations(env, adapters=4, ports=2)
    env.set_running(True)
    rng = env.rng
    gone = 2

    def burst(count):
        for _ in range(count):
            sideband = unicast(rng, adapters=4, ports=2)
            if rng.random() < 0.3:
                sideband["adapter"] = gone
            if rng.random() < 0.1:
                sideband = {"mcast": True, "mc_group": 1, "tclass": rng.randrange(8), "port": 0}
            size = rng.choice([40, 180, 256, 900, 4000])
            env.send(packet_beats(payload(rng, size), **sideband), gap=rng.choice([0, 1]))

    dut._log.info("traffic with every destination admitted")
    burst(60)
    await env.drain(extra=10)

    env.mark_aged({gone})
    dut._log.info("adapter %d aged out at cycle %d, traffic", gone, env.cycle)
    burst(80)
    await env.drain(extra=10)

    dut._log.info("adapter %d back at cycle %d", gone, env.cycle)
    env.mark_aged(set())
    burst(40)
    await env.drain()
    await env.check(dut._log)
    _, counters = env.expected()
    assert counters.drop_aged > 10, f"too few packets for the aged destination: {counters}"


@cocotb.test()
async def test_running_falls_in_packet(dut):
    """A packet in progress when running falls is taken whole, the next waits for running."""
    env = IngressEnv(dut, "running_falls")
    await env.start()
    await map_destinations(env, adapters=2, ports=2)
    env.set_running(True)
    rng = env.rng
    sizes = [2000, 9216, 300, 5000, 700]
    for round_index, size in enumerate(sizes):
        beats = packet_beats(payload(rng, size), **unicast(rng, adapters=2, ports=2))
        follower = packet_beats(payload(rng, 600), **unicast(rng, adapters=2, ports=2))
        env.send(beats)
        env.send(follower)
        start = len(env.accepted)
        stop_after = rng.randrange(1, len(beats)) if len(beats) > 1 else 0
        while len(env.accepted) - start < stop_after:
            await RisingEdge(dut.clk)
        env.set_running(False)
        dut._log.info("round %d: running cleared after %d of %d beats", round_index,
                      stop_after, len(beats))
        await env.wait_cycles(len(beats) + 20)
        taken = len(env.accepted) - start
        assert taken == len(beats), \
            f"round {round_index}: {taken} beats taken after running fell, {len(beats)} expected"
        assert not dut.s_axis_tready.value, "tready high after the packet ended"
        env.set_running(True)
        await env.drain(extra=10)
        assert len(env.accepted) - start == len(beats) + len(follower), \
            f"round {round_index}: the next packet was not taken once running rose"
    await env.check(dut._log)


def lead_packets(rng, cells):
    """Packets of exactly the given cells, none of which packs with another."""
    packets = []
    while cells:
        beats = min(cells, rng.choice([1, 1, 2, 3, 5, 8]))
        size = 256 * beats - rng.randrange(0, 56)
        if beats == 1 and rng.random() < 0.5:
            size = rng.randrange(1, 193)
        packets.append((size, {"adapter": len(packets) % 2, "port": 2, "tclass": 5}))
        cells -= beats
    return packets


@cocotb.test()
async def test_reserve_counts_cells(dut):
    """Refuse a packet when the free buffers less every cell of the earlier packets are below
    RESERVE, while some of those cells are still on their way to the buffer."""
    env = IngressEnv(dut, "reserve_count")
    await env.start(pack_hold=0)
    await map_destinations(env)
    env.set_running(True)
    await env.wait_cycles(4)
    rng = env.rng
    reserve = 43
    rounds = 120

    for hold in (0, 2, 15):
        env.set_pack_hold(hold)
        dut._log.info("pack hold %d: %d rounds from a pool near RESERVE %d", hold, rounds, reserve)
        for round_index in range(rounds):
            # Start every round with no cell on its way
            await env.drain(extra=30)
            margin = rng.randrange(-1, 13)
            env.set_pool(reserve + margin, reserve)

            # Aim the earlier cells at the margin or one past it, or send a random burst
            if round_index % 2 == 0:
                packets = lead_packets(rng, max(0, margin + rng.choice([0, 1])))
                packets.append((rng.choice([9216, 9216, 1000, 100]),
                                {"adapter": 3, "port": 2, "tclass": 5}))
            else:
                packets = []
                for _ in range(rng.randrange(2, 7)):
                    size = rng.choice([rng.randrange(1, 193), rng.randrange(1, 193),
                                       rng.randrange(193, 2049), 9216])
                    packets.append((size, {"adapter": rng.randrange(2), "port": 1,
                                           "tclass": 3}))
            for size, sideband in packets:
                env.send(packet_beats(payload(rng, size), **sideband),
                         gap=rng.choice([0, 0, 0, 0, 1, 2, 3]))
    await env.drain(extra=30)
    await env.check(dut._log)

    # Show that the rounds decided packets at the bound with earlier cells on their way
    tally = {"admitted at RESERVE": 0, "refused one below": 0}
    most = 0
    for cycle, left, started in env.reserve_log:
        on_way = sum(1 for cell in env.seen[:started] if cell.cycle > cycle)
        most = max(most, on_way)
        if on_way and left == 0:
            tally["admitted at RESERVE"] += 1
        if on_way and left == -1:
            tally["refused one below"] += 1
    dut._log.info("%d reserve decisions, %s with earlier cells still to reach enq, at most %d of "
                  "them", len(env.reserve_log), tally, most)
    for name, count in tally.items():
        assert count >= 20, f"only {count} packets {name} with earlier cells on their way"

"""Multicast throughput of the ingress scheduler, run on the full-size build."""

import cocotb

from isched_env import IschedEnv, LinkModel, check_counters, check_multicast_delivered


async def measure_rate(dut, name, classes, cells=None, units=None, offered=3600, window=2400):
    """Offer multicast flows hashed over every link at one cell a cycle and measure the rate.
    Packet lengths are drawn in whole cells, or in 64-byte units when units is given."""
    env = IschedEnv(dut, name)
    links = int(dut.link_count.value)
    env.bucket_link = [b % links for b in range(64)]
    env.links = LinkModel(links)
    await env.start()
    rng = env.rng
    packets = []
    while sum(p.cells for p in packets) < offered:
        length = rng.randint(*units) if units else 4 * rng.randint(*cells)
        packets.append(env.add_packet(rng.choice(classes), length, mcast=True,
                                      group=rng.randrange(256)))
    sizes = f"{units[0]} to {units[1]} units" if units else f"{cells[0]} to {cells[1]} cells"
    env.log.info(f"{len(packets)} multicast packets of {sizes} in classes {classes}, {links} "
                 f"links, 17 cycles a full cell on a link")

    # Measure while the ingress still offers a cell every cycle
    start = env.cycle + 400
    end = start + window
    await env.wait_until(lambda: env.cycle >= end, window + 1600, "measurement window")
    assert env.ingress, "offered load ran out inside the window"
    sent = sum(1 for cells in env.mc_sent.values() for cycle, *_ in cells if start <= cycle < end)
    rate = sent / (end - start)
    busy = sum(1 for count in env.links.cells_sent if count)
    env.log.info(f"multicast rate {rate:.3f} cells a cycle over cycles {start} to {end}, "
                 f"{busy} links used")
    assert rate >= 0.9, f"multicast rate {rate:.3f} cells a cycle, below 0.9"
    assert busy == links, f"only {busy} of {links} links carried multicast"

    await env.wait_until(lambda: env.idle() and all(not q for q in env.queues.values()),
                         max(8000, offered), "multicast backlog to drain")
    await env.wait_cycles(50)
    check_multicast_delivered(env, packets)
    assert not env.mc_freed, f"{len(env.mc_freed)} multicast cells freed with every link up"
    env.check()
    await check_counters(env)


@cocotb.test()
async def multicast_rate_all_links(dut):
    """Flows of every class hashed over every link, packets of one to four cells."""
    await measure_rate(dut, "multicast-rate-all-links", list(range(8)), (1, 4))


@cocotb.test()
async def multicast_rate_one_class(dut):
    """Flows of one class hashed over every link, so a single class queue feeds every link."""
    await measure_rate(dut, "multicast-rate-one-class", [3], (1, 4))


@cocotb.test()
async def multicast_rate_mixed_sizes(dut):
    """Flows of every class hashed over every link, packets of 200 to 9,216 bytes (4 to 144
    units of 64 bytes), so one link's queue often holds several packets of 36 cells."""
    await measure_rate(dut, "multicast-rate-mixed-sizes", list(range(8)), units=(4, 144),
                       offered=12000, window=8000)

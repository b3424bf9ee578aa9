"""Multicast throughput of the ingress scheduler, run on the full-size build."""

import cocotb

from isched_env import IschedEnv, LinkModel, check_counters, check_multicast_delivered


async def measure_rate(dut, name, classes, cells):
    """Offer multicast flows hashed over every link at one cell a cycle and measure the rate."""
    env = IschedEnv(dut, name)
    links = int(dut.link_count.value)
    env.bucket_link = [b % links for b in range(64)]
    env.links = LinkModel(links)
    await env.start()
    rng = env.rng
    packets = []
    while sum(p.cells for p in packets) < 3600:
        packets.append(env.add_packet(rng.choice(classes), 4 * rng.randint(*cells), mcast=True,
                                      group=rng.randrange(256)))
    env.log.info(f"{len(packets)} multicast packets of {cells[0]} to {cells[1]} cells in classes "
                 f"{classes}, {links} links, 17 cycles a full cell on a link")

    # Measure while the ingress still offers a cell every cycle
    start = env.cycle + 400
    end = start + 2400
    await env.wait_until(lambda: env.cycle >= end, 4000, "measurement window")
    assert env.ingress, "offered load ran out inside the window"
    sent = sum(1 for cells in env.mc_sent.values() for cycle, *_ in cells if start <= cycle < end)
    rate = sent / (end - start)
    busy = sum(1 for count in env.links.cells_sent if count)
    env.log.info(f"multicast rate {rate:.3f} cells a cycle over cycles {start} to {end}, "
                 f"{busy} links used")
    assert rate >= 0.9, f"multicast rate {rate:.3f} cells a cycle, below 0.9"
    assert busy == links, f"only {busy} of {links} links carried multicast"

    await env.wait_until(lambda: env.idle() and all(not q for q in env.queues.values()), 8000,
                         "multicast backlog to drain")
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

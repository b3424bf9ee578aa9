"""Top-level tests of data under control load"""

import collections
import random

import cocotb

import afa_regs as regs
from pair_env import LINKS, RTL_IDS, PairEnv
from cell_codec import CELL_CREDIT, CELL_STATUS, CELL_UNICAST

A, B = RTL_IDS
SYSTEM_SIZE = 16
PEERS = tuple(range(2, SYSTEM_SIZE))
CLASSES = 4
PACKET_BYTES = 200

# Gap timeout far above the fabric model's path skew of about 50 cycles
CONTROL_GAP = 200
CONTROL_TIMERS = {regs.CSR_GAP_TIMEOUT: CONTROL_GAP}

# Every peer repeats its status toward A every 16 cycles, 0.875 status cells a cycle in all,
# more than A's status intake takes. With the data below the links of A stay below 0.9 of
# their word rate.
STATUS_REPEAT = 16
LOAD_CYCLES = 12000
PACKET_GAP = 80

# Status cells that must reach A's links over the load, half the repeated ones
STATUS_FLOOR = LOAD_CYCLES * len(PEERS) // STATUS_REPEAT // 2


class XoffRecord:
    """Running count of the cycles in which one RTL adapter held each of its links in XOFF."""

    def __init__(self, env, adapter):
        self.ports = [env.fabric.ports[(adapter, link)] for link in range(LINKS)]
        self.origin = env.now
        self.totals = [[0] for _ in range(LINKS + 1)]
        env.cycle_hooks.append(self.sample)

    def sample(self, now):
        held = 0
        for link, port in enumerate(self.ports):
            total = self.totals[link]
            total.append(total[-1] + port.adapter_xoff)
            held |= port.adapter_xoff
        self.totals[LINKS].append(self.totals[LINKS][-1] + held)

    def held(self, link, begin, end):
        """Cycles from begin to end in which the link, or with None any link, was in XOFF."""
        total = self.totals[LINKS if link is None else link]
        end = min(max(end - self.origin, 0), len(total) - 1)
        begin = min(max(begin - self.origin, 0), end)
        return total[end] - total[begin]


def late_cells(fabric, dest):
    """Unicast cells into dest by how long after a later cell of their stream they reached
    their link, latest first."""
    arrivals = collections.defaultdict(dict)
    for (cell_type, source, address, tclass, seq), paths in fabric.paths.items():
        if cell_type != CELL_UNICAST or address != dest:
            continue
        for path in paths:
            for adapter, link, time in path.downlinks:
                if adapter == dest:
                    arrivals[(source, tclass)][seq] = (time, link, path)
    late = []
    for stream, by_seq in arrivals.items():
        earliest_later = None
        for seq in sorted(by_seq, reverse=True):
            time, link, path = by_seq[seq]
            if earliest_later is not None and time > earliest_later[0]:
                late.append((time - earliest_later[0], stream, seq, link, path, earliest_later))
            if earliest_later is None or time < earliest_later[0]:
                earliest_later = (time, link)
    return sorted(late, key=lambda item: item[0], reverse=True)


async def open_contexts(env, name):
    """Send one packet on every stream, so that no context holds its first cells for SKEW_HOLD
    under load."""
    for source in PEERS + (B,):
        for tclass in range(CLASSES):
            env.offer(env.packet(source, A, PACKET_BYTES, tclass=tclass,
                                 seed=f"{name}-open-{source}-{tclass}"))
    for dest in PEERS:
        for tclass in range(CLASSES):
            env.offer(env.packet(A, dest, PACKET_BYTES, tclass=tclass,
                                 seed=f"{name}-open-a{dest}-{tclass}"))
    assert await env.wait_idle(10000), "the first packet of every stream was not delivered"
    env.log.info(f"{name}: every context open at cycle {env.now}")


@cocotb.test()
async def data_behind_status_load(dut):
    """The peers send A more status cells than its status intake takes, beside data from every
    peer and B. Data cells that wait behind them in A's receive path or in the fabric while A
    holds its links in XOFF must all be delivered."""
    name = "data_behind_status_load"
    env = PairEnv(dut, name, system_size=SYSTEM_SIZE, plane_count=2, timers=CONTROL_TIMERS,
                  max_cycles=LOAD_CYCLES + 60000)
    await env.bring_up()
    await open_contexts(env, name)
    env.fabric.record_paths()
    xoff = XoffRecord(env, A)
    control = collections.Counter()

    # Count the control cells that reach A's links
    def count_control(adapter, link, cell, now):
        if adapter == A and cell.cell_type in (CELL_STATUS, CELL_CREDIT):
            control[cell.cell_type] += 1

    env.fabric.rtl_delivery_listeners.append(count_control)

    # Repeat each peer's status toward A, built from its VOQ state as any status is
    def repeat_status(now):
        for peer in PEERS:
            if (now + peer) % STATUS_REPEAT == 0:
                env.peers[peer].send_status(env.config.group_of(A, 0), now)

    env.cycle_hooks.append(repeat_status)

    # Offer packets from every peer and B toward A, and from A toward one peer in turn
    rng = random.Random(f"{name}-traffic")
    origin = env.now
    index = 0
    while env.now - origin < LOAD_CYCLES:
        for source in PEERS + (B,):
            env.offer(env.packet(source, A, PACKET_BYTES, tclass=rng.randrange(CLASSES),
                                 seed=f"{name}-{index}-{source}"))
        dest = PEERS[index % len(PEERS)]
        env.offer(env.packet(A, dest, PACKET_BYTES, tclass=rng.randrange(CLASSES),
                             seed=f"{name}-{index}-a"))
        index += 1
        await env.cycles(PACKET_GAP)
    load_end = env.now
    env.cycle_hooks.remove(repeat_status)
    env.log.info(f"{name}: load ended at cycle {load_end} after {index} rounds, "
                 f"{control[CELL_STATUS]} status and {control[CELL_CREDIT]} credit cells into A")
    await env.wait_idle(30000, quiet=4000)

    # Report how long the latest cells waited and how much of it under A's XOFF
    cycles = load_end - origin
    share = [round(xoff.held(link, origin, load_end) / cycles, 3) for link in range(LINKS)]
    env.log.info(f"{name}: share of the load in which A held each link in XOFF {share}, any "
                 f"link {xoff.held(None, origin, load_end) / cycles:.3f}")
    late = late_cells(env.fabric, A)
    over = sum(1 for item in late if item[0] > CONTROL_GAP)
    env.log.info(f"{name}: {over} cells reached A more than the gap timeout ({CONTROL_GAP}) after "
                 f"a later cell of their stream, largest {[item[0] for item in late[:10]]}")
    for skew, stream, seq, link, path, later in late[:6]:
        arrived = next(time for adapter, _, time in path.downlinks if adapter == A)
        env.log.info(f"cell {seq} of source {stream[0]} class {stream[1]} on link {link}: sent "
                     f"{path.sent}, reached A at {arrived}, {skew} cycles after a later cell on "
                     f"link {later[1]}, link held in XOFF by A for "
                     f"{xoff.held(link, path.sent, arrived)} of those {arrived - path.sent} cycles")

    counts = await env.finish()
    assert control[CELL_STATUS] >= STATUS_FLOOR, \
        f"only {control[CELL_STATUS]} status cells reached A, {STATUS_FLOOR} wanted"
    for counter in ("gap_timeouts", "duplicates"):
        assert counts[A][counter] == 0, f"A counted {counts[A][counter]} {counter}"

"""Top-level tests of age-out admission, enable, class count, plane count and link map rules"""

import collections
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import afa_regs as regs
from pair_env import ALL_LINKS, LINKS, RTL_IDS
from feature_tests import FeatureEnv, packet_units, voq_counts, warm
from cell_codec import (
    CELL_CREDIT, CELL_STATUS, CELL_UNICAST, COUNT_MASK, count_diff, parse_status,
)

A, B = RTL_IDS
PEER = 2
GONE = 3


async def started(dut, name, env_class=FeatureEnv, **args):
    env = env_class(dut, name, **args)
    await env.bring_up()
    return env


async def reach_bit(rtl, adapter):
    """Links whose reachability row names the adapter."""
    links = 0
    for link in range(LINKS):
        row = await rtl.read(regs.reach_row_address(link, adapter // 32))
        links |= (row >> (adapter % 32) & 1) << link
    return links


async def wait_reach(env, rtl, adapter, reachable, limit=4000):
    start = env.now
    while env.now - start < limit:
        links = await reach_bit(rtl, adapter)
        if bool(links) == reachable:
            return env.now
        await env.cycles(32)
    raise AssertionError(f"adapter {adapter} still {'un' if reachable else ''}reachable at "
                         f"adapter {rtl.adapter_id} after {limit} cycles")


# Reset values per build size

@cocotb.test()
async def sized_reset_values(dut):
    """Buffer reserves, FULL_LEVEL, DEPTH_LIMIT and IDLE_BUDGET reset to the reduced values."""
    env = await started(dut, "sized_reset_values")
    for rtl in env.rtl:
        for addr, expected in regs.sized_defaults(env.config.size).items():
            value = await rtl.read(addr)
            env.log.info(f"adapter {rtl.adapter_id} register {addr:#07x} reads {value}, "
                         f"{expected} expected")
            assert value == expected, f"register {addr:#07x} resets to {value}, not {expected}"


# Aged-out destinations

@cocotb.test()
async def age_out_slow_bring_up(dut):
    """Tables written over three age-out times flush nothing, and age-out still runs after."""
    age_out = 2000
    env = FeatureEnv(dut, "age_out_slow_bring_up", max_cycles=40000,
                     timers={regs.CSR_AGE_OUT: age_out})
    writes = len(env.config.table_writes(A))
    env.table_pause = 3 * age_out // writes + 1
    await env.bring_up()
    env.log.info(f"{writes} table writes {env.table_pause} cycles apart, running at cycle "
                 f"{env.now}")
    assert env.now > 3 * age_out, f"bring-up took only {env.now} cycles"

    # Nothing is flushed or refused through bring-up and the first age-out time of running
    rng = random.Random("slow-bring-up")
    for index in range(40):
        source, dest = rng.choice([(A, B), (B, A), (A, PEER), (B, GONE), (PEER, A), (GONE, B)])
        env.offer(env.packet(source, dest, rng.choice([200, 1500, 9216]),
                             port=rng.randrange(env.config.ports_used), tclass=rng.randrange(8),
                             seed=f"slow-bring-up-{index}"))
        await env.cycles(20)
    assert await env.wait_idle(12000), "traffic after the slow bring-up not delivered"
    await env.cycles(age_out * 17 // 16)
    counts = await env.finish()
    for adapter in RTL_IDS:
        env.log.info(f"adapter {adapter}: FLUSHES {counts[adapter]['flushes']}, DROP_AGED "
                     f"{counts[adapter]['drop_aged']}")
        assert counts[adapter]["flushes"] == 0, f"adapter {adapter} flushed during bring-up"

    # A destination removed afterwards still ages out
    rtl = env.rtl[0]
    for link in range(LINKS):
        env.fabric.fail_link(GONE, link)
    lost_at = await wait_reach(env, rtl, GONE, reachable=False)
    await env.cycles(lost_at + age_out * 17 // 16 + 300 - env.now)
    flushes = await rtl.read(regs.ISCHED_FLUSHES)
    groups = sum(1 for dest, _ in env.config.groups_of(A).values() if dest == GONE)
    env.log.info(f"adapter {GONE} lost at cycle {lost_at}, FLUSHES {flushes} for {groups} groups")
    assert flushes == 8 * groups, f"FLUSHES {flushes} after the age-out, {8 * groups} expected"



@cocotb.test()
async def aged_destination_dropped(dut):
    """Packets for an aged-out destination are dropped at admission and counted; the flush
    raises C to E where C is behind."""
    age_out = 3000
    env = await started(dut, "aged_destination_dropped", forfeit=0, max_cycles=40000,
                        timers={regs.CSR_AGE_OUT: age_out})
    rtl = env.rtl[0]
    port, tclass = 1, 5
    voq = env.config.voq_base(GONE, port) + tclass
    reset_free = env.config.size["ibufs"]
    rng = random.Random("aged-destination")

    # Wait for a row to name the destination, then warm its VOQ
    learned_at = await wait_reach(env, rtl, GONE, reachable=True)
    env.log.info(f"adapter {GONE} reachable at A by cycle {learned_at}")
    env.offer(env.packet(A, GONE, 1000, port=port, tclass=tclass, seed="aged-warm"))
    if not await env.wait_idle(8000):
        shown = {k: v for k, v in (await env.counters(rtl)).items() if v}
        env.log.info(f"warm-up stuck: C, Q {await voq_counts(rtl, voq)}, counters {shown}, "
                     f"reach links {await reach_bit(rtl, GONE):#x}")
        raise AssertionError("warm-up packet not delivered")
    await env.cycles(2 * env.config.timers["refresh"])
    credit_before, enqueued = await voq_counts(rtl, voq)
    env.log.info(f"VOQ {voq} holds C {credit_before} Q {enqueued}")

    # Remove the destination and queue two packets behind it before it ages
    for link in range(LINKS):
        env.fabric.fail_link(GONE, link)
    lost_at = await wait_reach(env, rtl, GONE, reachable=False)
    env.log.info(f"adapter {GONE} unreachable at A by cycle {lost_at}")
    for index, length in enumerate((3000, 2000)):
        packet = env.packet(A, GONE, length, port=port, tclass=tclass, seed=f"aged-queued-{index}")
        enqueued += packet_units(packet)
        env.offer(packet, expect_drop=True)

    # Let the destination age out, which flushes the queued packets
    await env.cycles(lost_at + age_out * 17 // 16 + 300 - env.now)
    credit_flushed, dequeued_flushed = await voq_counts(rtl, voq)
    flushes = await rtl.read(regs.ISCHED_FLUSHES)
    free = await rtl.read(regs.IBUF_FREE_BUFFERS)
    before = await env.counters(rtl)
    env.log.info(f"aged at cycle {env.now}: FLUSHES {flushes}, C {credit_flushed} Q "
                 f"{dequeued_flushed}, E {enqueued & COUNT_MASK} from the model, FREE {free}")
    assert flushes >= 1, "no flush after the age-out time"
    assert dequeued_flushed == enqueued & COUNT_MASK, \
        f"Q {dequeued_flushed} after the flush, E {enqueued & COUNT_MASK} from the model"
    expected_credit = enqueued & COUNT_MASK if count_diff(enqueued, credit_before) > 0 \
        else credit_before
    assert credit_flushed == expected_credit, \
        f"C {credit_flushed} after the flush, {credit_before} before it and E " \
        f"{enqueued & COUNT_MASK}, {expected_credit} expected"
    assert free == reset_free, f"FREE_BUFFERS {free} after the flush, {reset_free} expected"

    # Offer packets to the aged destination alone and watch the free count
    dropped = 0
    free_seen = set()
    for index in range(24):
        packet = env.packet(A, GONE, rng.choice([64, 200, 1500, 9216]),
                            port=rng.randrange(env.config.ports_used), tclass=rng.randrange(8),
                            seed=f"aged-drop-{index}")
        env.offer(packet, expect_drop=True)
        dropped += 1
        for _ in range(2):
            free_seen.add(await rtl.read(regs.IBUF_FREE_BUFFERS))
    env.log.info(f"{dropped} packets offered to the aged destination, FREE_BUFFERS seen "
                 f"{sorted(free_seen)}")
    assert free_seen == {reset_free}, f"buffers taken while every packet was refused: {free_seen}"

    # Mix them with traffic to B, which is admitted and delivered
    for index in range(24):
        packet = env.packet(A, GONE, rng.choice([200, 3000]), port=rng.randrange(4),
                            tclass=rng.randrange(8), seed=f"aged-mixed-{index}")
        env.offer(packet, expect_drop=True)
        dropped += 1
        env.offer(env.packet(A, B, rng.choice([300, 2500]), port=rng.randrange(4),
                             tclass=rng.randrange(8), seed=f"aged-other-{index}"))
        await env.cycles(40)
    assert await env.wait_idle(10000), "traffic to B not delivered beside the aged destination"
    after = await env.counters(rtl)
    credit_aged, dequeued_aged = await voq_counts(rtl, voq)
    counted = after["drop_aged"] - before["drop_aged"]
    env.log.info(f"DROP_AGED counted {counted} of {dropped}, FLUSHES {after['flushes']}, "
                 f"FREE_BUFFERS {after['ibuf_free']}")
    assert counted == dropped, f"DROP_AGED counted {counted}, the model dropped {dropped}"
    assert after["rx_packets"] - before["rx_packets"] == 3 * 24, \
        "RX_PACKETS does not count every offered packet"
    assert after["flushes"] == flushes, "a refused packet reached the queues and was flushed"
    assert after["drop_unmapped"] == before["drop_unmapped"], "an aged drop counted as unmapped"
    assert dequeued_aged == dequeued_flushed and credit_aged == credit_flushed, \
        "the aged VOQ's counts moved while its packets were refused"
    assert after["ibuf_free"] == reset_free, "buffers not back after the mixed traffic"

    # Restore the destination and read its VOQ's first status
    statuses = []

    def status_of(adapter, link, cell, now):
        if adapter == A and cell.cell_type == CELL_STATUS and cell.dest == GONE:
            message = parse_status(cell.payload)
            first = message["first_voq"]
            if first <= voq < first + 8:
                statuses.append(tuple(message["entries"][voq - first]))

    env.fabric.ingress_hook = status_of
    for link in range(LINKS):
        env.fabric.restore_link(GONE, link)
    back_at = await wait_reach(env, rtl, GONE, reachable=True)
    env.log.info(f"adapter {GONE} reachable again at cycle {back_at}")
    for _ in range(3 * env.config.timers["refresh"] // 16):
        if statuses:
            break
        await env.cycles(16)
    env.log.info(f"first status of the VOQ's group at cycle {env.now}: {statuses[:1]}")
    for index in range(3):
        env.offer(env.packet(A, GONE, 1200, port=port, tclass=tclass, seed=f"aged-back-{index}"))
    assert await env.wait_idle(10000), "packets after the destination returned not delivered"
    env.fabric.ingress_hook = None
    counts = await env.finish()
    env.log.info(f"first status entries (E, C) after restore: {statuses[:3]}")
    assert statuses and statuses[0] == (dequeued_flushed, credit_flushed), \
        f"first status {statuses[:1]}, expected E {dequeued_flushed} and C {credit_flushed}"
    assert counts[A]["drop_aged"] == counted, "packets dropped after the destination returned"


# CONTROL.enable cleared in mid-traffic

@cocotb.test()
async def enable_cleared_in_packet(dut):
    """Clearing enable lets the packet in progress finish, stops admission, and enable resumes."""
    env = await started(dut, "enable_cleared_in_packet", max_cycles=40000)
    rtl = env.rtl[0]
    tlast = dut.a_s_axis_tlast
    await warm(env, A, B, 2, 3, seed="enable-warm")

    # Watch the ingress handshake in the settled phase of each cycle
    state = {"open": False, "started": 0, "ended": 0, "starts": [], "violations": [],
             "stop": False}

    async def watch():
        while not state["stop"]:
            await RisingEdge(dut.clk)
            await ReadOnly()
            valid, ready, last = int(rtl.s_tvalid.value), int(rtl.s_tready.value), int(tlast.value)
            if state["open"] and not ready:
                state["violations"].append(env.now)
            if valid and ready:
                if not state["open"]:
                    state["started"] += 1
                    state["starts"].append(env.now)
                state["open"] = not last
                if last:
                    state["ended"] += 1

    control = []
    env.fabric.rtl_cell_listeners.append(
        lambda adapter, link, cell: control.append((env.now, cell.cell_type))
        if adapter == A and cell.cell_type in (CELL_STATUS, CELL_CREDIT) else None)
    data = []
    env.fabric.rtl_cell_listeners.append(
        lambda adapter, link, cell: data.append(env.now)
        if adapter == A and cell.cell_type == CELL_UNICAST else None)
    watcher = cocotb.start_soon(watch())

    # Offer jumbo packets back to back and clear enable four beats into the third
    count = 8
    for index in range(count):
        env.offer(env.packet(A, B, 9216, port=2, tclass=3, seed=f"enable-{index}"))
    while state["started"] < 3:
        await RisingEdge(dut.clk)
    await env.cycles(4)
    started_at_issue = state["started"]
    await rtl.write(regs.CSR_CONTROL, 0)
    cleared_at = env.now
    running = await rtl.read(regs.CSR_STATUS) & regs.STATUS_RUNNING
    await env.cycles(300)
    started_when_off = state["started"]
    ended_when_off = state["ended"]
    env.log.info(f"enable cleared at cycle {cleared_at}, STATUS.running {running}, "
                 f"{started_when_off} packets started and {ended_when_off} ended by cycle "
                 f"{env.now}")
    await env.cycles(200)
    quiet_control = [entry for entry in control if cleared_at + 8 <= entry[0] <= env.now]
    sent_while_off = [cycle for cycle in data if cleared_at + 8 <= cycle <= env.now]
    env.log.info(f"while disabled: {len(sent_while_off)} data cells and {len(quiet_control)} "
                 f"status or credit cells left A")
    settle = 60

    # Enable again; running follows without a new quiet time
    enable_issued = env.now
    await rtl.write(regs.CSR_CONTROL, regs.CONTROL_ENABLE)
    enabled_at = env.now
    status = await rtl.read(regs.CSR_STATUS)
    running_again = env.now - enabled_at
    assert await env.wait_idle(20000), "packets not delivered after enable was set again"
    state["stop"] = True
    watcher.cancel()
    await env.finish()
    assert not running, "STATUS.running still set after enable was cleared"
    assert not state["violations"], \
        f"s_axis_tready fell inside a packet at cycles {state['violations'][:4]}"
    assert started_when_off == ended_when_off, \
        f"{started_when_off} packets started but {ended_when_off} ended while disabled"
    assert started_when_off == started_at_issue < count, \
        f"{started_when_off} packets started, the clear was issued inside packet " \
        f"{started_at_issue}, so it did not land inside that packet"
    late = [cycle for cycle in state["starts"] if cleared_at + settle <= cycle < enable_issued]
    assert not late, f"packets started while enable was clear, at cycles {late[:4]}"
    assert not quiet_control, f"status or credit cells from A while disabled: {quiet_control[:4]}"
    assert status & regs.STATUS_RUNNING, \
        f"STATUS.running not set {running_again} cycles after enable was set again"
    assert state["started"] == count and state["ended"] == count, "burst not admitted whole"


# Class count

@cocotb.test()
async def class_count_refused(dut):
    """Classes at or above the class count are dropped and counted; a new count takes effect."""
    groups = {9: {B: 2}}
    env = await started(dut, "class_count_refused", class_count=4, mc_groups=groups,
                        max_cycles=40000)
    rtl = env.rtl[0]
    rng = random.Random("class-count")
    before = await env.counters(rtl)
    planes = await rtl.read(regs.CSR_PLANES)
    assert planes >> 8 & 0xF == 4, f"PLANES reads {planes:#x}"

    # Offer every class from A, unicast and multicast
    refused = 0
    classes = collections.Counter()
    for index in range(48):
        tclass = index % 8
        if index % 6 == 5:
            packet = env.packet(A, 0, rng.choice([200, 1800]), tclass=tclass, mcast=1,
                                mc_group=9, seed=f"class-mc-{index}")
        else:
            packet = env.packet(A, rng.choice([B, PEER]), rng.choice([100, 700, 4000]),
                                port=rng.randrange(4), tclass=tclass, seed=f"class-{index}")
        drop = tclass >= 4
        refused += drop
        classes[tclass] += 1
        env.offer(packet, expect_drop=drop)
        await env.cycles(30)
    assert await env.wait_idle(15000), "packets of classes below the count not delivered"
    after = await env.counters(rtl)
    counted = after["drop_class"] - before["drop_class"]
    env.log.info(f"class count 4: offered per class {dict(classes)}, DROP_CLASS {counted} of "
                 f"{refused}, FREE_BUFFERS {after['ibuf_free']}")
    assert counted == refused, f"DROP_CLASS counted {counted}, the model refused {refused}"
    assert after["ibuf_free"] == env.config.size["ibufs"], "buffers held after the refused classes"

    # Raise the class count while disabled, then offer the upper classes again
    for adapter in env.rtl:
        await adapter.write(regs.CSR_CONTROL, 0)
        await adapter.write(regs.CSR_PLANES, env.config.plane_count | 8 << 8)
        await env.enable(adapter)
    await cocotb.triggers.gather(*(env.wait_running(adapter) for adapter in env.rtl))
    for index in range(16):
        env.offer(env.packet(A, rng.choice([B, PEER]), rng.choice([100, 2000]),
                             port=rng.randrange(4), tclass=4 + index % 4,
                             seed=f"class-eight-{index}"))
        await env.cycles(30)
    assert await env.wait_idle(15000), "upper classes not delivered after the count was raised"
    counts = await env.finish()
    assert counts[A]["drop_class"] - before["drop_class"] == refused, \
        "packets refused after the class count was raised to 8"


# Plane count

@cocotb.test()
async def plane_count_three(dut):
    """Three planes over eight links: cells of A spread over the planes by their link share."""
    planes = 3
    env = await started(dut, "plane_count_three", plane_count=planes, max_cycles=40000)
    rtl = env.rtl[0]
    read = await rtl.read(regs.CSR_PLANES)
    assert read & 0x7 == planes, f"PLANES reads {read:#x}"
    cells = env.watch_cells()
    rng = random.Random("planes-three")
    for index in range(60):
        env.offer(env.packet(A, rng.choice([B, PEER, GONE]), rng.randint(600, 6000),
                             port=rng.randrange(4), tclass=rng.randrange(8),
                             seed=f"planes-{index}"))
        env.offer(env.packet(B, rng.choice([A, PEER]), rng.randint(600, 3000),
                             port=rng.randrange(4), tclass=rng.randrange(8),
                             seed=f"planes-b-{index}"))
        await env.cycles(40)
    assert await env.wait_idle(20000), "traffic over three planes not delivered"
    await env.finish()
    from_a = [link for adapter, link, cell in cells if adapter == A]
    per_plane = collections.Counter(link % planes for link in from_a)
    total = len(from_a)
    env.log.info(f"data cells of A per plane {dict(per_plane)} of {total}")
    for plane in range(planes):
        share = per_plane[plane] / total
        expected = len(range(plane, LINKS, planes)) / LINKS
        assert abs(share - expected) < 0.05, \
            f"plane {plane} took {share:.3f} of A's cells, its links are {expected:.3f}"


# Active link map on the receive side

class ReceiveMapEnv(FeatureEnv):
    """Pair environment in which only adapter A takes links out of its active map."""

    def __init__(self, dut, name, a_links, **args):
        super().__init__(dut, name, **args)
        self.a_links = a_links

    async def configure(self, rtl):
        await super().configure(rtl)
        if rtl.adapter_id == A:
            await rtl.write(regs.CSR_ACTIVE_LINKS, self.a_links)


@cocotb.test()
async def active_links_receive(dut):
    """Links outside A's active map carry no cell from A but still deliver cells to it."""
    a_links = 0b00001111
    inactive = [link for link in range(LINKS) if not a_links >> link & 1]
    env = await started(dut, "active_links_receive", env_class=ReceiveMapEnv, a_links=a_links,
                        max_cycles=40000)
    rtl = env.rtl[0]
    cells = env.watch_cells()
    received_before = [await rtl.read(regs.link_counter_address(link, 0)) for link in inactive]
    rng = random.Random("receive-map")
    for index in range(50):
        env.offer(env.packet(B, A, rng.randint(200, 4000), port=rng.randrange(4),
                             tclass=rng.randrange(8), seed=f"receive-b-{index}"))
        env.offer(env.packet(PEER, A, rng.randint(200, 4000), port=rng.randrange(4),
                             tclass=rng.randrange(8), seed=f"receive-peer-{index}"))
        env.offer(env.packet(A, B, rng.randint(200, 4000), port=rng.randrange(4),
                             tclass=rng.randrange(8), seed=f"receive-a-{index}"))
        await env.cycles(50)
    assert await env.wait_idle(20000), "traffic with A's partial link map not delivered"
    received_after = [await rtl.read(regs.link_counter_address(link, 0)) for link in inactive]
    rows = [await rtl.read(regs.reach_row_address(link, 0)) for link in inactive]
    counts = await env.finish()
    received = [after - before for before, after in zip(received_before, received_after)]
    sent_on = collections.Counter(link for adapter, link, cell in cells if adapter == A)
    env.log.info(f"A's inactive links {inactive}: cells received {received}, reach rows "
                 f"{[hex(row) for row in rows]}, A's data cells per link {dict(sent_on)}")
    assert not set(sent_on) & set(inactive), f"A sent data cells on inactive links {sent_on}"
    assert all(count > 0 for count in received), f"an inactive link received nothing {received}"
    assert all(row >> B & 1 for row in rows), "reach rows of inactive links not learned"
    assert counts[A]["gap_timeouts"] == 0, "cells into A lost on its inactive links"

"""Top-level tests of two adapters on the fabric model"""

import collections
import itertools
import json
import pathlib
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import afa_regs as regs
from apb_access import ApbProbe
from apb_reset_checks import ApbResetRounds, expected_registers, table_registers
from pair_env import PCLK_PS, RTL_IDS, PairEnv
from cell_codec import count_diff
from traffic_patterns import TrafficGenerator

CASES = json.loads((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
                    / "top_cases.json").read_text())
A, B = RTL_IDS
PEER = 2
INGRESS_TARGET = 48
EGRESS_TARGET = 40

# Links of SIZE_SMALL, on which steady_traffic runs at its default gap
SMALL_LINKS = 8


async def started(dut, name, **args):
    env = PairEnv(dut, name, **args)
    await env.bring_up()
    return env


async def warm_credit(env, source, dest, port, tclass, count=2):
    """Pass a few packets so the VOQ holds idle credit afterwards."""
    for index in range(count):
        env.offer(env.packet(source, dest, 1000, port=port, tclass=tclass, seed=f"warm-{index}"))
    assert await env.wait_idle(8000), "warm-up packets not delivered"
    await env.cycles(2 * env.config.timers["refresh"])


@cocotb.test()
async def reset_values(dut):
    """ID and STATUS after reset, PSLVERR while the core is in reset."""
    env = PairEnv(dut, "reset_values", max_cycles=4000)
    await env.start()
    for rtl in env.rtl:
        rtl.presetn.value = 1
    await env.cycles(8)
    for rtl in env.rtl:
        status = await rtl.read(regs.CSR_STATUS)
        env.log.info(f"adapter {rtl.adapter_id} STATUS in core reset {status:#x}")
        assert status & regs.STATUS_IN_RESET, "STATUS.core_in_reset clear while rst_n is low"
        await rtl.read(regs.CSR_SESSION)
        for name in ("CSR_REFRESH_CYCLES", "CSR_ID"):
            env.log.info(f"adapter {rtl.adapter_id} reading {name} in core reset, PSLVERR expected")
            await rtl.read(getattr(regs, name), error_expected=True)
    for rtl in env.rtl:
        rtl.rst_n.value = 1
        rtl.in_reset = False
    await RisingEdge(dut.clk)
    for rtl in env.rtl:
        value = await rtl.read(regs.CSR_ID)
        assert value == regs.ID_VALUE, f"ID reads {value:#x}"
        status = await rtl.read(regs.CSR_STATUS)
        assert status == 0, f"STATUS after reset {status:#x}"
        pack_hold = await rtl.read(regs.CSR_PACK_HOLD)
        assert pack_hold == 2, f"PACK_HOLD default {pack_hold}"
        refresh = await rtl.read(regs.CSR_REFRESH_CYCLES)
        assert refresh == 425, f"REFRESH_CYCLES default {refresh}"
    assert not env.fabric.errors, env.fabric.errors[0]
    env.log.info("reset values checked on both adapters")


@cocotb.test()
async def single_packets(dut):
    """One packet at a time across 1 to 9,216 bytes, between both adapters and a peer."""
    env = await started(dut, "single_packets", max_cycles=120000)
    routes = [(A, B), (B, A), (A, PEER), (PEER, A)]
    for size in CASES["single_packet_sizes"]:
        for index, (source, dest) in enumerate(routes):
            env.offer(env.packet(source, dest, size, port=index % env.config.ports_used,
                                 tclass=size % 8))
        if not await env.wait_idle(6000):
            env.log.error(f"{size}-byte packets not delivered on every route")
            break
        env.log.info(f"{size}-byte packets delivered on every route")
    await env.finish()


@cocotb.test()
async def packing(dut):
    """Bursts of small packets to one VOQ are packed and come out as separate packets."""
    env = await started(dut, "packing", max_cycles=40000)
    packed = []
    env.fabric.rtl_cell_listeners.append(
        lambda adapter, link, cell: packed.append(cell) if cell.offset2 else None)
    for index, burst in enumerate(CASES["packing_bursts"]):
        for size in burst:
            env.offer(env.packet(A, B, size, port=1, tclass=3))
        if not await env.wait_idle(6000):
            env.log.error(f"burst {burst} not delivered")
            break
        env.log.info(f"burst {burst} delivered, packed cells so far {len(packed)}")
    await env.finish()
    assert packed, "no packed cell seen on any link"
    for cell in packed:
        assert cell.sop and cell.eop, "packed cell without sop and eop"
        assert cell.offset2 < (cell.offset3 or cell.length) <= cell.length


@cocotb.test()
async def admission_drops(dut):
    """Unmapped destination, abort and over-length packets are counted and never delivered."""
    env = await started(dut, "admission_drops", max_cycles=40000)
    env.offer(env.packet(A, B, 500, port=3, tclass=1))
    env.offer(env.packet(A, 9, 300, port=0), expect_drop=True)
    env.offer(env.packet(A, B, 700, port=0, tclass=2, abort=1), expect_drop=True)
    env.offer(env.packet(A, B, 9216 + 700, port=0, tclass=2), expect_drop=True)
    env.offer(env.packet(A, B, 800, port=0, tclass=2))
    await env.cycles(4000)
    counts = await env.finish(expect_drops=3)
    assert counts[A]["drop_unmapped"] == 1, "DROP_UNMAPPED"
    assert counts[A]["aborted"] == 1, "ABORTED"
    assert counts[A]["truncated"] == 1, "TRUNCATED"
    assert counts[B]["poison_drops"] == 2, "POISON_DROPS at the egress"


@cocotb.test()
async def multicast(dut):
    """A multicast group reaches both adapters and a peer on their own ports."""
    groups = {5: {A: 1, B: 2, PEER: 0}}
    env = await started(dut, "multicast", mc_groups=groups, max_cycles=40000)
    for index, size in enumerate((100, 256, 700, 3000)):
        env.offer(env.packet(A, 0, size, tclass=index, mcast=1, mc_group=5))
        env.offer(env.packet(PEER, 0, size + 1, tclass=index, mcast=1, mc_group=5))
    await env.wait_idle(10000)
    await env.finish()


@cocotb.test()
async def m_axis_backpressure(dut):
    """Irregular m_axis_tready at both adapters loses nothing and keeps order."""
    env = await started(dut, "m_axis_backpressure", max_cycles=60000)
    for rtl in env.rtl:
        rtl.sink.set_pause_generator(itertools.cycle([1, 1, 0, 1, 0, 0, 0, 1, 1, 1]))
    for index in range(60):
        env.offer(env.packet(A, B, 200 + 97 * index, port=index % 4, tclass=index % 3))
        env.offer(env.packet(PEER, A, 300 + 53 * index, port=index % 4, tclass=index % 2))
        await env.cycles(40)
    await env.wait_idle(20000)
    await env.finish()


@cocotb.test()
async def latency(dut):
    """Ingress and egress latency against the targets."""
    env = await started(dut, "latency", max_cycles=40000)
    await warm_credit(env, A, B, port=2, tclass=4, count=1)
    voq = env.config.voq_base(B, 2) + 4
    credit = await env.rtl[0].read(regs.credit_address(voq))
    dequeued = await env.rtl[0].read(regs.dequeued_address(voq))
    env.log.info(f"VOQ {voq} of A holds C {credit} Q {dequeued} before the measurement")
    assert count_diff(credit, dequeued) > 0, "the VOQ holds no credit, latency not measurable"
    accepted = []
    outputs = []

    def watch(now):
        rtl_a, rtl_b = env.rtl
        if rtl_a.s_tvalid.value and rtl_a.s_tready.value:
            accepted.append(now)
        if rtl_b.m_tvalid.value and rtl_b.m_tready.value:
            outputs.append(now)

    env.cycle_hooks.append(watch)
    env.last_word_to_rtl.clear()
    env.first_header.clear()
    packet = env.packet(A, B, 600, port=2, tclass=4, seed="latency")
    env.offer(packet)
    assert await env.wait_idle(4000), "latency packet not delivered"
    env.cycle_hooks.remove(watch)
    header = env.first_header.get((A, B, 4, packet.data[:16]))
    # The packet is alone in the fabric, so its last cell into B is the latest data cell
    last_words = sorted(t for adapter, source, tclass, t in env.last_word_to_rtl
                        if adapter == B and source == A and tclass == 4)
    assert accepted and header is not None and last_words and outputs, "latency events missing"
    ingress = header - accepted[0]
    egress = outputs[0] - last_words[-1]
    env.log.info(f"ingress latency {ingress} cycles (target {INGRESS_TARGET}), "
                 f"egress latency {egress} cycles (target {EGRESS_TARGET})")
    await env.finish()
    assert ingress <= INGRESS_TARGET, f"ingress latency {ingress} cycles"
    assert egress <= EGRESS_TARGET, f"egress latency {egress} cycles"


@cocotb.test()
async def fabric_xoff(dut):
    """The fabric holds XOFF on half of A's links, A starts no cell there and loses nothing."""
    env = await started(dut, "fabric_xoff", max_cycles=40000)
    for tclass in (1, 2):
        await warm_credit(env, A, B, port=tclass, tclass=tclass, count=1)
    held = [env.fabric.ports[(A, link)] for link in range(4)]
    started_cells = collections.Counter()
    env.fabric.rtl_cell_listeners.append(
        lambda adapter, link, cell: started_cells.update([link]) if adapter == A else None)

    # Hold XOFF well under the gap timeout, so cells stuck behind it are still awaited
    for port in held:
        port.forced_xoff = True
    env.log.info("XOFF forced on links 0 to 3 of A")
    await env.cycles(100)
    before = sum(started_cells[link] for link in range(4))
    for index in range(20):
        env.offer(env.packet(A, B, 1500 + 37 * index, port=1 + index % 2, tclass=1 + index % 2))
    await env.cycles(700)
    during = sum(started_cells[link] for link in range(4)) - before
    for port in held:
        port.forced_xoff = False
    env.log.info(f"cells started on held links during XOFF: {during}, released XOFF")
    await env.wait_idle(10000)
    await env.finish()
    assert during == 0, f"{during} cells started on links held in XOFF"


async def steady_traffic(env, stop, sources=(A, B, PEER), gap=60, counts=None):
    """Offer packets between every listed source and the other adapters until stop is set, and
    count them by source in counts."""
    index = 0
    dests = [A, B, PEER, 3]
    while not stop[0]:
        for source in sources:
            dest = dests[(index + source + 1) % len(dests)]
            if dest == source:
                dest = dests[(index + source + 2) % len(dests)]
            env.offer(env.packet(source, dest, 100 + (index * 211) % 3000,
                                 port=index % env.config.ports_used, tclass=index % 8))
            if counts is not None:
                counts[source] += 1
        index += 1
        await env.cycles(gap)


@cocotb.test()
async def core_reset_alone(dut):
    """Core reset of A in mid-traffic: APB keeps answering, B and the peers run on."""
    env = await started(dut, "core_reset_alone", max_cycles=80000)
    stop = [False]
    traffic = cocotb.start_soon(steady_traffic(env, stop, sources=(B, PEER)))
    await env.cycles(1500)
    rtl = env.rtl[0]
    session = await rtl.read(regs.CSR_SESSION)
    env.log.info(f"resetting the core of adapter A at cycle {env.now}, session {session}")
    env.assert_core_reset(rtl)
    await env.cycles(4)
    await rtl.read(regs.CSR_ID, error_expected=True)
    status = await rtl.read(regs.CSR_STATUS)
    assert status & regs.STATUS_IN_RESET, f"STATUS {status:#x} during core reset"
    await env.cycles(20)
    assert not rtl.s_tready.value, "s_axis_tready high during core reset"
    await env.release_core_reset(rtl)
    value = await rtl.read(regs.CSR_ID)
    assert value == regs.ID_VALUE, f"first access after core reset read {value:#x}"
    new_session = await rtl.read(regs.CSR_SESSION)
    assert new_session == (session + 1) & 0xFF, f"SESSION {session} -> {new_session}"

    await env.configure(rtl)
    await env.enable(rtl)
    await env.wait_running(rtl)
    running_at = env.now
    stop[0] = True
    await traffic
    for index in range(10):
        env.offer(env.packet(A, B, 500 + index, tclass=index % 8))
        env.offer(env.packet(B, A, 700 + index, tclass=index % 8))
    await env.wait_idle(20000, quiet=3000)

    # Losses inside A during its reset are counted nowhere because its counters reset
    await env.finish(allow_loss=True, uncounted_loss=True)

    # Packets to or from A offered before it runs again may be lost, no others
    for key, packet in env.scoreboard.lost():
        assert A in (key[0], key[1]) and packet.time < running_at, \
            f"packet {packet.ident} from {key[1]} to {key[0]} offered at {packet.time} lost"


@cocotb.test()
async def apb_reset_alone(dut):
    """APB reset of B in mid-traffic loses no packet and the next access is served."""
    env = await started(dut, "apb_reset_alone", max_cycles=60000)
    stop = [False]
    traffic = cocotb.start_soon(steady_traffic(env, stop))
    await env.cycles(1000)
    rtl = env.rtl[1]
    access = cocotb.start_soon(rtl.read(regs.CSR_ID))
    await ClockCycles(dut.pclk, 1)
    await env.reset_apb(rtl)
    access.cancel()
    value = await rtl.read(regs.CSR_ID)
    assert value == regs.ID_VALUE, f"first access after APB reset read {value:#x}"
    session = await rtl.read(regs.CSR_SESSION)
    env.log.info(f"APB reset done at cycle {env.now}, session {session}")
    await env.cycles(1500)
    stop[0] = True
    await traffic
    await env.wait_idle(20000)
    await env.finish()


@cocotb.test()
async def apb_reset_in_unit_access(dut):
    """APB resets of B that cut a read of RX_PACKETS_LO or a write of CLASS_WEIGHT in
    mid-traffic, at the pclk period and timing of every seed: each register, SESSION and the
    traffic stay correct."""
    env = await started(dut, "apb_reset_in_unit_access", max_cycles=200000)
    rtl = env.rtl[1]
    offered = collections.Counter()
    stop = [False]

    # Keep the load per link of SIZE_SMALL. At the full rate the two links of SIZE_LAYOUT fill the
    # ingress reserve of A after about 20,000 cycles, with or without resets.
    gap = 60 * SMALL_LINKS // env.links
    traffic = cocotb.start_soon(steady_traffic(env, stop, gap=gap, counts=offered))
    await env.cycles(1000)

    # Cut the accesses and check the registers after every reset
    expected = expected_registers(env.config, rtl.adapter_id, env.all_links, env.timers)
    rounds = ApbResetRounds(env, ApbProbe(dut, "b"), rtl.presetn, expected,
                            lambda: offered[B])
    faults = await rounds.run(table_registers(env.config, rtl.adapter_id))
    await env.set_pclk(PCLK_PS)

    # Every packet must arrive
    stop[0] = True
    await traffic
    await env.wait_idle(20000)
    await env.finish()
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test()
async def link_fail_mid_packet(dut):
    """A link of A fails between two cells of one 9,216-byte packet."""
    env = await started(dut, "link_fail_mid_packet", max_cycles=60000)
    failed = []

    def fail_after_first_cell(adapter, link, cell, now):
        if adapter == A and cell.is_data and cell.sop and not cell.eop and cell.dest == B \
                and not failed:
            failed.append((link, env.now))
            env.fabric.fail_link(A, link)
            env.log.info(f"link {link} of A failed after the first cell, cycle {env.now}")

    await warm_credit(env, A, B, port=1, tclass=6)
    env.fabric.ingress_hook = fail_after_first_cell
    env.offer(env.packet(A, B, 9216, port=1, tclass=6, seed="jumbo"))
    for index in range(20):
        env.offer(env.packet(A, B, 300 + 40 * index, port=1, tclass=6))
    await env.cycles(6000)
    link = failed[0][0]
    up = await env.rtl[0].read(regs.LINK_UP)
    assert not up >> link & 1, f"LINK_UP {up:#x} still shows link {link}"
    env.fabric.ingress_hook = None
    await env.wait_idle(10000, quiet=3000)
    lost = env.scoreboard.lost()
    assert len(lost) <= 1, f"{len(lost)} packets lost, at most the jumbo packet may be"
    await env.finish(allow_loss=True)


@cocotb.test()
async def double_bit_error(dut):
    """A double-bit error in a queued packet drops exactly that packet."""
    env = await started(dut, "double_bit_error", max_cycles=40000)
    rtl = env.rtl[0]
    await warm_credit(env, A, B, port=0, tclass=0)
    await rtl.write(regs.CSR_INJECT, regs.inject_word(regs.INJECT_IBUF_DATA, 1))
    env.offer(env.packet(A, B, 2000, port=0, tclass=0, seed="ecc-victim"), expect_drop=True)
    for index in range(6):
        env.offer(env.packet(A, B, 400 + index, port=0, tclass=0))
    await env.cycles(4000)
    await rtl.write(regs.CSR_INJECT, regs.inject_word(regs.INJECT_IBUF_PTR_A, 1))
    for index in range(6):
        env.offer(env.packet(A, B, 900 + index, port=1, tclass=1))
    await env.wait_idle(10000)
    counts = await env.finish()
    assert counts[A]["ibuf_ecc_uncorrectable"] >= 1, "ECC_UNCORRECTABLE not counted"
    assert counts[A]["pointer_repaired"] >= 1, "POINTER_REPAIRED not counted"

    # The victim is dropped at B by its poison
    assert counts[B]["poison_drops"] >= 1, "the ECC victim was not counted at B"



@cocotb.test()
async def gap_across_sequence_wrap(dut):
    """A peer's lost cell at sequence 65535 is recovered by the gap timeout at A."""
    env = await started(dut, "gap_across_sequence_wrap", max_cycles=40000)
    peer = env.peers[PEER]
    peer.seq[(A, 5)] = 0xFFF8
    dropped = []

    def drop(adapter, link, cell):
        if adapter == PEER and cell.is_data and cell.dest == A and cell.seq == 0xFFFF:
            dropped.append(cell.seq)
            return True
        return False

    env.fabric.drop_hook = drop
    for index in range(16):
        env.offer(env.packet(PEER, A, 200 + 80 * index, port=2, tclass=5))
    await env.cycles(6000)
    assert dropped, "no cell reached sequence 65535"
    await env.wait_idle(4000, quiet=2000)
    counts = await env.finish(allow_loss=True)
    assert counts[A]["gap_timeouts"] >= 1, "GAP_TIMEOUTS not counted"
    assert len(env.scoreboard.lost()) == 1, f"{len(env.scoreboard.lost())} packets lost"


@cocotb.test()
async def destination_removed(dut):
    """Every link of peer 3 fails while A's VOQ toward it holds credit, A to B runs on."""
    env = await started(dut, "destination_removed", max_cycles=80000,
                        timers={regs.CSR_AGE_OUT: 6000})
    await warm_credit(env, A, 3, port=0, tclass=2)
    for link in range(8):
        env.fabric.fail_link(3, link)
    env.log.info(f"peer 3 removed at cycle {env.now}")
    for index in range(8):
        env.offer(env.packet(A, 3, 9000, port=0, tclass=2), expect_drop=True)
    for index in range(30):
        env.offer(env.packet(A, B, 500 + 30 * index, port=index % 4, tclass=index % 8))
        await env.cycles(150)
    await env.cycles(8000)
    await env.wait_idle(8000, quiet=3000)
    counts = await env.finish(allow_loss=True)
    assert counts[A]["flushes"] >= 1, "no flush counted after the age-out time"


@cocotb.test()
async def peer_reset_under_load(dut):
    """Peer 2 resets under load, the other streams run on and its own resume."""
    env = await started(dut, "peer_reset_under_load", max_cycles=80000)
    stop = [False]
    traffic = cocotb.start_soon(steady_traffic(env, stop, gap=40))
    await env.cycles(2000)
    reset_at = env.now
    env.peers[PEER].reset(env.now)
    env.log.info(f"peer {PEER} reset at cycle {reset_at}")
    await env.cycles(3000)
    stop[0] = True
    await traffic
    await env.wait_idle(20000, quiet=3000)
    lost = env.scoreboard.lost()
    for key, packet in lost:
        assert PEER in (key[0], key[1]) and packet.time <= reset_at + 400, \
            f"packet {packet.ident} lost from {key[1]} to {key[0]} at cycle {packet.time}"
    counts = await env.finish(allow_loss=True)
    assert counts[A]["peer_resets"] >= 1 and counts[B]["peer_resets"] >= 1, "PEER_RESETS"

    # Check that the peer's own reset explains the loss
    peer = env.peers[PEER]
    discarded = peer.counters["reset_rx_discards"] + peer.counters["reset_tx_discards"]
    timeouts = sum(counts[rtl]["gap_timeouts"] + counts[rtl]["open_timeouts"] for rtl in (A, B))
    timeouts += sum(model.counters["gap_timeouts"] + model.counters["open_timeouts"]
                    for model in env.peers.values())
    env.log.info(f"{len(lost)} packets lost, peer {PEER} discarded "
                 f"{peer.counters['reset_rx_discards']} held and "
                 f"{peer.counters['reset_tx_discards']} queued packets at its reset, "
                 f"{timeouts} reorder timeouts")
    assert len(lost) <= discarded + timeouts, \
        f"{len(lost)} packets lost, {discarded} discarded at the reset and {timeouts} timeouts"


async def random_run(dut, case):
    env = await started(dut, f"random_{case['seed']}", seed=case["seed"],
                        system_size=case.get("system_size", 4), max_cycles=case["cycles"] + 40000,
                        fabric_args={"max_delay": case["max_delay"], "jitter": 16})
    traffic = TrafficGenerator(case["seed"], range(env.config.system_size),
                               range(env.config.system_size), env.config.ports_used,
                               pattern=case["pattern"], load=case["load"],
                               hot_fraction=case.get("hot_fraction", 0.5))
    faults = "corrupt_rate" in case or "fail_link" in case
    if "corrupt_rate" in case:
        rng = random.Random(f"{case['seed']}-corrupt")
        env.fabric.corrupt_hook = lambda adapter, link, cell: (
            cell.is_data and adapter in RTL_IDS and rng.random() < case["corrupt_rate"])
    start = env.now
    while env.now - start < case["cycles"]:
        for packet in traffic.until(env.now - start):
            env.offer(packet)
        if "fail_link" in case and env.now - start >= case["fail_link"][2]:
            adapter, link, _ = case.pop("fail_link")
            env.fabric.fail_link(adapter, link)
            env.log.info(f"link {link} of adapter {adapter} failed at cycle {env.now}")
        await env.cycles(32)
    env.log.info(f"offer phase done at cycle {env.now}, {env.scoreboard.offered} packets")
    idle = await env.wait_idle(30000, quiet=4000 if faults else None)
    board = env.scoreboard
    ratio = board.delivered_bytes / max(1, board.offered_bytes)
    env.log.info(f"{case['pattern']} load {case['load']}: delivered over offered {ratio:.4f} "
                 f"({board.delivered_bytes} of {board.offered_bytes} bytes)")
    counts = await env.finish(allow_loss=faults)
    if faults:
        # Each lost cell costs at most its own packet; one cell may be cut each way on the link
        lost = len(board.lost())
        stats = env.fabric.stats
        budget = (stats["cells_corrupted"] + stats["cells_lost_link_down"] + 2
                  + sum(c["dropped_link_down"] for c in counts.values()))
        env.log.info(f"{lost} packets lost, {stats['cells_corrupted']} cells corrupted, "
                     f"loss budget {budget}")
        assert lost <= budget, f"{lost} packets lost against {budget} for the faults injected"
    else:
        assert idle and ratio >= 0.99, f"delivered over offered {ratio:.4f}"


@cocotb.test()
async def random_uniform(dut):
    """Admissible uniform traffic with random path delay."""
    await random_run(dut, CASES["random_runs"][0])


@cocotb.test()
async def random_permutation(dut):
    """Admissible permutation traffic with random path delay."""
    await random_run(dut, CASES["random_runs"][1])


@cocotb.test()
async def random_hotspot(dut):
    """Admissible hot-spot traffic with random path delay."""
    await random_run(dut, CASES["random_runs"][2])


@cocotb.test()
async def random_sixteen(dut):
    """Uniform traffic in a system of 16 adapters, 14 of them Python peers."""
    await random_run(dut, CASES["random_runs"][4])


@cocotb.test()
async def random_lossy(dut):
    """Uniform traffic with corrupted cells and a link failure in mid-run."""
    await random_run(dut, dict(CASES["random_runs"][3]))

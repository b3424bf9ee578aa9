"""Full-size top-level and throughput tests"""

import collections
import json
import os
import pathlib

import afa_regs as regs
import cocotb
from cocotb.triggers import ClockCycles

from perf_env import FULL, LINKS, RTL_IDS, PerfEnv, Traffic, gbps
from cell_codec import CELL_UNICAST, count_diff, units_of, unpack_header  # noqa: E402
from system_config import VOQS_PER_GROUP, SystemConfig  # noqa: E402

CASES = json.loads((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
                    / "perf_cases.json").read_text())


async def drive(env, traffic, stop_at):
    """Offer the traffic's packets until cycle stop_at, and collect the peers' output."""
    while env.now < stop_at:
        for packet in traffic.due(env.now):
            env.offer(packet)
        env.collect_peers()
        await ClockCycles(env.dut.clk, 8)


async def drain(env, limit, quiet=3000):
    """Wait until nothing is owed, or until nothing has been delivered for quiet cycles."""
    start = env.now
    last = -1
    last_change = env.now
    while env.now - start < limit:
        env.collect_peers()
        busy = any(rtl.pending for rtl in env.rtl)
        if not busy and env.scoreboard.outstanding() == 0:
            return True
        if env.scoreboard.delivered_packets != last:
            last = env.scoreboard.delivered_packets
            last_change = env.now
        elif not busy and env.now - last_change >= quiet:
            return False
        await ClockCycles(env.dut.clk, 64)
    return False


WINDOW_COUNTERS = {name: regs.COUNTERS[name] for name in (
    "credits_sent", "credit_cells", "cells_sent", "credits_accepted", "credits_ignored",
    "status_sent", "resends", "released", "budget_cuts", "forfeits", "ctrl_cells")}
WINDOW_COUNTERS["hold_cycles"] = regs.REORDER_HOLD_CYCLES
WINDOW_COUNTERS["priority_sent"] = regs.REQ_PRIORITY_SENT

# The shortest window and warm-up that measure the throughput target
MIN_WINDOW = 20000
MIN_WARMUP = 6000

# Bytes a cycle offered in the window may fall this far below the configured rate
OFFER_TOLERANCE = 0.97

# Cycles for a failed link to leave every spray set before the traffic starts
LINK_SETTLE = 500


async def snapshot(env):
    """Counters read over APB, then every rate counter at one cycle."""
    values = {}
    for rtl in env.rtl:
        for name in WINDOW_COUNTERS:
            values[f"{name}_{rtl.adapter_id}"] = await rtl.read(WINDOW_COUNTERS[name])
    board = env.scoreboard
    env.collect_peers()
    values.update({"cycle": env.now, "offered": board.offered_bytes,
                   "delivered": board.delivered_bytes})
    for rtl in env.rtl:
        values[f"accepted_{rtl.adapter_id}"] = rtl.bytes_accepted.value.to_unsigned()
        values[f"out_{rtl.adapter_id}"] = rtl.bytes_delivered.value.to_unsigned()
        values[f"toward_{rtl.adapter_id}"] = board.offered_to[rtl.adapter_id]
        values[f"delivered_to_{rtl.adapter_id}"] = board.delivered_to[rtl.adapter_id]
        values[f"offered_by_{rtl.adapter_id}"] = board.offered_by[rtl.adapter_id]
    values["xoff"] = {f"{k[0]}_{k[1]}": v for k, v in env.xoff_cycles.items()}
    values["words"] = {f"{k[0]}_{k[1]}": v for k, v in env.fabric.control_words.items()}
    values["data_words"] = {f"{k[0]}_{k[1]}": v for k, v in env.fabric.data_words.items()}
    values["control_cells"] = {f"{k[0]}_{k[1]}": v
                               for k, v in env.fabric.control_cells.items()}
    return values


def link_load(env, begin, end, adapter, links_up):
    """Control and data words on one adapter's links over the window, per link and cycle."""
    cycles = end["cycle"] - begin["cycle"]
    result = {}
    for direction in ("tx", "rx"):
        key = f"{direction}_{adapter}"
        control = end["words"].get(key, 0) - begin["words"].get(key, 0)
        data = end["data_words"].get(key, 0) - begin["data_words"].get(key, 0)
        result[f"control_{direction}"] = control / (cycles * links_up)
        result[f"data_{direction}"] = data / (cycles * links_up)

        # Control cells a cycle over all links, against afa_rxarb's one a cycle
        cells = end["control_cells"].get(key, 0) - begin["control_cells"].get(key, 0)
        result[f"control_cells_{direction}"] = cells / cycles
    for side in ("adapter", "fabric"):
        key = f"{side}_{adapter}"
        cycles_held = end["xoff"].get(key, 0) - begin["xoff"].get(key, 0)
        result[f"xoff_{side}"] = cycles_held / (cycles * links_up)
    return result


async def throughput_case(dut, case):
    name = case["name"]
    env = PerfEnv(dut, name, system_size=case.get("system_size", 16), ports=case.get("ports", 4),
                  model_period=case.get("model_period", 16), seed=f"{name}-fabric",
                  shaper_rate=case.get("shaper_rate"), fabric_args=case.get("fabric"))
    await env.bring_up()
    if case["failed_links"]:
        for link in case["failed_links"]:
            env.fail_link(RTL_IDS[0], link)
        await ClockCycles(dut.clk, LINK_SETTLE)
    await env.mark_traffic_start()
    traffic = Traffic(env, case["pattern"], tuple(case["sizes"]), seed=case["seed"],
                      load=case.get("load", 1.0), start=env.now,
                      low_rate_peers=case.get("low_rate_peers", 0),
                      low_rate=case.get("low_rate", 0.0),
                      low_sizes=tuple(case.get("low_sizes", (200, 200))),
                      low_flows=case.get("low_flows"))
    warmup = case["warmup"]
    window = case["window"]
    start = env.now
    limit = "interface maximum" if traffic.limited else "800 Gb/s"
    env.log.info(f"{name}: {case['pattern']} traffic, {case['sizes']} bytes, line "
                 f"{gbps(traffic.line):.0f} Gb/s ({limit}), failed links {case['failed_links']}, "
                 f"warm-up {warmup}, window {window}")
    offer = cocotb.start_soon(drive(env, traffic, start + warmup + window + 2000))
    progress = cocotb.start_soon(report_progress(env, start))
    await ClockCycles(dut.clk, warmup)
    begin = await snapshot(env)
    await ClockCycles(dut.clk, window)
    end = await snapshot(env)
    await offer
    drained = await drain(env, case.get("drain", 40000))
    progress.cancel()
    problems, counts = await env.finish()
    if not drained:
        owed = [(stream.owed[0][2], key, stream.owed[0])
                for key, stream in env.scoreboard.streams.items() if stream.owed]
        text = f"{env.scoreboard.outstanding()} packets still owed after the drain"
        if owed:
            _, key, (ident, length, time) = min(owed)
            text += (f", the oldest {ident} from {key[1]} to {key[0]} class {key[3]}, {length} "
                     f"bytes, offered at cycle {time}")
        problems.append(text)

    # Rates over the window
    cycles = end["cycle"] - begin["cycle"]
    offered = (end["offered"] - begin["offered"]) / cycles
    delivered = (end["delivered"] - begin["delivered"]) / cycles
    links_up = 24 - len(case["failed_links"])
    result = {
        "case": name, "pattern": case["pattern"], "sizes": case["sizes"],
        "failed_links": case["failed_links"], "system_size": env.config.system_size,
        "window_start": begin["cycle"], "window_cycles": cycles,
        "line_gbps": round(gbps(traffic.line), 1), "interface_limited": traffic.limited,
        "offered_gbps": round(gbps(offered), 1), "delivered_gbps": round(gbps(delivered), 1),
        "ratio": round(delivered / offered, 4) if offered else 0.0, "drained": drained,
    }
    shortfalls = []
    for rtl in env.rtl:
        adapter = rtl.adapter_id
        result[f"in_{adapter}_offered_gbps"] = round(gbps(traffic.offered_rate(adapter)), 1)
        result[f"in_{adapter}_gbps"] = round(
            gbps((end[f"accepted_{adapter}"] - begin[f"accepted_{adapter}"]) / cycles), 1)
        result[f"out_{adapter}_offered_gbps"] = round(
            gbps((end[f"toward_{adapter}"] - begin[f"toward_{adapter}"]) / cycles), 1)
        result[f"out_{adapter}_gbps"] = round(
            gbps((end[f"out_{adapter}"] - begin[f"out_{adapter}"]) / cycles), 1)
        load = link_load(env, begin, end, adapter, links_up if adapter == RTL_IDS[0] else 24)
        result.update({f"{key}_{adapter}": round(value, 4) for key, value in load.items()})
        for counter in WINDOW_COUNTERS:
            result[f"window_{counter}_{adapter}"] = (end[f"{counter}_{adapter}"]
                                                     - begin[f"{counter}_{adapter}"])
        result[f"counters_{adapter}"] = {k: v for k, v in counts[adapter].items() if v}

        # Delivered against offered toward each RTL adapter. A window cannot resolve less than
        # the largest packet in flight at its end, which matters where few packets arrive.
        toward = end[f"toward_{adapter}"] - begin[f"toward_{adapter}"]
        got = end[f"delivered_to_{adapter}"] - begin[f"delivered_to_{adapter}"]
        largest = traffic.largest_packets(adapter, toward=True)
        result[f"ratio_{adapter}"] = round(got / toward, 4) if toward else 0.0
        if toward and got < 0.99 * toward - max(largest):
            shortfalls.append(f"adapter {adapter} delivered {got / toward:.4f} of the bytes "
                              f"offered toward it")

        # Check the offered rate, allowing each stream one packet at the window's edge
        wanted = traffic.offered_toward(adapter)
        if not toward:
            problems.append(f"nothing offered toward adapter {adapter} in the window")
        elif toward < OFFER_TOLERANCE * wanted * cycles - sum(largest):
            problems.append(f"only {gbps(toward / cycles):.1f} Gb/s offered toward adapter "
                            f"{adapter} in the window, {gbps(wanted):.1f} configured")
        sent = end[f"offered_by_{adapter}"] - begin[f"offered_by_{adapter}"]
        wanted = traffic.offered_rate(adapter)
        if sent < OFFER_TOLERANCE * wanted * cycles - sum(traffic.largest_packets(adapter, False)):
            problems.append(f"only {gbps(sent / cycles):.1f} Gb/s offered by adapter {adapter} "
                            f"in the window, {gbps(wanted):.1f} configured")

        # Bytes delivered toward the adapter for each credit it granted
        credits = result[f"window_credits_sent_{adapter}"]
        result[f"bytes_per_credit_{adapter}"] = round(got / credits) if credits else 0
    if not offered:
        problems.append("nothing offered in the window")
    elif delivered < 0.99 * offered:
        shortfalls.insert(0, f"delivered {delivered / offered:.4f} of the bytes offered")
    result["shortfalls"] = shortfalls
    result["problems"] = problems[:5]
    result["problem_count"] = len(problems)
    result["window_meets_target"] = cycles >= MIN_WINDOW and warmup >= MIN_WARMUP
    env.log.info(f"PERF_RESULT {json.dumps(result)}")
    out = os.environ.get("AFA_PERF_RESULT")
    if out:
        pathlib.Path(out).write_text(json.dumps(result, indent=1) + "\n")
    return result


async def report_progress(env, start):
    """Log progress and the free buffers of both adapters, to show which queue grows."""
    while True:
        await ClockCycles(env.dut.clk, 2000)
        board = env.scoreboard
        free = []
        for rtl in env.rtl:
            ibuf = await rtl.read(regs.IBUF_FREE_BUFFERS)
            ebuf = await rtl.read(regs.EBUF_FREE_BUFFERS)
            free.append(f"{rtl.prefix.upper()} ibuf {ibuf} ebuf {ebuf}")
            env.samples.append((env.now, rtl.adapter_id, ibuf, ebuf))
        env.log.info(f"cycle {env.now}: offered {board.offered_packets} packets, delivered "
                     f"{board.delivered_packets}, owed {board.outstanding()}, free buffers "
                     + ", ".join(free) + f", peers {env.peer_summary()}")


def case_named(name):
    for case in CASES["throughput"]:
        if case["name"] == name:
            return dict(case)
    raise KeyError(name)


@cocotb.test()
async def throughput(dut):
    """One case named by AFA_PERF_CASE, its window shortened by AFA_PERF_WINDOW and its fields
    replaced by the JSON object in AFA_PERF_OVERRIDE."""
    case = case_named(os.environ["AFA_PERF_CASE"])
    if os.environ.get("AFA_PERF_OVERRIDE"):
        case.update(json.loads(os.environ["AFA_PERF_OVERRIDE"]))
    if os.environ.get("AFA_PERF_WINDOW"):
        case["window"] = int(os.environ["AFA_PERF_WINDOW"])
        case["warmup"] = min(case["warmup"], int(os.environ["AFA_PERF_WINDOW"]))
    else:
        assert case["window"] >= MIN_WINDOW and case["warmup"] >= MIN_WARMUP, (
            f"{case['name']}: a window of {case['window']} cycles after {case['warmup']} of "
            f"warm-up cannot measure the target")
    result = await throughput_case(dut, case)
    assert not result["problems"], f"{case['name']}: {result['problems'][0]}"
    assert not result["shortfalls"], (f"{case['name']}: {result['shortfalls'][0]} over "
                                      f"{result['window_cycles']} cycles")


@cocotb.test()
async def single_packets(dut):
    """One packet at a time of each size between the RTL adapters and a peer."""
    env = PerfEnv(dut, "single_packets", seed="single-packets-fabric")
    await env.bring_up()
    await env.mark_traffic_start()
    a, b = RTL_IDS
    sizes = CASES["single_sizes"]
    routes = [(a, b), (b, a), (a, 2), (2, a)]
    for source, dest in routes:
        for index, length in enumerate(sizes):
            packet = env.make_packet(source, dest, length, port=index % 4, tclass=index % 8)
            env.offer(packet)
            delivered = env.scoreboard.delivered_packets
            for _ in range(100):
                await ClockCycles(dut.clk, 32)
                env.collect_peers()
                if env.scoreboard.delivered_packets > delivered or env.scoreboard.errors:
                    break
            assert env.scoreboard.delivered_packets > delivered, (
                f"{length}-byte packet from {source} to {dest} not delivered in 3,200 cycles")
        env.log.info(f"{len(sizes)} sizes delivered from {source} to {dest}")
    problems, _ = await env.finish()
    assert not problems, problems[0]


@cocotb.test()
async def checks_catch_faults(dut):
    """A wrong length and a changed byte under a good CRC-32 are both reported."""
    env = PerfEnv(dut, "checks_catch_faults", seed="checks-catch-faults-fabric")
    await env.bring_up()
    a, b = RTL_IDS

    # Offer 1,000 bytes to the scoreboard and send 1,001
    packet = env.make_packet(a, b, 1000)
    env.offer(packet)
    packet.data = bytes(1001)
    await wait_errors(env, 1)
    assert "offered with 1000" in env.scoreboard.errors[0], env.scoreboard.errors

    # Change one bit of the next data cell toward B after its CRC-32 was computed
    def tamper(adapter, link, cell):
        if adapter == b and cell.is_data and env.fabric.stats["cells_tampered"] == 0:
            return True
        return False

    env.fabric.tamper_hook = tamper
    env.offer(env.make_packet(2, b, 600))
    await wait_errors(env, 2)
    assert "differs from its pattern" in env.scoreboard.errors[1], env.scoreboard.errors
    env.log.info(f"both faults reported: {env.scoreboard.errors}")


async def wait_errors(env, count, limit=3200):
    for _ in range(limit // 32):
        await ClockCycles(env.dut.clk, 32)
        env.collect_peers()
        if len(env.scoreboard.errors) >= count:
            return
    raise AssertionError(f"fault not reported within {limit} cycles: {env.scoreboard.errors}")


@cocotb.test()
async def short_random(dut):
    """Admissible uniform traffic at part load with mixed sizes, every packet checked."""
    case = dict(CASES["short_random"])
    env = PerfEnv(dut, "short_random", seed="short-random-fabric")
    await env.bring_up()
    await env.mark_traffic_start()
    traffic = Traffic(env, "uniform", tuple(case["sizes"]), seed=case["seed"], load=case["load"],
                      start=env.now)
    progress = cocotb.start_soon(report_progress(env, env.now))
    await drive(env, traffic, env.now + case["cycles"])
    drained = await drain(env, 20000)
    progress.cancel()
    problems, _ = await env.finish()
    board = env.scoreboard
    env.log.info(f"offered {board.offered_packets} packets, delivered {board.delivered_packets}")
    assert board.offered_packets >= case["min_packets"], "too few packets offered"
    assert drained, f"{board.outstanding()} packets still owed"
    assert not problems, problems[0]


# First packet beat to first cell word on a link, for an empty VOQ that holds credit
INGRESS_TARGET = 48


class TopGroupsConfig(SystemConfig):
    """System tables with the VOQ groups moved to the end of the group range, so that a small
    system uses the last groups that the scheduler sweeps."""

    group_shift = 0

    def group_of(self, dest, port):
        groups = self.size["voqs"] // VOQS_PER_GROUP
        return (dest * self.ports_used + port + self.group_shift) % groups


def use_top_groups(env):
    config = env.config
    config.__class__ = TopGroupsConfig
    config.group_shift = config.size["voqs"] // VOQS_PER_GROUP - config.system_size * \
        config.ports_used
    for model in env.peers.values():
        model.sysports = config.sysport_table()
        model.groups = config.groups_of(model.adapter_id)
        model.flow_table = config.flow_table(model.adapter_id)


async def wait_stream(env, key, limit):
    """Wait until every packet of one (destination, source, port, class) stream is delivered."""
    stream = env.scoreboard.streams[key]
    start = env.now
    while stream.owed:
        assert env.now - start < limit, f"stream {key} not delivered in {limit} cycles"
        assert not env.scoreboard.errors, env.scoreboard.errors[0]
        await ClockCycles(env.dut.clk, 16)
        env.collect_peers()


async def measure_ingress(env, dest, port, tclass, length):
    """Warm one VOQ of A, then time a packet into it while it is empty and holds credit."""
    a = RTL_IDS[0]
    rtl = env.rtl[0]
    voq = env.config.voq_base(dest, port) + tclass

    # Pass one packet so the VOQ holds idle credit, and let its status settle
    key = (dest, a, port, tclass)
    env.offer(env.make_packet(a, dest, 1000, port, tclass))
    await wait_stream(env, key, 8000)
    await ClockCycles(env.dut.clk, 2 * env.config.timers["refresh"])
    credit = await rtl.read(regs.credit_address(voq))
    dequeued = await rtl.read(regs.dequeued_address(voq))
    margin = count_diff(credit, dequeued)
    assert margin >= units_of(length), (
        f"VOQ {voq} holds {margin} units of credit, {units_of(length)} needed")

    # Time the first beat from A's accepted bytes and the first cell word from the link's starts
    offered_before = env.scoreboard.offered_by[a]
    starts = [collections.deque(maxlen=4) for _ in range(LINKS)]
    times = {}

    def on_cycle(now):
        bits = rtl.tx_start.value.to_unsigned()
        for link in range(LINKS):
            if bits >> link & 1:
                starts[link].append(now)
        if "accepted" not in times and rtl.bytes_accepted.value.to_unsigned() > offered_before:
            times["accepted"] = now

    original = env.fabric.cell_from_rtl

    def on_cell(adapter, link, header, words, now):
        cell = unpack_header(header)
        if (adapter == a and cell.cell_type == CELL_UNICAST and cell.sop
                and words[0] & 0xFFFFFFFF == packet.ident & 0xFFFFFFFF):
            times["header"] = max(t for t in starts[link] if t <= now - len(words))
            times["link"] = link
        original(adapter, link, header, words, now)

    packet = env.make_packet(a, dest, length, port, tclass)
    env.cycle_hooks.append(on_cycle)
    env.fabric.cell_from_rtl = on_cell
    env.offer(packet)
    try:
        await wait_stream(env, key, 6000)
    finally:
        env.cycle_hooks.remove(on_cycle)
        env.fabric.cell_from_rtl = original
    assert "accepted" in times and "header" in times, f"latency events missing: {times}"

    # The byte count shows a beat one cycle after its handshake, and the link start in its cycle
    latency = times["header"] - times["accepted"] + 1
    env.log.info(f"VOQ {voq} (group {voq // 8}, destination {dest}, port {port}, class "
                 f"{tclass}) with {margin} units of credit: first beat at {times['accepted'] - 1}, "
                 f"header on link {times['link']} at {times['header']}, {latency} cycles")
    return latency


@cocotb.test()
async def ingress_latency(dut):
    """Ingress latency into empty VOQs that hold credit, in several groups, beside 0.8 load."""
    case = dict(CASES["ingress_latency"])
    env = PerfEnv(dut, "ingress_latency", system_size=case["system_size"], ports=case["ports"],
                  seed="ingress-latency-fabric")
    use_top_groups(env)
    await env.bring_up()
    for rtl in env.rtl:
        for addr, expected in regs.sized_defaults(FULL).items():
            value = await rtl.read(addr)
            assert value == expected, f"register {addr:#07x} resets to {value}, not {expected}"
    env.log.info("full-size reset values of the buffer reserves, DEPTH_LIMIT and IDLE_BUDGET "
                 "checked")
    await env.mark_traffic_start()

    # Load A and B on classes that the measured VOQs do not use
    traffic = Traffic(env, "uniform", tuple(case["sizes"]), seed=case["seed"], load=case["load"],
                      start=env.now)
    assert min(tclass for _, _, tclass in case["targets"]) >= 4, "a measured VOQ carries load"
    background = cocotb.start_soon(drive(env, traffic, env.max_cycles))
    progress = cocotb.start_soon(report_progress(env, env.now))
    await ClockCycles(dut.clk, case["warmup"])

    results = []
    for dest, port, tclass in case["targets"]:
        results.append(await measure_ingress(env, dest, port, tclass, case["length"]))
    background.cancel()
    drained = await drain(env, 40000)
    progress.cancel()
    problems, _ = await env.finish()
    env.log.info(f"ingress latency {results} cycles at {case['load']} load, worst {max(results)} "
                 f"(target {INGRESS_TARGET})")
    assert drained, "traffic not drained"
    assert not problems, problems[0]
    assert max(results) <= INGRESS_TARGET, f"ingress latency {max(results)} cycles"

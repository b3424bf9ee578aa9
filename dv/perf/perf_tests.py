"""Full-size top-level and throughput tests"""

import collections
import json
import os
import pathlib
import random

import afa_regs as regs
import cocotb
from cocotb.triggers import ClockCycles

from fault_full_tests import FaultEnv, PathAudit, audit_failure, drain_all
from perf_env import (
    FULL, LINKS, RTL_IDS, PerfEnv, Traffic, gbps, rx_probes, stage_probes,
)
from cell_codec import (  # noqa: E402
    CELL_CREDIT, CELL_REACH, CELL_STATUS, CELL_UNICAST, CREDIT_UNITS, MAX_PKT_UNITS, count_diff,
    units_of, unpack_header,
)
from system_config import VOQS_PER_GROUP, SystemConfig  # noqa: E402

CASES = json.loads((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
                    / "perf_cases.json").read_text())
CONTROL_KINDS = (("status", CELL_STATUS), ("credit", CELL_CREDIT), ("reach", CELL_REACH))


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

# First multicast group of the cases, and the short multicast run of CI
MC_GROUP_BASE = 16
MC_SHORT_WARMUP = 1000
MC_SHORT_WINDOW = 3000


async def snapshot(env):
    """Counters read over APB, then every rate counter at one cycle."""
    values = {}
    for rtl in env.rtl:
        for name in WINDOW_COUNTERS:
            values[f"{name}_{rtl.adapter_id}"] = await rtl.read(WINDOW_COUNTERS[name])
        for name, addr in BUFFER_LEVELS.items():
            values[f"{name}_{rtl.adapter_id}"] = await rtl.read(addr)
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
        values[f"in_flight_{rtl.adapter_id}"] = in_flight(env, rtl.adapter_id)
        values[f"rx_probes_{rtl.adapter_id}"] = rx_probes(rtl)
        values[f"stage_probes_{rtl.adapter_id}"] = stage_probes(rtl)
    values["mc_cells"] = dict(env.fabric.mc_cells)
    values["link_waits"] = {key: list(value) for key, value in env.link_waits.items()}
    values["xoff"] = {f"{k[0]}_{k[1]}": v for k, v in env.xoff_cycles.items()}
    values["words"] = {f"{k[0]}_{k[1]}": v for k, v in env.fabric.control_words.items()}
    values["data_words"] = {f"{k[0]}_{k[1]}": v for k, v in env.fabric.data_words.items()}
    values["control_cells"] = {f"{k[0]}_{k[1]}": v
                               for k, v in env.fabric.control_cells.items()}
    return values


BUFFER_LEVELS = {"ibuf_free": regs.IBUF_FREE_BUFFERS, "stash_used": regs.REORDER_STASH_USED,
                 "ebuf_free": regs.EBUF_FREE_BUFFERS}


def in_flight(env, adapter):
    """Bytes offered toward one RTL adapter and not yet delivered, by where they are, from the
    scoreboard and the fabric's byte counts."""
    board = env.scoreboard
    fabric = env.fabric
    entered = {source: count for (dest, source), count in fabric.bytes_in.items()
               if dest == adapter}
    offered = {source: count for (source, dest), count in board.offered_pair.items()
               if dest == adapter}
    rtl_sources = [source for source in RTL_IDS if source != adapter]
    at_rtl = sum(offered.get(s, 0) - entered.get(s, 0) for s in rtl_sources)
    at_peers = sum(count - entered.get(s, 0) for s, count in offered.items()
                   if s not in RTL_IDS)
    handed = fabric.bytes_out[adapter]
    return {
        "rtl_source": at_rtl,
        "peer_sources": at_peers,
        "fabric": sum(entered.values()) - handed - fabric.bytes_lost[adapter],
        "adapter": handed - board.delivered_to[adapter],
        "total": board.offered_to[adapter] - board.delivered_to[adapter],
    }


def edge_allowance(begin, end, traffic, adapter):
    """Bytes in transit toward an adapter (in the fabric, or handed to it and not yet delivered)
    at the window's end beyond those at its start. Bytes still at their sources never count. The
    allowance is at least one largest packet and at most one largest packet per source."""
    largest = max(traffic.largest_packets(adapter, toward=True))
    sources = {source for source, dest, _ in traffic.streams if adapter in traffic.members(dest)}
    growth = end["fabric"] + end["adapter"] - begin["fabric"] - begin["adapter"]
    return max(largest, min(growth, largest * len(sources)))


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


async def log_credit_held(env):
    """Log C - Q of each RTL adapter's VOQs toward the other, the credit they hold unsent."""
    for rtl, other in zip(env.rtl, reversed(env.rtl)):
        held = []
        for port in range(env.config.ports_used):
            for tclass in range(4):
                voq = env.config.voq_base(other.adapter_id, port) + tclass
                credit = await rtl.read(regs.credit_address(voq))
                dequeued = await rtl.read(regs.dequeued_address(voq))
                held.append(((credit - dequeued + (1 << 23)) & 0xFFFFFF) - (1 << 23))
        env.log.info(f"adapter {rtl.adapter_id} VOQs toward {other.adapter_id} hold C - Q of "
                     f"{held} units at the end of the window")


def multicast_groups(env, case):
    """Groups of each RTL adapter: the other RTL adapter and peers drawn by the case's seed, each
    member on the group's port."""
    spec = case["multicast"]
    rng = random.Random(f"{case['seed']}-groups")
    peers = list(range(len(RTL_IDS), env.config.system_size))
    ports = env.config.ports_used
    for index, source in enumerate(RTL_IDS):
        other = RTL_IDS[1 - index]
        for number in range(spec["groups"]):
            group = MC_GROUP_BASE + index * spec["groups"] + number
            members = [other] + rng.sample(peers, spec["members"] - 1)
            env.config.mc_groups[group] = {member: number % ports for member in members}
            env.mc_sources[group] = source


# Counters that a link failed during the traffic may move, and whose losses the path audit
# checks instead
FAILURE_COUNTERS = (
    "gap_timeouts", "abandoned_cells", "dropped_link_down", "down_count", "crc_errors",
    "mc_discards", "open_discards", "dropped_cells", "cells_lost_link_down",
    "cells_in_on_down_link", "rtl_cells_on_down_link", "cells_cut")


async def throughput_case(dut, case):
    name = case["name"]
    failure = case.get("fail_during")
    diagnose = case.get("diagnose", False)
    env_class = FaultEnv if failure or diagnose else PerfEnv
    env = env_class(dut, name, system_size=case.get("system_size", 16),
                    ports=case.get("ports", 4), model_period=case.get("model_period", 16),
                    seed=f"{name}-fabric", shaper_rate=case.get("shaper_rate"),
                    fabric_args=case.get("fabric"))
    if "multicast" in case:
        multicast_groups(env, case)
    await env.bring_up()
    if failure or diagnose:
        env.fabric.record_paths()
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
                      low_flows=case.get("low_flows"), classes=case.get("classes", (0, 3)),
                      multicast=case.get("multicast"))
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
    if failure:
        await ClockCycles(dut.clk, failure["after"])
        fail_at = env.now
        failed = (failure["adapter"], failure["link"])
        env.fabric.fail_link(*failed, line="pcs", now=fail_at)
        env.log.info(f"cycle {fail_at}: link {failed[1]} of adapter {failed[0]} failed")
        await ClockCycles(dut.clk, window - failure["after"])
    else:
        await ClockCycles(dut.clk, window)
    end = await snapshot(env)
    await log_credit_held(env)
    await offer
    if failure:
        drained = await drain_all(env, case.get("drain", 40000))
    else:
        drained = await drain(env, case.get("drain", 40000))
    progress.cancel()
    expected = FAILURE_COUNTERS if failure else ()
    problems, counts = await env.finish(expected=expected, audited=bool(failure))
    if failure:
        # Every lost packet or copy must have had a cell on the failed link
        bound = env.config.timers["gap_timeout"] + 425
        audit_problems, slow, figures = await audit_failure(env, {failed}, fail_at, bound)
        for text in audit_problems[:20]:
            env.log.error(text)
        problems += audit_problems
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

        # Delivered against offered toward each RTL adapter, with the bytes in transit counted
        # the same way at both edges of the window
        toward = end[f"toward_{adapter}"] - begin[f"toward_{adapter}"]
        got = end[f"delivered_to_{adapter}"] - begin[f"delivered_to_{adapter}"]
        largest = traffic.largest_packets(adapter, toward=True)
        edge = edge_allowance(begin[f"in_flight_{adapter}"], end[f"in_flight_{adapter}"],
                              traffic, adapter)
        result[f"ratio_{adapter}"] = round(got / toward, 4) if toward else 0.0
        result[f"ratio_edge_{adapter}"] = round((got + edge) / toward, 4) if toward else 0.0
        if toward and got + edge < 0.99 * toward:
            shortfalls.append(f"adapter {adapter} delivered {got / toward:.4f} of the bytes "
                              f"offered toward it, {(got + edge) / toward:.4f} with the bytes in "
                              f"transit at the window's edges")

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

        # Bytes owed toward the adapter at both edges of the window, and its buffer levels
        for edge, values in (("begin", begin), ("end", end)):
            result[f"in_flight_{edge}_{adapter}"] = values[f"in_flight_{adapter}"]
            result[f"levels_{edge}_{adapter}"] = {name: values[f"{name}_{adapter}"]
                                                  for name in BUFFER_LEVELS}

        # Bytes delivered toward the adapter for each credit it granted
        credits = result[f"window_credits_sent_{adapter}"]
        result[f"bytes_per_credit_{adapter}"] = round(got / credits) if credits else 0
    if not offered:
        problems.append("nothing offered in the window")
    elif delivered < 0.99 * offered:
        shortfalls.insert(0, f"delivered {delivered / offered:.4f} of the bytes offered")
    if "multicast" in case:
        result.update(multicast_figures(env, traffic, begin, end, cycles))
    if failure:
        result.update({"fail_at": fail_at, "failed_link": list(failed),
                       "slow_streams": slow[:5]})
        result.update({key: value for key, value in figures.items()
                       if key != "delivery_latency"})
    samples = [queues for cycle, queues in env.queue_samples
               if begin["cycle"] <= cycle <= end["cycle"]]
    for index, adapter in enumerate(RTL_IDS):
        result[f"queue_most_{adapter}"] = max((q[index][1] for q in samples), default=0)
        result[f"queue_wait_{adapter}"] = max((q[index][2] for q in samples), default=0)
    # Cycles each working link of an RTL adapter had a cell ready in the fabric, and of them the
    # cycles held by the adapter's XOFF, by a link not ready and by the four testbench slots
    for adapter in RTL_IDS:
        waits = {}
        for link in range(24):
            key = (adapter, link)
            after = end["link_waits"].get(key, [0, 0, 0, 0])
            before = begin["link_waits"].get(key, [0, 0, 0, 0])
            counts = [a - b for a, b in zip(after, before)]
            if counts[0]:
                waits[link] = [round(count / cycles, 3) for count in counts]
        result[f"link_waits_{adapter}"] = waits

    # Receive stages behind the arbiter: cycles a cycle, over the window
    for adapter in RTL_IDS:
        after = end[f"stage_probes_{adapter}"]
        before = begin[f"stage_probes_{adapter}"]
        result[f"rx_stages_{adapter}"] = {name: round((after[name] - before[name]) / cycles, 3)
                                          for name in after}

    # Receive arbiter: cycles or links a cycle, over the window
    for adapter in RTL_IDS:
        after = end[f"rx_probes_{adapter}"]
        before = begin[f"rx_probes_{adapter}"]
        result[f"rx_arbiter_{adapter}"] = {
            name: after[name] if name.endswith(("_peak", "_total"))
            else round((after[name] - before[name]) / cycles, 3) for name in after}
        result[f"rx_arbiter_{adapter}"]["control_drops_in_window"] = \
            after["control_drops_total"] - before["control_drops_total"]
        dropped = result[f"rx_arbiter_{adapter}"]["control_drops_in_window"]
        if dropped:
            problems.append(f"adapter {adapter} dropped {dropped} control cells at full receive "
                            "queues in the window")
    unnamed = collections.Counter()
    for (source, _, _), count in env.fabric.unnamed.items():
        unnamed["rtl" if source in RTL_IDS else "peers"] += count
    result["cells_on_unnamed_links"] = dict(unnamed)
    lost = collections.Counter((key[1], key[0], key[3]) for key, _ in env.scoreboard.lost)
    result["lost_by_stream"] = [[*key, count] for key, count in lost.most_common(10)]
    if diagnose:
        result["lost_cells"] = lost_cell_report(env)
    result["shortfalls"] = shortfalls
    result["problems"] = problems[:5]
    result["problem_count"] = len(problems)
    result["window_meets_target"] = cycles >= MIN_WINDOW and warmup >= MIN_WARMUP
    env.log.info(f"PERF_RESULT {json.dumps(result)}")
    out = os.environ.get("AFA_PERF_RESULT")
    if out:
        pathlib.Path(out).write_text(json.dumps(result, indent=1) + "\n")
    return result


def lost_cell_report(env):
    """Links and times of the cells of every packet lost toward an RTL adapter, and the fabric
    transit of every unicast cell toward it, by the link it arrived on."""
    audit = PathAudit(env)
    gap = env.config.timers["gap_timeout"]
    report = {}
    for adapter in RTL_IDS:
        uplinks = collections.Counter()
        downlinks = collections.Counter()
        sources = collections.Counter()
        examples = []
        packets = []
        spread_over_gap = 0
        for key, (ident, length, _) in env.scoreboard.unfinished():
            if key[0] != adapter:
                continue
            sources[(key[1], key[3])] += 1
            cells = []
            recorded = audit.cells_of(key, ident, length)
            for _, path in recorded:
                if path is None:
                    uplinks["never sent"] += 1
                    continue
                uplinks[path.uplink[1]] += 1
                arrived = [(link, time) for dest, link, time in path.downlinks if dest == adapter]
                for link, time in arrived:
                    downlinks[link] += 1
                cells.append((path, arrived))
                if len(examples) < 12:
                    examples.append({"packet": ident, "source": key[1], "class": key[3],
                                     "seq": path.cell.seq, "uplink": list(path.uplink),
                                     "sent": path.sent, "arrived": arrived, "lost": path.lost})

            # Sum up the packet by the spread of its arrivals and its slowest cell
            times = [arrived[0][1] for _, arrived in cells if arrived]
            spread = max(times) - min(times) if times else None
            spread_over_gap += spread is not None and spread > gap
            if len(packets) >= 40:
                continue
            slowest = max((cell for cell in cells if cell[1]),
                          key=lambda cell: cell[1][0][1] - cell[0].sent, default=None)
            packets.append({
                "packet": ident, "source": key[1], "class": key[3],
                "mcast": int(isinstance(key[2], tuple)),
                "cells": len(recorded), "recorded": len(cells),
                "sent": min((path.sent for path, _ in cells), default=None),
                "arrival_spread": spread,
                "not_arrived": sum(1 for _, arrived in cells if not arrived),
                "lost_on": sorted({tuple(loss[:3]) for path, _ in cells for loss in path.lost}),
                "slowest": None if slowest is None else {
                    "seq": slowest[0].cell.seq, "uplink": list(slowest[0].uplink),
                    "sent": slowest[0].sent, "link": slowest[1][0][0],
                    "arrived": slowest[1][0][1]},
            })

        # Transit of every unicast cell toward the adapter, by its arrival link
        transit = collections.defaultdict(list)
        for paths in env.fabric.paths.values():
            for path in paths:
                if path.cell.cell_type != CELL_UNICAST or path.cell.dest != adapter:
                    continue
                for dest, link, time in path.downlinks:
                    if dest == adapter:
                        transit[link].append(time - path.sent)
        report[adapter] = {
            "lost_packets_by_context": [[*k, v] for k, v in sources.most_common(10)],
            "lost_packets": packets,
            "arrival_spread_over_gap": spread_over_gap,
            "cells_by_uplink": {str(k): v for k, v in sorted(uplinks.items(), key=str)},
            "cells_by_downlink": dict(sorted(downlinks.items())),
            "transit_by_downlink": {
                link: {"cells": len(times), "mean": round(sum(times) / len(times)),
                       "max": max(times), "over_gap": sum(1 for t in times if t > gap)}
                for link, times in sorted(transit.items())},
            "control_cells_by_downlink": {
                link: {kind: env.fabric.control_by_link[(adapter, link, cell_type)]
                       for kind, cell_type in CONTROL_KINDS}
                for link in range(24) if env.fabric.ports[(adapter, link)].up},
            "examples": examples,
        }
        env.log.info(f"lost toward {adapter}: {report[adapter]}")
    return report


def multicast_figures(env, traffic, begin, end, cycles):
    """Multicast cells a cycle each RTL adapter sent over the window, the links that carried
    them, and the copies offered and delivered over the run."""
    figures = {}
    for adapter in RTL_IDS:
        per_link = [end["mc_cells"].get((adapter, link), 0)
                    - begin["mc_cells"].get((adapter, link), 0) for link in range(24)]
        figures[f"mc_offered_gbps_{adapter}"] = round(gbps(traffic.multicast_rate(adapter)), 1)
        figures[f"mc_cells_per_cycle_{adapter}"] = round(sum(per_link) / cycles, 4)
        figures[f"mc_links_{adapter}"] = sum(1 for count in per_link if count)
        figures[f"mc_link_cells_{adapter}"] = per_link
        flows = collections.Counter()
        for (source, _, _), links in env.fabric.mc_flow_links.items():
            if source == adapter:
                for link in links:
                    flows[link] += 1
        figures[f"mc_link_flows_{adapter}"] = [flows[link] for link in range(24)]
    board = env.scoreboard
    figures["copies_offered"] = board.copies_offered
    figures["copies_delivered"] = board.copies_delivered
    env.log.info(f"multicast: {figures}")
    return figures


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
        queues = [fabric_queues(env, adapter) for adapter in RTL_IDS]
        env.queue_samples.append((env.now, queues))
        env.log.info(f"cycle {env.now}: offered {board.offered_packets} packets, delivered "
                     f"{board.delivered_packets}, owed {board.outstanding()}, free buffers "
                     + ", ".join(free) + f", peers {env.peer_summary()}, fabric queues toward "
                     f"A and B (cells fewest, most, oldest ready wait) {queues}")


def fabric_queues(env, adapter):
    """Fewest and most cells waiting in the fabric toward one working link of an RTL adapter,
    and the longest that a cell ready to leave has waited."""
    depths = []
    wait = 0
    for port in env.fabric.rtl_ports[adapter]:
        if not port.up:
            continue
        depths.append(len(port.queue))
        ready = [item[0] for item in port.queue if item[0] <= env.now]
        if ready:
            wait = max(wait, env.now - min(ready))
    return (min(depths), max(depths), wait)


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
async def multicast_copies(dut):
    """Multicast of both RTL adapters over a short window, every copy checked at every member."""
    case = case_named("multicast-mix-up")
    case.update(warmup=MC_SHORT_WARMUP, window=MC_SHORT_WINDOW)
    result = await throughput_case(dut, case)
    assert not result["problems"], f"{case['name']}: {result['problems'][0]}"
    assert result["copies_offered"] > 0, "no multicast copy offered"
    assert result["copies_delivered"] == result["copies_offered"], (
        f"{result['copies_delivered']} of {result['copies_offered']} copies delivered")
    for adapter in RTL_IDS:
        assert result[f"mc_cells_per_cycle_{adapter}"] > 0, f"adapter {adapter} sent no multicast"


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


def idle_budget_for_all_flows(config):
    """IDLE_BUDGET in units that lets every flow from another adapter hold its largest idle
    credit at once, within the egress buffer above its reserve."""
    flows = (config.system_size - 1) * config.ports_used * config.size["classes"]
    budget = flows * (CREDIT_UNITS - 1 + MAX_PKT_UNITS)
    room = (config.size["ebufs"] - regs.BUFFER_RESERVE_DEFAULT) * (
        regs.CELL_BYTES // regs.UNIT_BYTES)
    assert budget <= room, f"idle credit of {flows} flows ({budget} units) exceeds {room} units"
    return budget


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
    if dest in env.peers:
        charged = env.peers[dest].idle_credit()
    else:
        charged = await env.rtl[RTL_IDS.index(dest)].read(regs.ESCHED_IDLE_TOTAL)
    assert margin >= units_of(length), (
        f"VOQ {voq} holds {margin} units of credit, {units_of(length)} needed, with {charged} "
        f"units of idle credit charged at adapter {dest}")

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
    env.log.info("full-size reset values of the buffer reserves, FULL_LEVEL, DEPTH_LIMIT and "
                 "IDLE_BUDGET checked")

    # Size IDLE_BUDGET at every adapter so each flow from another adapter can hold idle credit
    budget = idle_budget_for_all_flows(env.config)
    for rtl in env.rtl:
        await rtl.write(regs.ESCHED_IDLE_BUDGET, budget)
    env.config.idle_budget = budget
    env.log.info(f"IDLE_BUDGET {budget} units at every adapter, against "
                 f"{regs.idle_budget_default(FULL)} after reset")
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

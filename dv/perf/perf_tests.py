"""Full-size top-level and throughput tests"""

import json
import os
import pathlib

import afa_regs as regs
import cocotb
from cocotb.triggers import ClockCycles

from perf_env import RTL_IDS, PerfEnv, Traffic, gbps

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
    "credits_sent", "credit_cells", "cells_sent", "credits_accepted", "status_sent", "resends",
    "released")}
WINDOW_COUNTERS["hold_cycles"] = regs.REORDER_HOLD_CYCLES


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
    values["xoff"] = {f"{k[0]}_{k[1]}": v for k, v in env.xoff_cycles.items()}
    values["words"] = {f"{k[0]}_{k[1]}": v for k, v in env.fabric.control_words.items()}
    values["data_words"] = {f"{k[0]}_{k[1]}": v for k, v in env.fabric.data_words.items()}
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
    for side in ("adapter", "fabric"):
        key = f"{side}_{adapter}"
        result[f"xoff_{side}"] = (end["xoff"].get(key, 0) - begin["xoff"].get(key, 0)) / (cycles * links_up)
    return result


async def throughput_case(dut, case):
    name = case["name"]
    env = PerfEnv(dut, name, system_size=case.get("system_size", 16),
                  model_period=case.get("model_period", 16), seed=f"{name}-fabric",
                  shaper_rate=case.get("shaper_rate"), fabric_args=case.get("fabric"))
    await env.bring_up()
    for link in case["failed_links"]:
        env.fail_link(RTL_IDS[0], link)
    traffic = Traffic(env, case["pattern"], tuple(case["sizes"]), seed=case["seed"],
                      load=case.get("load", 1.0), start=env.now,
                      low_rate_peers=case.get("low_rate_peers", 0),
                      low_rate=case.get("low_rate", 0.0))
    warmup = case["warmup"]
    window = case["window"]
    start = env.now
    env.log.info(f"{name}: {case['pattern']} traffic, {case['sizes']} bytes, line "
                 f"{gbps(traffic.line):.0f} Gb/s ({'interface maximum' if traffic.limited else '800 Gb/s'}), "
                 f"failed links {case['failed_links']}, warm-up {warmup}, window {window}")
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
        problems.append(f"{env.scoreboard.outstanding()} packets still owed after the drain")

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
        "ratio": round(delivered / offered, 4) if offered else 0.0,
        "problems": problems[:5], "drained": drained,
    }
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
                     + ", ".join(free))


def case_named(name):
    for case in CASES["throughput"]:
        if case["name"] == name:
            return dict(case)
    raise KeyError(name)


@cocotb.test()
async def throughput(dut):
    """One throughput case, named by AFA_PERF_CASE, with its window shortened by AFA_PERF_WINDOW."""
    case = case_named(os.environ["AFA_PERF_CASE"])
    if os.environ.get("AFA_PERF_DELAY"):
        low, high, jitter = (int(v) for v in os.environ["AFA_PERF_DELAY"].split(","))
        case["fabric"] = {"min_delay": low, "max_delay": high, "jitter": jitter}
    if os.environ.get("AFA_PERF_SHAPER"):
        case["shaper_rate"] = int(os.environ["AFA_PERF_SHAPER"])
    if os.environ.get("AFA_PERF_WINDOW"):
        case["window"] = int(os.environ["AFA_PERF_WINDOW"])
        case["warmup"] = min(case["warmup"], int(os.environ["AFA_PERF_WINDOW"]))
    result = await throughput_case(dut, case)
    assert not result["problems"], f"{case['name']}: {result['problems'][0]}"
    assert result["ratio"] >= 0.99, (f"{case['name']}: delivered {result['ratio']:.4f} of offered "
                                     f"over {result['window_cycles']} cycles")


@cocotb.test()
async def single_packets(dut):
    """One packet at a time of each size between the RTL adapters and a peer."""
    env = PerfEnv(dut, "single_packets", seed="single-packets-fabric")
    await env.bring_up()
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
async def short_random(dut):
    """Admissible uniform traffic at part load with mixed sizes, every packet checked."""
    case = dict(CASES["short_random"])
    env = PerfEnv(dut, "short_random", seed="short-random-fabric")
    await env.bring_up()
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

"""Top-level test of two synthesized adapters on the fabric model"""

import json
import pathlib

import cocotb

from pair_env import RTL_IDS, PairEnv

CASES = json.loads((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
                    / "gate_cases.json").read_text())
A, B = RTL_IDS


@cocotb.test()
async def gate_pair_traffic(dut):
    """Packets from A to B and from B to A through the Clos model, checked byte for byte."""
    case = CASES["pair_traffic"]
    env = PairEnv(dut, "gate_pair_traffic", max_cycles=case["max_cycles"])
    await env.bring_up()

    # Send each size both ways at once, then wait for both to arrive
    for index, size in enumerate(case["packet_sizes"]):
        port = index % env.config.ports_used
        tclass = index % 8
        env.offer(env.packet(A, B, size, port=port, tclass=tclass, seed=f"gate-ab-{size}"))
        env.offer(env.packet(B, A, size, port=port, tclass=tclass, seed=f"gate-ba-{size}"))
        delivered = await env.wait_idle(case["idle_limit"])
        assert delivered, f"{size}-byte packets not delivered both ways by cycle {env.now}"
        env.log.info(f"{size}-byte packets delivered both ways at cycle {env.now}")

    # Send a burst each way, so that cells of several packets share the links
    for index, size in enumerate(case["burst_sizes"]):
        port = index % env.config.ports_used
        tclass = index % 8
        env.offer(env.packet(A, B, size, port=port, tclass=tclass, seed=f"gate-burst-ab-{index}"))
        env.offer(env.packet(B, A, size, port=port, tclass=tclass, seed=f"gate-burst-ba-{index}"))
    delivered = await env.wait_idle(case["idle_limit"])
    assert delivered, f"burst of {len(case['burst_sizes'])} packets each way not delivered"
    env.log.info(f"burst delivered both ways at cycle {env.now}")

    # Check the owed packets, counters and link words, then the delivery count
    await env.finish()
    offered = 2 * (len(case["packet_sizes"]) + len(case["burst_sizes"]))
    assert env.scoreboard.delivered == offered, \
        f"{env.scoreboard.delivered} of {offered} packets delivered"
    env.log.info(f"{offered} packets delivered intact, {env.scoreboard.delivered_bytes} bytes")

"""Full-size egress latency"""

import collections
import json
import os
import pathlib
import random

import cocotb
from cocotb.triggers import ClockCycles

from perf_env import LINKS, RTL_IDS, CellFabric, PerfEnv
from cell_codec import CELL_CREDIT, CELL_STATUS, CELL_UNICAST  # noqa: E402

# Last word of a packet's last cell on a link to its first output beat
EGRESS_TARGET = 40

# Runs of the test, each a seed of its own
LOOP_DELAY = 30
KIND_NAMES = {CELL_UNICAST: "data", CELL_STATUS: "status", CELL_CREDIT: "credit"}
RUN_PACKETS = 24
RUN_SEEDS = ("egress-loop-ash", "egress-loop-beech", "egress-loop-cherry", "egress-loop-damson",
             "egress-loop-elder", "egress-loop-fig", "egress-loop-guelder", "egress-loop-hawthorn")
SIZES = (7168, 9216)
GAP = (0, 100)
DELIVERY_LIMIT = 4000
WARM_LIMIT = 6000


class LoopFabric(CellFabric):
    """Fabric that returns every cell of an RTL adapter for itself on the link it left on, after
    the same delay, and keeps each cell handed to an RTL link in order."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.handed = collections.defaultdict(collections.deque)

    def route(self, source, dest, cell, now):
        if dest != source.adapter:
            super().route(source, dest, cell, now)
            return
        self.loop_back(source, cell, now, LOOP_DELAY)

    def next_for(self, port, now, adapter_xoff):
        cell = super().next_for(port, now, adapter_xoff)
        if cell is not None and port.adapter in self.rtl_ports:
            self.handed[(port.adapter, port.link)].append(cell)
        return cell


class ArrivalWatch:
    """Cycle at which the last word of each cell enters a receive link of one RTL adapter, and
    the cycle of its first output beat after a mark."""

    def __init__(self, env, rtl):
        self.env = env
        self.rtl = rtl
        self.rx_ends = getattr(env.dut, f"{rtl.prefix}_rx_ends")
        self.ends = [0] * LINKS
        self.data_cells = []
        self.sent = []
        self.before = {}
        self.last_kind = {}
        self.delivered_mark = None
        self.first_beat = None
        env.cycle_hooks.append(self.sample)
        env.fabric.rtl_cell_listeners.append(self.on_sent)

    def on_sent(self, adapter, link, cell):
        if adapter != self.rtl.adapter_id:
            return
        if cell.cell_type == CELL_UNICAST:
            self.sent.append((link, cell.seq))
            self.before[cell.seq] = self.last_kind.get(link)
        self.last_kind[link] = KIND_NAMES.get(cell.cell_type, "other")

    def mark(self):
        """Forget the cells seen so far and wait for the next output beat."""
        self.data_cells = []
        self.sent = []
        self.before = {}
        self.delivered_mark = self.rtl.bytes_delivered.value.to_unsigned()
        self.first_beat = None

    def sample(self, now):
        value = self.rx_ends.value.to_unsigned()
        handed = self.env.fabric.handed
        for link in range(LINKS):
            count = value >> (8 * link) & 0xFF
            finished = (count - self.ends[link]) % 256
            self.ends[link] = count
            for _ in range(finished):
                cell = handed[(self.rtl.adapter_id, link)].popleft()
                if cell.cell_type == CELL_UNICAST:
                    self.data_cells.append((now, link, cell))

        # Take the first beat from the byte count, which moves one cycle after its handshake
        if self.first_beat is None and self.delivered_mark is not None:
            if self.rtl.bytes_delivered.value.to_unsigned() != self.delivered_mark:
                self.first_beat = now - 1


def late_cells(cells, before):
    """Cells that ended after a cell with a higher sequence number, as (seq, link, cycles
    behind, kind of the cell sent before it on its link), most behind first."""
    late = []
    for end, link, cell in cells:
        overtaken = [other_end for other_end, _, other in cells
                     if other.seq > cell.seq and other_end < end]
        if overtaken:
            late.append((cell.seq, link, end - min(overtaken), before.get(cell.seq)))
    return sorted(late, key=lambda item: -item[2])


async def send_one(env, watch, length, port, tclass):
    """Send one packet from A to A and return its egress latency and its arrivals."""
    a = RTL_IDS[0]
    board = env.scoreboard
    delivered = board.delivered_packets
    errors = len(board.errors)
    watch.mark()
    packet = env.make_packet(a, a, length, port, tclass)
    env.offer(packet)
    start = env.now
    while board.delivered_packets == delivered and len(board.errors) == errors:
        assert env.now - start < DELIVERY_LIMIT, (
            f"packet {packet.ident} of {length} bytes not delivered in {DELIVERY_LIMIT} cycles")
        await ClockCycles(env.dut.clk, 4)
    assert len(board.errors) == errors, board.errors[-1]
    assert board.outstanding() == 0, f"packet {packet.ident} delivered out of order"

    cells = sorted((item for item in watch.data_cells if item[2].source == a),
                   key=lambda item: item[0])
    expected = -(-length // 256)
    returned = sorted((link, cell.seq) for _, link, cell in cells)
    assert len(cells) >= expected, (
        f"packet {packet.ident}: {len(cells)} data cells returned, at least {expected} expected")
    assert returned == sorted(watch.sent), (
        f"packet {packet.ident}: {len(watch.sent)} data cells sent, {len(cells)} returned on "
        f"their links")
    assert watch.first_beat is not None, f"packet {packet.ident}: first output beat not seen"

    # Count from the cycle the last word is on the link to the cycle of the first beat
    last_end = cells[-1][0]
    latency = watch.first_beat - last_end
    return packet.ident, latency, cells


@cocotb.test()
async def egress_latency_full(dut):
    """In-order jumbo packets to the adapter itself over a fabric that adds no skew."""
    env = PerfEnv(dut, "egress_latency_full", system_size=2, seed="egress-loop-fabric",
                  fabric_class=LoopFabric)
    watch = ArrivalWatch(env, env.rtl[0])
    await env.bring_up()
    await env.mark_traffic_start()
    ports = env.config.ports_used

    # Start every class context at once, because a new context holds its first arrivals for
    # SKEW_HOLD before it knows its start
    board = env.scoreboard
    classes = env.config.size["classes"]
    for tclass in range(classes):
        env.offer(env.make_packet(RTL_IDS[0], RTL_IDS[0], SIZES[0], tclass % ports, tclass))
    start = env.now
    while board.delivered_packets < classes and not board.errors:
        assert env.now - start < WARM_LIMIT, f"{board.delivered_packets} of {classes} warm-up " \
            f"packets delivered in {WARM_LIMIT} cycles"
        await ClockCycles(dut.clk, 16)
    assert not board.errors, board.errors[0]
    env.log.info(f"{classes} class contexts started by cycle {env.now}")

    worst = []
    over = []
    for seed in RUN_SEEDS:
        rng = random.Random(seed)
        latencies = []
        for index in range(RUN_PACKETS):
            await ClockCycles(dut.clk, rng.randint(*GAP))
            length = rng.randint(*SIZES)
            tclass = rng.randrange(env.config.size["classes"])
            ident, latency, cells = await send_one(env, watch, length, index % ports, tclass)
            latencies.append(latency)
            if latency > EGRESS_TARGET:
                late = late_cells(cells, watch.before)
                over.append((seed, ident, latency))
                env.log.info(f"{seed}: packet {ident} of {length} bytes, {len(cells)} cells, "
                             f"first beat {latency} cycles after its last cell, late cells "
                             f"(seq, link, cycles behind, cell sent before it) {late[:4]}")
        worst.append(max(latencies))
        env.log.info(f"{seed}: {RUN_PACKETS} packets, egress latency {min(latencies)} to "
                     f"{max(latencies)} cycles, median {sorted(latencies)[RUN_PACKETS // 2]}")

    problems, _ = await env.finish()
    env.log.info(f"worst egress latency of each run {worst} cycles (target {EGRESS_TARGET}), "
                 f"{len(over)} packets over the target in "
                 f"{len({seed for seed, _, _ in over})} of {len(RUN_SEEDS)} runs")
    out = os.environ.get("AFA_EGRESS_RESULT")
    if out:
        result = {"worst": worst, "over": over, "problems": problems[:5]}
        pathlib.Path(out).write_text(json.dumps(result, indent=1) + "\n")
    assert not problems, problems[0]
    assert not over, (f"egress latency above {EGRESS_TARGET} cycles for {len(over)} packets, "
                      f"worst {max(latency for _, _, latency in over)}, first {over[0]}")

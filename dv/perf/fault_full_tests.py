"""Link-fault and control-loss tests on the full-size pair"""

import bisect
import collections
import json
import os
import pathlib

import cocotb
from cocotb.triggers import ClockCycles

import afa_regs as regs
from perf_env import (
    FAST_TIMERS, LINKS, RTL_IDS, CellFabric, PerfEnv, PerfScoreboard, Traffic, pattern_bytes,
)

# perf_env puts the model folder on the path
from adapter_model import Packet, split_packed  # noqa: E402
from cell_codec import (  # noqa: E402
    CELL_BYTES, CELL_CREDIT, CELL_MCAST, CELL_STATUS, CELL_UNICAST, CONTROL_TYPES, PACK_MAX_BYTES,
    WORD_BYTES, check_cell, decode_cell, header_ok, parse_credit, parse_status, payload_words,
    unpack_header,
)
from system_config import VOQS_PER_GROUP  # noqa: E402

CASES = json.loads((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
                    / "fault_full_cases.json").read_text())

A, B = RTL_IDS
REFRESH = 425
EXCLUDE_TARGET = 32
SILENCE_CYCLES = 64
BURST_ERRORS = 4
REJOIN_WINDOW = 700
LATENCY_SPAN = 1000
OPEN_LIMIT = 8000

# Cells that left the failed link this long before the failure may still be lost inside the
# receiver's pipeline, so they count as carried by that link
LINK_WINDOW = 300

# A cell handed to a link this long before the failure may still be on the wire, so a failure of
# that link cuts it
CUT_WINDOW = 40


def case_named(name):
    for case in CASES["link"]:
        if case["name"] == name:
            return dict(case)
    raise KeyError(name)


def save_result(name, result):
    folder = os.environ.get("AFA_FAULT_RESULTS")
    if folder:
        path = pathlib.Path(folder)
        path.mkdir(parents=True, exist_ok=True)
        (path / f"{name}.json").write_text(json.dumps(result, indent=1) + "\n")


# Fabric, scoreboard and environment with the fault hooks
class FaultFabric(CellFabric):
    """Cell fabric that also records cells sent on down links, cut cells and the links that
    carried each cell toward an RTL adapter."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.start_of = None
        self.sent_at = None
        self.picked = None
        self.handed = collections.Counter()
        self.rtl_sent_listeners = []

    def step(self, now, tick_models=True):
        # Bring up the links whose idle hold has ended, as the pair fabric does
        for port in [p for p in self.restoring if now >= p.restore_at]:
            self.restoring.remove(port)
            port.up = True
            port.line = "ok"
            port.restore_at = None
        super().step(now, tick_models)

    def note_sent(self, cell, adapter, link, now):
        return super().note_sent(cell, adapter, link, self.sent_at if self.sent_at else now)

    def next_for(self, port, now, adapter_xoff):
        cell = super().next_for(port, now, adapter_xoff)
        self.picked = cell
        return cell

    def cell_to_rtl(self, port, now):
        self.picked = None
        corrupted = self.stats["cells_corrupted"]
        value = super().cell_to_rtl(port, now)
        if value is None:
            return None
        self.handed[(port.adapter, port.link)] += 1
        cell = self.picked
        if cell is not None and cell.is_data:
            self.note_downlink(cell, port, now)
            if self.stats["cells_corrupted"] > corrupted:
                self.note_lost(cell, "corrupted", port, now)
        return value

    def cell_from_rtl(self, adapter, link, header, words, now):
        port = self.ports[(adapter, link)]
        start = self.start_of(adapter, link, now, len(words))
        good_header = header_ok(header)
        length = unpack_header(header).length if good_header else 0
        cut = good_header and 0 < length <= CELL_BYTES and len(words) < payload_words(length)
        accepting = port.up or port.line == "idle"
        for listener in self.rtl_sent_listeners:
            listener(adapter, link, header, start, cut, accepting)

        # A cut is allowed only on a failed link or after the adapter took the link down
        if cut:
            window = port.adapter_down
            cut_at = start + len(words) + 1
            if accepting and (window is None or not window[0] <= cut_at < window[1]):
                self.framing(port, f"cell cut after {len(words)} words at cycle {cut_at}", now)
                return
            self.cut_cell(port, header, words, start, now)
            return
        # Take the cell, also on a returning link that sends idle words but already accepts
        if accepting:
            port.rx_header = header
            port.rx_words = words
            port.rx_start = start
            counter = self.control_words if header >> 125 in CONTROL_TYPES else self.data_words
            counter[("tx", adapter)] += 1 + len(words)
            self.sent_at = start
            try:
                self.rtl_cell(port, now)
            finally:
                self.sent_at = None
            return

        # Record a whole cell sent on a failed link as lost there
        if self.paths is None or check_cell(header, words):
            return
        cell = decode_cell(header, words)
        if not cell.is_data:
            return
        self.stats["cells_in_on_down_link"] += 1
        path = self.note_sent(cell, adapter, link, start)
        path.lost.append(("uplink down", adapter, link, now))


class HistoryScoreboard(PerfScoreboard):
    """Scoreboard that keeps the cycle of every good delivery."""

    def __init__(self, log):
        super().__init__(log)
        self.history = []

    def deliver(self, dest, source, port, tclass, ident, length, faults, now):
        errors = len(self.errors)
        super().deliver(dest, source, port, tclass, ident, length, faults, now)
        if len(self.errors) == errors:
            self.history.append(((dest, source, port, tclass), ident, length, now))

    def unfinished(self):
        """Lost packets, and packets still owed at the end, as (stream, (ident, length, time))."""
        owed = [(key, item) for key, stream in self.streams.items() for item in stream.owed]
        return list(self.lost) + owed


class LinkWatch:
    """Exact cycle of every cell start on the links of one RTL adapter, and when its pcs_ok
    inputs fall."""

    def __init__(self, env, rtl):
        self.rtl = rtl
        self.rx_ends = getattr(env.dut, f"{rtl.prefix}_rx_ends")
        self.starts = collections.defaultdict(list)
        self.pcs_changes = []
        self.last_pcs = None
        self.ends_wanted = None
        env.cycle_hooks.append(self.sample)

    def sample(self, now):
        value = self.rtl.tx_start.value.to_unsigned()
        while value:
            link = (value & -value).bit_length() - 1
            self.starts[link].append(now)
            value &= value - 1
        pcs = self.rtl.line_pcs_ok.value.to_unsigned()
        if pcs != self.last_pcs:
            self.pcs_changes.append((now, pcs))
            self.last_pcs = pcs
        if self.ends_wanted is not None:
            link, count, callback = self.ends_wanted
            ends = self.rx_ends.value.to_unsigned() >> (8 * link) & 0xFF
            if (ends - count) % 256 < 128:
                self.ends_wanted = None
                callback(now)

    def start_before(self, link, cycle):
        starts = self.starts[link]
        index = bisect.bisect_right(starts, cycle)
        return starts[index - 1] if index else cycle

    def pcs_low_from(self, link, after):
        for now, pcs in self.pcs_changes:
            if now >= after and not pcs >> link & 1:
                return now
        return None


class FaultEnv(PerfEnv):
    """The full-size pair with fault hooks: line states, cut cells, exact cell starts and a
    delivery history."""

    def __init__(self, dut, name, **kwargs):
        super().__init__(dut, name, fabric_class=FaultFabric, **kwargs)
        self.scoreboard = HistoryScoreboard(self.log.info)
        self.line_written = {rtl.adapter_id: None for rtl in self.rtl}
        self.down_written = {}
        self.cut_allowed = set()
        self.mcast_idents = {}
        self.load_start = 0
        self.watch = {rtl.adapter_id: LinkWatch(self, rtl) for rtl in self.rtl}
        self.fabric.start_of = self.start_of

    def start_of(self, adapter, link, now, words):
        # The testbench hands a cell out two cycles after its last word
        return self.watch[adapter].start_before(link, now - words - 2)

    def feed_links(self, rtl, ready, now):
        before = rtl.up_written
        super().feed_links(rtl, ready, now)
        if rtl.up_written != before and before >= 0:
            for link in range(LINKS):
                if before >> link & 1 and not rtl.up_written >> link & 1:
                    self.down_written[(rtl.adapter_id, link)] = now
        silent = idle = cut = 0
        for port in self.fabric.rtl_ports[rtl.adapter_id]:
            if not port.up:
                silent |= (port.line == "silent") << port.link
                idle |= (port.line == "idle") << port.link
            if (rtl.adapter_id, port.link) in self.cut_allowed:
                cut |= 1 << port.link
        lines = (silent, idle, cut)
        if lines != self.line_written[rtl.adapter_id]:
            rtl.line_silent.value = silent
            rtl.line_idle.value = idle
            rtl.cut_allowed.value = cut
            self.line_written[rtl.adapter_id] = lines

    def offer_multicast(self, packet, members):
        """Send a multicast packet from an RTL adapter, owed at every member."""
        self.ident += 1
        packet.ident = self.ident
        packet.time = self.now
        packet.mcast = 1
        for member, port in members.items():
            key = (member, packet.source, port, packet.tclass)
            self.scoreboard.streams[key].owed.append((packet.ident, len(packet.data), self.now))
            self.scoreboard.offered_packets += 1
            self.scoreboard.offered_bytes += len(packet.data)
            self.scoreboard.offered_to[member] += len(packet.data)
        self.mcast_idents[packet.ident] = packet.mc_group
        self.rtl[RTL_IDS.index(packet.source)].pending.append(packet)

    async def check_finish(self):
        """Counters, and every fault other than a packet loss that the audit explains."""
        problems = list(self.errors) + list(self.fabric.errors) + list(self.scoreboard.errors)
        counts = {}
        for rtl in self.rtl:
            counts[rtl.adapter_id] = await self.counters(rtl)
            shown = {k: v for k, v in counts[rtl.adapter_id].items() if v}
            self.log.info(f"adapter {rtl.adapter_id} counters: {shown}")
            for name in regs.PACKET_DROPS:
                if counts[rtl.adapter_id][name]:
                    problems.append(f"adapter {rtl.adapter_id} counted {name} "
                                    f"{counts[rtl.adapter_id][name]}")
        self.log.info(f"fabric: {dict(self.fabric.stats)}")
        for adapter, model in self.peers.items():
            for name in ("poison_drops", "drop_reserve", "drop_depth"):
                if model.counters[name]:
                    problems.append(f"peer {adapter} counted {name} {model.counters[name]}")
        for text in problems[:20]:
            self.log.error(text)
        return problems, counts


async def drain_all(env, limit, quiet=4000):
    """Wait until nothing is owed, or nothing has been delivered for quiet cycles, which is
    longer than the gap timeout, so what is still owed then is lost. False if deliveries were
    still going on at the limit."""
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
            env.log.info(f"drain quiet for {quiet} cycles with {env.scoreboard.outstanding()} "
                         f"packets owed, counted as lost")
            return True
        await ClockCycles(env.dut.clk, 64)
    return False


async def offer_until(env, traffic, stop):
    """Offer the traffic's packets until stop is set, and collect the peers' output."""
    while not stop[0]:
        for packet in traffic.due(env.now):
            env.offer(packet)
        env.collect_peers()
        await ClockCycles(env.dut.clk, 8)


def offer_probes(env, traffic, length=300):
    """Offer one packet on every (source, destination, class) stream of the traffic."""
    for source, dest in traffic.rates:
        for tclass in range(4):
            env.offer(env.make_packet(source, dest, length, 0, tclass))


# Path record of the fabric model
class PathAudit:
    """Maps packets to the cells the fabric recorded and checks losses against failed links."""

    def __init__(self, env):
        self.env = env
        self.index = {}
        self.cut = []
        self.seen = collections.defaultdict(set)
        self.arrivals = collections.defaultdict(dict)
        self.by_seq = collections.defaultdict(dict)
        for paths in env.fabric.paths.values():
            for path in paths:
                cell = path.cell
                if path.cut:
                    self.cut.append(path)
                    continue
                stream = (cell.cell_type, cell.source, cell.dest, cell.tclass)
                self.seen[stream].add(cell.seq)
                self.by_seq[stream][cell.seq] = path
                arrived = [time for adapter, _, time in path.downlinks if adapter == cell.dest]
                if arrived and cell.cell_type == CELL_UNICAST:
                    self.arrivals[stream][cell.seq] = min(arrived)
                for part in self.parts(cell):
                    self.index[(cell.cell_type, cell.source, cell.dest, cell.tclass, part)] = path

    @staticmethod
    def spans(cell):
        lengths = [cell.length]
        if cell.cell_type == CELL_UNICAST and cell.sop and cell.eop and cell.offset2:
            lengths = split_packed(cell.length, cell.offset2, cell.offset3)
        position = 0
        for length in lengths:
            yield position, length
            position += length

    def parts(self, cell):
        data = cell.payload[:cell.length]
        return [data[position:position + length] for position, length in self.spans(cell)]

    def cut_path(self, index_key):
        """Cut cell whose words sent before the cut begin the chunk of index_key, if any."""
        chunk = index_key[4]
        for path in self.cut:
            cell = path.cell
            if (cell.cell_type, cell.source, cell.dest, cell.tclass) != index_key[:4]:
                continue
            for position, length in self.spans(cell):
                sent = cell.payload[position:position + length]
                if length == len(chunk) and len(sent) >= min(WORD_BYTES, length) \
                        and chunk.startswith(sent):
                    return path
        return None

    def packet_keys(self, key, ident, length):
        """Index key of each cell of a packet."""
        dest, source, _, tclass = key
        group = self.env.mcast_idents.get(ident)
        data = pattern_bytes(ident, length)
        if group is not None:
            cell_type, address = CELL_MCAST, group
        else:
            cell_type, address = CELL_UNICAST, dest
        if length <= PACK_MAX_BYTES and group is None:
            chunks = [data]
        else:
            chunks = [data[i:i + CELL_BYTES] for i in range(0, length, CELL_BYTES)]
        return [(cell_type, source, address, tclass, chunk) for chunk in chunks]

    def cells_of(self, key, ident, length):
        return [(index_key, self.index.get(index_key) or self.cut_path(index_key))
                for index_key in self.packet_keys(key, ident, length)]

    @staticmethod
    def on_links(path, failed, since):
        """True when the cell was lost on a failed link, or crossed one after since."""
        if any((adapter, link) in failed for _, adapter, link, _ in path.lost):
            return True
        crossed = [path.sent] if path.uplink in failed else []
        crossed += [time for adapter, link, time in path.downlinks if (adapter, link) in failed]
        return any(time >= since for time in crossed)

    def holes(self, cell_type, source, dest, tclass):
        seqs = self.seen[(cell_type, source, dest, tclass)]
        if not seqs:
            return set()
        assert max(seqs) < 0xF000, "sequence numbers wrapped, the audit assumes they do not"
        return set(range(min(seqs), max(seqs) + 1)) - seqs

    @staticmethod
    def mark(path):
        # Multicast packet tags carry the link and a 5-bit count, so they do not order a flow
        if path.cell.cell_type == CELL_MCAST:
            return path.sent
        return path.cell.seq

    def stream_of(self, key, ident):
        dest, source, _, tclass = key
        return (source, dest, tclass, int(ident in self.env.mcast_idents))

    def check_losses(self, failed, since):
        """Every lost packet had a cell on a failed link. Returns the problems, the cells that
        no link carried, and the marks of the lost cells of each stream."""
        log = self.env.log
        problems = []
        unseen = set()
        streams = collections.defaultdict(set)
        lost = self.env.scoreboard.unfinished()
        for key, (ident, length, _) in lost:
            cells = self.cells_of(key, ident, length)
            missing = [index_key for index_key, path in cells if path is None]
            paths = [path for _, path in cells if path is not None]
            hit = [path for path in paths if self.on_links(path, failed, since)]
            unseen.update(missing)
            stream = self.stream_of(key, ident)
            streams[stream].update(self.mark(path) for path in paths)
            if missing:
                streams[stream].add(None)
            if not hit and not missing:
                problems.append(f"packet {ident} from {key[1]} to {key[0]} class {key[3]} lost, "
                                f"but none of its {len(paths)} cells used links {sorted(failed)}")
                for path in paths[:4]:
                    log.info(f"  sequence {path.cell.seq:#x} sent on {path.uplink} at "
                             f"{path.sent}, delivered on {path.downlinks}, lost {path.lost}")
        log.info(f"{len(lost)} packets lost, {len(unseen)} of their cells never on a link")
        return problems, len(unseen), streams, len(lost)

    def last_lost(self, stream, marks, failed, fail_at):
        """Highest sequence number among the cells of the lost packets that never reached the
        receiver: lost in the fabric, never on a link, or still on a failed link at the
        failure."""
        cells = self.by_seq[stream]
        dest = stream[2]
        lost = []
        for seq in marks:
            path = cells.get(seq)
            arrived = [] if path is None else [(adapter, link, time) for adapter, link, time
                                               in path.downlinks if adapter == dest]
            if path is None or path.lost or not arrived or any(
                    (adapter, link) in failed and time >= fail_at - CUT_WINDOW
                    for adapter, link, time in arrived):
                lost.append(seq)
        return max(lost) if lost else min(marks)

    def log_cells(self, stream, lowest, count=48):
        """Log the cells of a unicast stream from a little before its first lost cell."""
        cells = self.by_seq[stream]
        for seq in range(max(0, lowest - 4), lowest + count):
            path = cells.get(seq)
            if path is None:
                self.env.log.info(f"  sequence {seq}: no cell recorded")
                continue
            cell = path.cell
            self.env.log.info(f"  sequence {seq}: sop {cell.sop} eop {cell.eop} sent on "
                              f"{path.uplink} at {path.sent}, arrived {path.downlinks}, lost "
                              f"{path.lost}")

    def first_past(self, stream, after):
        """Delivery of the first packet of a stream whose first cell follows mark after."""
        source, dest, tclass, mcast = stream
        best = None
        for key, ident, length, time in self.env.scoreboard.history:
            if self.stream_of(key, ident) != stream:
                continue
            first_key = self.packet_keys(key, ident, length)[0]
            path = self.index.get(first_key)
            if path is None or self.mark(path) <= after:
                continue
            if best is None or time < best[0]:
                best = (time, ident, path.sent, self.last_arrival(key, ident, length))
        return best

    def last_arrival(self, key, ident, length):
        """Cycle at which the last cell of a packet reached its destination's link."""
        dest = key[0]
        times = []
        for index_key in self.packet_keys(key, ident, length):
            path = self.index.get(index_key)
            if path is not None:
                times += [time for adapter, _, time in path.downlinks if adapter == dest]
        return max(times) if times else None


def delivery_latency(env, audit, fail_at):
    """Cycles from the last cell's arrival on a link to the delivery record, for every packet of
    the load delivered by an RTL adapter: median, 99th percentile and largest."""
    latencies = []
    spans = collections.defaultdict(list)
    for key, ident, length, time in env.scoreboard.history:
        if key[0] in RTL_IDS and ident not in env.mcast_idents:
            arrived = audit.last_arrival(key, ident, length)
            if arrived is not None and arrived >= env.load_start:
                latencies.append(time - arrived)
                spans[(arrived - fail_at) // LATENCY_SPAN].append(time - arrived)
    if not latencies:
        return None

    # Median by arrival time
    for span, values in sorted(spans.items()):
        values.sort()
        env.log.info(f"packets arriving {span * LATENCY_SPAN} to {(span + 1) * LATENCY_SPAN} "
                     f"cycles from the failure: {len(values)}, median latency "
                     f"{values[len(values) // 2]}")
    latencies.sort()
    figures = (latencies[len(latencies) // 2], latencies[len(latencies) * 99 // 100],
               latencies[-1])
    env.log.info(f"last cell to delivery at the RTL adapters over {len(latencies)} packets: "
                 f"median {figures[0]}, 99th percentile {figures[1]}, largest {figures[2]} cycles")
    return figures


async def audit_failure(env, failed, fail_at, bound, cut_allowance=1):
    """Check loss and resume against one link failure at cycle fail_at."""
    audit = PathAudit(env)
    gap = bound - REFRESH
    latency = delivery_latency(env, audit, fail_at)
    problems, unseen, streams, lost = audit.check_losses(failed, fail_at - LINK_WINDOW)
    dropped = abandoned = 0
    for rtl in env.rtl:
        dropped += await rtl.read(regs.SPRAY_DROPPED_LINK_DOWN)
        abandoned += await rtl.read(regs.ISCHED_ABANDONED_CELLS)
    env.log.info(f"{unseen} lost cells never reached a link, {dropped} counted in "
                 f"DROPPED_LINK_DOWN, {abandoned} in ABANDONED_CELLS, {cut_allowance} may be cut "
                 f"in progress")
    if unseen > dropped + abandoned + cut_allowance:
        problems.append(f"{unseen} lost cells never reached a link, but only {dropped} were "
                        f"counted as dropped for a lost link and {abandoned} as abandoned")

    # Resume of every stream that lost a packet
    slow = []
    worst = worst_from_failure = 0
    for stream, marks in sorted(streams.items(), key=str):
        source, dest, tclass, mcast = stream
        cell_type = CELL_MCAST if mcast else CELL_UNICAST
        if None in marks:
            marks.discard(None)
            if not mcast:
                marks |= audit.holes(cell_type, source, dest, tclass)
        if not marks:
            problems.append(f"stream {stream} lost a packet whose cells cannot be placed")
            continue
        first = audit.first_past(stream, max(marks))
        if first is None:
            problems.append(f"stream {source}->{dest} class {tclass}: nothing delivered past "
                            f"the gap")
            continue

        # Count from the later of the failure and the arrival of the first cell behind the last
        # lost cell, which starts the gap timer, because a stream whose source sends nothing for
        # a while cannot resume before its next cell exists. A multicast flow counts from the
        # send of its next packet.
        key = (cell_type, source, dest, tclass)
        timer = max(fail_at, first[2])
        if not mcast:
            last_lost = audit.last_lost(key, marks, failed, fail_at)
            held = [time for seq, time in audit.arrivals[key].items() if seq > last_lost]
            timer = max(fail_at, min(held)) if held else timer

        # A packet still arriving when the gap timer expires is owed 1 us after its last cell
        origin = timer
        if first[3] is not None:
            origin = max(origin, first[3] - gap)
        resume = first[0] - origin
        worst = max(worst, resume)
        worst_from_failure = max(worst_from_failure, first[0] - fail_at)
        env.log.info(f"stream {source}->{dest} class {tclass} mcast {mcast}: gap timer from "
                     f"{timer}, packet {first[1]} (first cell sent at {first[2]}, last arrived at "
                     f"{first[3]}) delivered at {first[0]}, {first[0] - fail_at} cycles after the "
                     f"failure, resume {resume} counted from {origin}, bound {bound}")
        if resume > bound:
            slow.append(f"stream {source}->{dest} class {tclass} resumed {resume} cycles after "
                        f"the start of its gap timer at {timer}, bound {bound}")
            audit.log_cells(key, min(marks))
    env.log.info(f"{len(streams)} streams lost packets, slowest resume {worst} cycles "
                 f"({worst_from_failure} from the failure itself)")
    return problems, slow, {"streams": len(streams), "lost_packets": lost, "resume": worst,
                      "resume_from_failure": worst_from_failure, "unseen_cells": unseen,
                      "dropped_link_down": dropped, "abandoned": abandoned,
                      "delivery_latency": latency}


# Link faults
def exclusion(starts, down_at, until):
    """Cycles from the down indication to the last cell started on the link before until."""
    late = [time for time in starts if down_at <= time < until]
    return max(late) - down_at if late else 0


async def link_fault(dut, case):
    """One link of an RTL adapter fails under load, the streams recover, and the link returns
    and rejoins the spray set."""
    name = case["name"]
    env = FaultEnv(dut, name, seed=f"{name}-fabric")
    await env.bring_up()
    env.fabric.record_paths()
    adapter, link, mode = case["adapter"], case["link"], case["mode"]
    rtl = env.rtl[RTL_IDS.index(adapter)]
    watch = env.watch[adapter]
    link_up = FAST_TIMERS[regs.CSR_LINK_UP_CYCLES]
    gap = env.config.timers["gap_timeout"]
    bound = gap + REFRESH
    traffic = Traffic(env, "uniform", tuple(case["sizes"]), seed=case["seed"], load=case["load"],
                      start=env.now)

    # Open every reorder context with one packet before the load. Each context holds its first
    # cells for SKEW_HOLD, and at 0.8 load the egress needs over 5,000 cycles to drain the cells
    # held at the start, which would still delay every delivery at the failure.
    if case.get("open_first", True):
        offer_probes(env, traffic)
        await drain_all(env, OPEN_LIMIT)
        owed = env.scoreboard.outstanding()
        assert owed == 0, f"{owed} packets owed after the opening packets"
        env.log.info(f"cycle {env.now}: every stream delivered its opening packet")
        traffic = Traffic(env, "uniform", tuple(case["sizes"]), seed=case["seed"],
                          load=case["load"], start=env.now)
    env.load_start = env.now
    env.log.info(f"{name}: uniform traffic at {case['load']} of 800 Gb/s, {case['sizes']} bytes, "
                 f"link {link} of adapter {adapter} fails by {mode}, gap timeout {gap}, resume "
                 f"bound {bound}")
    stop = [False]
    offer = cocotb.start_soon(offer_until(env, traffic, stop))
    await ClockCycles(dut.clk, case["warmup"])
    down_before = await rtl.read(regs.link_counter_address(link, 3))
    crc_before = await rtl.read(regs.link_counter_address(link, 2))

    # Fail the link and find the cycle of the link layer's indication
    fail_at = env.now
    if mode == "corrupt":
        corrupted = []
        indicated = []

        def corrupt(target, number, cell):
            if (target, number) == (adapter, link) and len(corrupted) < BURST_ERRORS:
                corrupted.append(cell)
                if len(corrupted) == BURST_ERRORS:
                    # The adapter may cut its cell in progress from here on
                    env.cut_allowed.add((adapter, link))
                    target_end = env.fabric.handed[(adapter, link)] + 1
                    watch.ends_wanted = (link, target_end % 256, indicated.append)
                return True
            return False

        env.fabric.corrupt_hook = corrupt
        while not indicated:
            await ClockCycles(dut.clk, 1)
        env.fabric.corrupt_hook = None
        down_at = indicated[0]
        env.fabric.adapter_link_down(adapter, link, down_at, down_at + link_up)
    else:
        env.fabric.fail_link(adapter, link, line="pcs" if mode == "pcs" else "silent", now=fail_at)
        while (adapter, link) not in env.down_written:
            await ClockCycles(dut.clk, 1)
        if mode == "pcs":
            while watch.pcs_low_from(link, fail_at) is None:
                await ClockCycles(dut.clk, 1)
            down_at = watch.pcs_low_from(link, fail_at)
        else:
            # rx_valid falls in the cycle after the write, and the 64th empty cycle follows
            down_at = env.down_written[(adapter, link)] + 1 + SILENCE_CYCLES
    env.log.info(f"cycle {fail_at}: link {link} of adapter {adapter} failed by {mode}, down "
                 f"indication at cycle {down_at}")

    # Hold the failure past the resume bound, then restore the link
    await ClockCycles(dut.clk, max(0, down_at - env.now) + bound + 400)
    up = await rtl.read(regs.LINK_UP)
    if mode == "corrupt":
        restore_at = down_at
    else:
        assert not up >> link & 1, f"LINK_UP {up:#x} still shows link {link} during the failure"
        restore_at = env.now
        env.fabric.restore_link(adapter, link, hold=link_up + 64, now=restore_at)
        env.log.info(f"cycle {restore_at}: link {link} restored, idle words for "
                     f"{link_up + 64} cycles")
    rejoin_from = restore_at + link_up
    await ClockCycles(dut.clk, max(0, rejoin_from - env.now) + 100)
    share_from = env.now
    await ClockCycles(dut.clk, REJOIN_WINDOW)
    stop[0] = True
    await offer
    offer_probes(env, traffic)
    drained = await drain_all(env, 40000)

    # Exclusion and rejoin from the exact cell starts
    starts = watch.starts[link]
    excluded = exclusion(starts, down_at, rejoin_from)
    early = [time for time in starts if down_at + EXCLUDE_TARGET < time < rejoin_from]
    rejoined = [time for time in starts if time >= rejoin_from]
    shares = [sum(1 for time in watch.starts[number]
                  if share_from <= time < share_from + REJOIN_WINDOW) for number in range(LINKS)]
    up = await rtl.read(regs.LINK_UP)
    down_count = await rtl.read(regs.link_counter_address(link, 3)) - down_before
    crc_count = await rtl.read(regs.link_counter_address(link, 2)) - crc_before
    first_rejoin = rejoined[0] - rejoin_from if rejoined else None
    env.log.info(f"last cell started {excluded} cycles after the down indication (target "
                 f"{EXCLUDE_TARGET}), first cell {first_rejoin} cycles after the clean period, "
                 f"DOWN_COUNT +{down_count}, CRC errors +{crc_count}")
    env.log.info(f"cells started per link in {REJOIN_WINDOW} cycles from cycle {share_from}: "
                 f"{shares}")

    problems, slow, figures = await audit_failure(env, {(adapter, link)}, fail_at, bound)
    finish_problems, _ = await env.check_finish()
    problems += finish_problems
    if not drained:
        problems.append(f"packets still being delivered at cycle {env.now}, the end of the drain")
    result = {"case": name, "mode": mode, "adapter": adapter, "link": link,
              "load": case["load"], "fail_at": fail_at, "down_at": down_at,
              "exclusion": excluded, "late_starts": len(early), "rejoin_first": first_rejoin,
              "rejoin_share": shares[link], "rejoin_mean": round(sum(shares) / LINKS, 1),
              "down_count": down_count, "crc_errors": crc_count, "bound": bound,
              "offered_packets": env.scoreboard.offered_packets,
              "delivered_packets": env.scoreboard.delivered_packets,
              "problems": problems[:5], "slow_streams": slow}
    result.update(figures)
    env.log.info(f"FAULT_RESULT {json.dumps(result)}")
    save_result(name, result)

    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    assert excluded <= EXCLUDE_TARGET and not early, \
        f"cells started on link {link} {excluded} cycles after the down indication"
    assert down_count == 1, f"DOWN_COUNT of link {link} rose by {down_count}"
    assert up >> link & 1, f"LINK_UP {up:#x}: link {link} did not come back"
    assert first_rejoin is not None and first_rejoin <= 400, "link did not rejoin the spray set"
    assert shares[link] >= sum(shares) / LINKS / 2, \
        f"the returned link carried {shares[link]} of {sum(shares)} cells after the rejoin"
    if mode == "corrupt":
        assert crc_count >= BURST_ERRORS, f"{crc_count} corrupt cells counted"
    assert figures["streams"], "no stream lost a packet, so no resume was measured"
    assert not slow, f"{len(slow)} streams resumed late, first: {slow[0]}"


@cocotb.test()
async def link_fault_case(dut):
    """One link-fault case named by AFA_FAULT_CASE."""
    case = case_named(os.environ["AFA_FAULT_CASE"])
    if os.environ.get("AFA_FAULT_OVERRIDE"):
        case.update(json.loads(os.environ["AFA_FAULT_OVERRIDE"]))
    await link_fault(dut, case)


# Multicast flow on a failed link
def moved_buckets(buckets, lost, up_mask):
    """Buckets after a link loss: lowest bucket first, each to the next link in the set after
    the link that took the previous moved bucket, starting after link 0 as after reset."""
    moved = list(buckets)
    last = 0
    for bucket, link in enumerate(buckets):
        if link != lost:
            continue
        for step in range(1, LINKS + 1):
            candidate = (last + step) % LINKS
            if up_mask >> candidate & 1:
                break
        moved[bucket] = last = candidate
    return moved


@cocotb.test()
async def multicast_pinned_link(dut):
    """A multicast flow's pinned link fails in mid-packet under unicast load: the flow leaves
    the link within 32 cycles, waits SKEW_HOLD on its new link and stays in order."""
    case = CASES["multicast"]
    group, tclass = case["group"], case["tclass"]
    members = {int(member): port for member, port in case["members"].items()}
    env = FaultEnv(dut, "multicast_pinned_link", seed="multicast-pinned-fabric")
    env.config.mc_groups = {group: members}
    await env.bring_up()
    env.fabric.record_paths()
    skew_hold = env.config.timers["skew_hold"]
    gap = env.config.timers["gap_timeout"]
    watch = env.watch[A]
    bucket_address = [regs.address(regs.WIN_SPRAY, regs.TABLE + b) for b in range(64)]
    flow_cells = []

    def sent(adapter, link, header, start, cut, accepting):
        word = header
        if adapter == A and word >> 125 & 7 == CELL_MCAST and word >> 104 & 0x1FFF == group \
                and word >> 101 & 7 == tclass:
            flow_cells.append((start, link, word >> 83 & 1))

    env.fabric.rtl_sent_listeners.append(sent)

    async def flow(stop):
        index = 0
        low, high = case["sizes"]
        while not stop[0]:
            length = low + 37 * index % (high - low + 1)
            env.offer_multicast(Packet(data=bytes(length), dest=0, tclass=tclass, source=A,
                                       mc_group=group), members)
            index += 1
            await ClockCycles(dut.clk, case["gap"])

    stop = [False]
    traffic = Traffic(env, "uniform", tuple(case["background_sizes"]), seed=case["seed"],
                      load=case["load"], start=env.now)
    background = cocotb.start_soon(offer_until(env, traffic, stop))
    mc = cocotb.start_soon(flow(stop))
    while len(flow_cells) < 30:
        await ClockCycles(dut.clk, 16)
    pinned = {link for _, link, _ in flow_cells}
    assert len(pinned) == 1, f"one multicast flow used links {pinned}"
    link = pinned.pop()
    buckets = [await env.rtl[0].read(address) for address in bucket_address]
    assert buckets == [b % LINKS for b in range(64)], f"MC_BUCKET after reset {buckets}"

    # Fail the pinned link 8 cycles after the flow starts a packet on it
    count = len(flow_cells)
    while not (len(flow_cells) > count and flow_cells[-1][2]):
        await ClockCycles(dut.clk, 1)
    started_at = flow_cells[-1][0]
    await ClockCycles(dut.clk, max(0, started_at + 8 - env.now))
    fail_at = env.now
    env.fabric.fail_link(A, link, line="pcs", now=fail_at)
    while watch.pcs_low_from(link, fail_at) is None:
        await ClockCycles(dut.clk, 1)
    down_at = watch.pcs_low_from(link, fail_at)
    env.log.info(f"pinned link {link} failed at cycle {fail_at}, {fail_at - started_at} cycles "
                 f"after the flow started a packet on it, pcs_ok low from cycle {down_at}")
    await ClockCycles(dut.clk, skew_hold + gap + 1000)
    stop[0] = True
    await mc
    await background
    offer_probes(env, traffic)
    moved = [await env.rtl[0].read(address) for address in bucket_address]
    env.log.info(f"MC_BUCKET before {buckets}, after {moved}")
    drained = await drain_all(env, 40000)

    # Where the flow went and when, from the exact starts
    late = [start for start, used, _ in flow_cells if used == link and start >= down_at]
    after = [(start, used) for start, used, _ in flow_cells if start > down_at and used != link]
    new_links = {used for _, used in after}
    first = after[0][0] - down_at if after else None
    env.log.info(f"flow cells started on the failed link from the indication: {late}, first on "
                 f"link {after[0][1] if after else None} {first} cycles after the indication")
    problems, slow, figures = await audit_failure(env, {(A, link)}, fail_at, gap + REFRESH)

    # The flow's lost packets, and whether the one started on the link is among them
    audit = PathAudit(env)
    lost = {}
    for key, (ident, length, _) in env.scoreboard.unfinished():
        if ident in env.mcast_idents:
            paths = [path for _, path in audit.cells_of(key, ident, length) if path is not None]
            lost[ident] = any(path.uplink == (A, link) and path.sent == started_at
                              for path in paths)
    env.log.info(f"flow packets lost {sorted(lost)}, the packet started at cycle {started_at} "
                 f"{'among them' if any(lost.values()) else 'not among them'}")
    finish_problems, _ = await env.check_finish()
    problems += finish_problems
    if not drained:
        problems.append(f"packets still being delivered at cycle {env.now}, the end of the drain")
    expected = moved_buckets(buckets, link, ((1 << LINKS) - 1) & ~(1 << link))
    wrong = [(bucket, new, want) for bucket, (new, want) in enumerate(zip(moved, expected))
             if new != want]
    result = {"case": "multicast-pinned", "link": link, "fail_at": fail_at, "down_at": down_at,
              "late_starts": len(late), "first_on_new_link": first, "skew_hold": skew_hold,
              "new_links": sorted(new_links), "flow_packets_lost": len(lost),
              "bucket_errors": len(wrong), "problems": problems[:5], "slow_streams": slow}
    result.update(figures)
    env.log.info(f"FAULT_RESULT {json.dumps(result)}")
    save_result("multicast-pinned", result)

    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    assert not late or max(late) - down_at <= EXCLUDE_TARGET, \
        f"flow cells started on the failed link {max(late) - down_at} cycles after the indication"
    assert after, "the flow sent nothing on another link after the failure"

    # The bucket move is not seen at the ports. It falls between the indication and 32 cycles
    # later, so the first cell on the new link comes SKEW_HOLD after the earliest move at the
    # soonest and within 32 cycles of the hold that follows the latest one.
    assert skew_hold <= first <= skew_hold + 2 * EXCLUDE_TARGET, \
        f"first flow cell on the new link {first} cycles after the indication, expected from " \
        f"{skew_hold} to {skew_hold + 2 * EXCLUDE_TARGET}"
    assert len(lost) == 1 and all(lost.values()), \
        f"the flow lost packets {sorted(lost)}, only the one started at cycle {started_at} on " \
        f"link {link} may be lost"
    assert len(new_links) == 1, f"the flow was not pinned after the move, it used {new_links}"
    assert not wrong, f"MC_BUCKET after the loss of link {link} (bucket, read, expected): {wrong}"
    new_link = new_links.pop()
    assert new_link in {new for old, new in zip(buckets, moved) if old == link}, \
        f"the flow moved to link {new_link}, which no moved bucket names"
    assert not slow, f"{len(slow)} streams resumed late, first: {slow[0]}"


# Control-message loss on one backlogged VOQ
baseline_runs = {}


def matches_voq(cell, voq):
    if cell.cell_type == CELL_STATUS and (cell.source, cell.dest) == (A, B):
        return parse_status(cell.payload)["first_voq"] == voq - voq % VOQS_PER_GROUP
    if cell.cell_type == CELL_CREDIT and (cell.source, cell.dest) == (B, A):
        return any(entry == voq for entry, _ in parse_credit(cell.payload)["entries"])
    return False


async def control_loss_run(dut, name, kind=None, corrupt=False):
    """Steady load with one backlogged VOQ of A toward B, losing one control cell of kind."""
    case = CASES["control"]
    env = FaultEnv(dut, name, seed=f"{case['seed']}-fabric")
    await env.bring_up()
    port, tclass, size = case["port"], case["tclass"], case["packet"]
    voq = env.config.voq_base(B, port) + tclass
    shaped = env.config.port_rate * 2048 / 65536
    origin = env.now
    lost = []

    def chosen(cell):
        return (not lost and env.now - origin >= case["loss_at"] and cell.cell_type == kind
                and matches_voq(cell, voq))

    def drop(adapter, link, cell):
        if chosen(cell):
            lost.append((env.now - origin, adapter, link))
            return True
        return False

    def corrupt_toward(adapter, link, cell):
        return adapter == (A if kind == CELL_CREDIT else B) and drop(adapter, link, cell)

    if kind is not None and corrupt:
        env.fabric.corrupt_hook = corrupt_toward
    elif kind is not None:
        env.fabric.drop_hook = drop

    # Background traffic on ports 0 to 2 only, so the VOQ alone uses port 3 of B
    traffic = Traffic(env, "uniform", tuple(case["background_sizes"]), seed=case["seed"],
                      load=case["background"], start=env.now)
    traffic.ports = port
    stop = [False]
    background = cocotb.start_soon(offer_until(env, traffic, stop))

    # Offer a little above the port's shaped rate, so the VOQ stays backlogged
    gap = size / (case["offered_share"] * shaped)
    start, end = case["window"]
    next_offer = float(env.now)
    offered = 0
    while env.now - origin < end + 500:
        while next_offer <= env.now:
            env.offer(env.make_packet(A, B, size, port, tclass))
            offered += size
            next_offer += gap
        await ClockCycles(dut.clk, 4)
    stop[0] = True
    await background

    def delivered_by(cycle):
        return sum(length for key, _, length, time in env.scoreboard.history
                   if key == (B, A, port, tclass) and time - origin <= cycle)

    total = delivered_by(end)
    rate = (total - delivered_by(start)) / (end - start)
    env.log.info(f"{name}: VOQ {voq} delivered {total} bytes by cycle {end}, {rate:.2f} bytes a "
                 f"cycle over cycles {start} to {end}, {offered} offered, shaped "
                 f"{shaped:.2f}, lost control cell {lost}")
    drained = await drain_all(env, case["drain"])
    problems, counts = await env.check_finish()
    if not drained:
        problems.append(f"packets still being delivered at cycle {env.now}, the end of the drain")
    if env.scoreboard.unfinished():
        problems.append(f"{len(env.scoreboard.unfinished())} packets lost")
    return {"delivered": total, "rate": rate, "lost": lost, "counts": counts,
            "backlog": offered - total, "shaped": shaped, "problems": problems,
            "window": [start, end]}


async def control_loss(dut, name, kind, corrupt=False):
    base = baseline_runs.get("control")
    assert base is not None, "control_baseline must run first in the same simulation"
    run = await control_loss_run(dut, name, kind, corrupt)
    deficit = base["delivered"] - run["delivered"]
    allowed = base["rate"] * REFRESH
    dut._log.info(f"{name}: deficit {deficit} bytes by cycle {run['window'][1]} against the run "
                  f"without loss, at most {allowed:.0f} allowed (one refresh period at "
                  f"{base['rate']:.2f} bytes a cycle)")
    victim = A if kind == CELL_CREDIT else B
    crc = run["counts"][victim]["crc_errors"]
    save_result(name, {"case": name, "deficit": deficit, "allowed": round(allowed),
                       "rate": round(base["rate"], 2), "window": run["window"],
                       "lost": run["lost"], "crc_errors": crc, "problems": run["problems"][:5]})
    assert not run["problems"], run["problems"][0]
    assert len(run["lost"]) == 1, f"{len(run['lost'])} control cells lost, exactly one wanted"
    if corrupt:
        assert crc >= 1, "corrupted control cell not counted"
    assert deficit <= allowed, f"a lost control cell cost {deficit} bytes, allowed {allowed:.0f}"


@cocotb.test()
async def control_baseline(dut):
    """The loss-free run that the control-loss runs are measured against."""
    run = await control_loss_run(dut, "control_baseline")
    baseline_runs["control"] = run
    dut._log.info(f"baseline: {run['rate']:.2f} bytes a cycle against {run['shaped']:.2f} from "
                  f"the shaper, backlog {run['backlog']} bytes")
    save_result("control_baseline", {"case": "control_baseline", "rate": round(run["rate"], 2),
                                     "shaped": round(run["shaped"], 2),
                                     "delivered": run["delivered"], "backlog": run["backlog"],
                                     "window": run["window"], "problems": run["problems"][:5]})
    assert not run["problems"], run["problems"][0]
    assert run["backlog"] > 8 * CASES["control"]["packet"], "the VOQ was not backlogged"
    assert abs(run["rate"] - run["shaped"]) <= 0.05 * run["shaped"], \
        "the VOQ did not run at its shaped rate"


@cocotb.test()
async def status_lost(dut):
    """One status cell of the VOQ's group is lost in the fabric."""
    await control_loss(dut, "status_lost", CELL_STATUS)


@cocotb.test()
async def credit_lost(dut):
    """One credit cell for the VOQ is lost in the fabric."""
    await control_loss(dut, "credit_lost", CELL_CREDIT)


@cocotb.test()
async def status_corrupted(dut):
    """One status cell of the VOQ's group arrives corrupted and the link drops it."""
    await control_loss(dut, "status_corrupted", CELL_STATUS, corrupt=True)


@cocotb.test()
async def credit_corrupted(dut):
    """One credit cell for the VOQ arrives corrupted and the link drops it."""
    await control_loss(dut, "credit_corrupted", CELL_CREDIT, corrupt=True)

"""Adapter reference model"""

import collections
from dataclasses import dataclass, field

from cell_codec import (
    CELL_BYTES, CELL_CREDIT, CELL_MCAST, CELL_REACH, CELL_STATUS, CELL_UNICAST,
    CREDIT_UNITS, MAX_PKT_BYTES, MAX_PKT_CELLS, MAX_PKT_UNITS, OUT_OF_WINDOW_RESYNC,
    PACK_MAX_BYTES, REORDER_WINDOW, SEQ_MASK, COUNT_MASK, Cell, control_cell, count_diff,
    count_newer, credit_payload, parse_credit, parse_reach, parse_status, payload_words,
    reach_payload, status_payload, units_of,
)
from system_config import VOQS_PER_GROUP

IN_FLIGHT_BOUND = 4 * CREDIT_UNITS

# Ingress RESERVE at reset, also the least value the register keeps
IBUF_RESERVE_MIN = 43

# Shaper steps, 65,536 to a credit
SHAPER_UNIT = 65536 // CREDIT_UNITS
SHAPER_BYTE = SHAPER_UNIT // 64
SHAPER_FLOOR = -1024 * 65536
RESEND_WAIT_PERIODS = 9
CUT_TOKENS_PER_CREDIT = 4
CUT_TOKEN_CAP = 8


@dataclass
class Packet:
    data: bytes
    dest: int = 0
    port: int = 0
    tclass: int = 0
    mcast: int = 0
    mc_group: int = 0
    abort: int = 0
    source: int = -1
    ident: int = -1
    time: int = 0


@dataclass
class Delivered:
    data: bytes
    source: int
    port: int
    tclass: int
    mcast: int = 0
    mc_group: int = 0
    error: int = 0
    time: int = 0


def split_packed(cell_length, offset2, offset3):
    """Lengths of the packets of one packed cell."""
    first = offset2 if offset2 else cell_length
    lengths = [first]
    if offset2:
        second_end = offset3 if offset3 else cell_length
        lengths.append(second_end - offset2)
        if offset3:
            lengths.append(cell_length - offset3)
    return lengths


def segment(packet):
    """Cells of one packet that is not packed, without sequence numbers."""
    data = packet.data[:MAX_PKT_BYTES]
    truncated = len(packet.data) > MAX_PKT_BYTES
    chunks = [data[i:i + CELL_BYTES] for i in range(0, len(data), CELL_BYTES)]
    cells = []
    for index, chunk in enumerate(chunks):
        last = index == len(chunks) - 1
        cells.append(Cell(
            cell_type=CELL_MCAST if packet.mcast else CELL_UNICAST,
            dest=packet.mc_group if packet.mcast else packet.dest,
            tclass=packet.tclass, port=packet.port, sop=int(index == 0), eop=int(last),
            poison=int(last and (packet.abort or truncated)), length=len(chunk),
            payload=chunk).seal())
    assert len(cells) <= MAX_PKT_CELLS
    return cells


def pack(packets):
    """One packed cell from up to three small unicast packets to one VOQ."""
    data = b"".join(p.data for p in packets)
    offsets = [0, 0]
    position = 0
    for index, packet in enumerate(packets):
        if index:
            offsets[index - 1] = position
        position += len(packet.data)
    first = packets[0]
    return Cell(cell_type=CELL_UNICAST, dest=first.dest, tclass=first.tclass, port=first.port,
                sop=1, eop=1, length=len(data), offset2=offsets[0], offset3=offsets[1],
                payload=data).seal()


def can_pack(packet):
    return not packet.mcast and not packet.abort and 0 < len(packet.data) <= PACK_MAX_BYTES


class Voq:
    def __init__(self):
        self.packets = collections.deque()   # queue-level packets: [cells, units, idle_start]
        self.cells = 0
        self.enqueued = 0
        self.credit = 0
        self.dequeued = 0
        self.quiet_visits = 0
        self.forfeit_pending = False


class Context:
    def __init__(self):
        self.known = False
        self.expected = 0
        self.held = {}
        self.first_arrival = None
        self.first_seq = 0
        self.open = None
        self.drop_to_sop = False
        self.last_release = 0
        self.out_of_window = 0


class Flow:
    def __init__(self):
        self.requested = 0
        self.granted = 0
        self.session = 0
        self.synced = False
        self.probe = None                    # (G, time) of the oldest credit not yet shown
        self.grant_time = 0


class AdapterModel:
    """Transaction-level adapter, used as reference and as a peer on the fabric model."""

    def __init__(self, adapter_id, config, links=None, send=None):
        self.adapter_id = adapter_id
        self.config = config
        self.links = links if links is not None else config.size["links"]
        self.send = send
        self.session = 0
        self.class_map = list(range(config.size["classes"]))
        self.class_weight = [1] * config.size["classes"]
        self.depth_limit = 256
        self.reserve = IBUF_RESERVE_MIN
        self.delivered = []
        self.counters = collections.Counter()
        self.mesh = False
        self.reset(0)

    # State after a core reset
    def reset(self, now):
        if hasattr(self, "contexts"):
            self.count_reset_discards()
        config = self.config
        self.session = (self.session + 1) & 0xFF
        self.running_at = now + config.timers["quiet"]
        self.sysports = config.sysport_table()
        self.groups = config.groups_of(self.adapter_id)
        self.flow_table = config.flow_table(self.adapter_id)
        self.voqs = collections.defaultdict(Voq)
        self.mc_queues = collections.defaultdict(collections.deque)
        self.mc_tag = collections.Counter()
        self.free_buffers = config.size["ibufs"]
        self.open_pack = None
        self.seq = collections.Counter()
        self.tx_fifo = collections.defaultdict(collections.deque)
        self.ctrl_fifo = collections.deque()
        self.link_busy = [0] * self.links
        self.link_rr = 0
        self.spray_next = collections.Counter()
        self.control_next = collections.Counter()
        self.reach_rows = [(0, -1)] * self.links
        self.beacon_links = set()
        self.group_changed = set()
        self.group_priority_sent = {}
        self.group_growth = collections.Counter()
        self.group_sent_tick = {}
        self.reset_time = now
        self.next_refresh = now + config.timers["refresh"]
        self.contexts = collections.defaultdict(Context)
        self.mc_partial = {}
        self.peer_epoch = {}
        self.flows = collections.defaultdict(Flow)
        self.round_trip = {}
        self.shaper = collections.Counter()
        self.token_phase = collections.Counter()
        self.cut_tokens = collections.Counter()
        self.token_wait = set()
        self.flow_rr = collections.Counter()
        self.pending_credit = collections.defaultdict(dict)
        self.last_tick = now

    def count_reset_discards(self):
        """Count the packets that a core reset throws away, those held at the receive side and
        those not yet sent whole."""
        def packets(cell):
            return len(split_packed(cell.length, cell.offset2, cell.offset3)) if cell.sop else 0

        # Held in reorder and multicast reassembly
        received = len(self.mc_partial)
        for context in self.contexts.values():
            received += context.open is not None
            received += sum(packets(cell) for cell, _ in context.held.values())

        # Queued, packing or part sent
        queued = sum(packets(entry[0][0]) for queue in self.voqs.values()
                     for entry in queue.packets)
        queued += sum(len(queue) for queue in self.mc_queues.values())
        if self.open_pack is not None:
            queued += len(self.open_pack[1])
        for fifo in self.tx_fifo.values():
            queued += sum(packets(cell) for cell in fifo)
            queued += bool(fifo) and not fifo[0].sop
        self.counters["reset_rx_discards"] += received
        self.counters["reset_tx_discards"] += queued

    @property
    def epoch(self):
        return self.session & 1

    def running(self, now):
        return now >= self.running_at

    # Ingress admission and segmentation
    def set_reserve(self, value):
        """Write RESERVE, which keeps its least value against a lower write."""
        self.reserve = max(value, IBUF_RESERVE_MIN)

    def voq_of(self, packet):
        base = self.sysports.get(self.config.sysport(packet.dest, packet.port))
        if base is None:
            return None
        return base + self.class_map[packet.tclass]

    def offer(self, packet, now):
        """Admit one packet at s_axis; returns the drop reason or None."""
        packet.source = self.adapter_id
        self.counters["rx_packets"] += 1
        self.counters["rx_bytes"] += len(packet.data)
        if packet.mcast:
            voq = None
        else:
            voq = self.voq_of(packet)
            if voq is None:
                self.counters["drop_unmapped"] += 1
                return "unmapped"
            if self.voqs[voq].cells >= self.depth_limit:
                self.counters["drop_depth"] += 1
                return "depth"
        if self.free_buffers < self.reserve:
            self.counters["drop_reserve"] += 1
            return "reserve"
        if len(packet.data) > MAX_PKT_BYTES:
            self.counters["truncated"] += 1
        if packet.abort:
            self.counters["aborted"] += 1

        # Join or close the open packed cell
        if self.open_pack is not None:
            pack_voq, members, last = self.open_pack
            joins = (can_pack(packet) and voq == pack_voq and len(members) < 3
                     and sum(len(p.data) for p in members) + len(packet.data) <= CELL_BYTES
                     and now - last <= self.config.timers["pack_hold"])
            if joins:
                members.append(packet)
                self.open_pack = (pack_voq, members, now)
                return None
            self.close_pack(now)
        # Take the buffers at admission, the open packed cell's included, so that the next
        # packet is decided with every cell ahead of it counted
        if can_pack(packet):
            self.open_pack = (voq, [packet], now)
            self.free_buffers -= 1
            return None

        cells = segment(packet)
        self.free_buffers -= len(cells)
        self.enqueue(voq, packet, cells, now)
        return None

    def close_pack(self, now):
        voq, members, _ = self.open_pack
        self.open_pack = None
        self.enqueue(voq, members[0], [pack(members)], now)

    def enqueue(self, voq, packet, cells, now):
        if packet.mcast:
            self.mc_queues[packet.tclass].append(cells)
            return
        queue = self.voqs[voq]
        idle_start = not queue.packets and queue.dequeued == queue.enqueued
        units = sum(units_of(c.length) for c in cells)
        for cell in cells:
            cell.meta["voq"] = voq
        queue.packets.append([cells, units, idle_start])
        queue.cells += len(cells)
        queue.quiet_visits = 0
        queue.forfeit_pending = False
        queue.enqueued = (queue.enqueued + units) & COUNT_MASK
        group = voq // VOQS_PER_GROUP
        self.group_changed.add(group)
        self.group_growth[group] += units
        step = self.config.status_step
        if idle_start and self.group_priority_sent.get(group, -1) < self.next_refresh:
            self.group_priority_sent[group] = self.next_refresh
            self.send_status(group, now)
            self.counters["priority_sent"] += 1
        elif (step and self.group_growth[group] >= step
              and self.group_sent_tick.get(group, -1) < self.gap_tick(now)):
            self.send_status(group, now)
            self.counters["early_sent"] += 1

    def gap_tick(self, now):
        """Index of the STATUS_GAP interval that holds cycle now."""
        gap = self.config.status_gap
        return (now - self.reset_time) // gap if gap else now

    # Credit-gated start of VOQ head packets
    def start_packets(self, now):
        for voq, queue in self.voqs.items():
            while queue.packets:
                cells, units, idle_start = queue.packets[0]
                room = count_diff(queue.credit, queue.dequeued)
                if not (room >= units or (idle_start and room > 0)):
                    break
                queue.packets.popleft()
                queue.cells -= len(cells)
                queue.dequeued = (queue.dequeued + units) & COUNT_MASK
                self.group_changed.add(voq // VOQS_PER_GROUP)
                for cell in cells:
                    key = (cell.dest, cell.tclass)
                    cell.seq = self.seq[key] & SEQ_MASK
                    self.seq[key] += 1
                    self.tx_fifo[cell.dest].append(cell)
        for tclass, queue in self.mc_queues.items():
            while queue:
                cells = queue.popleft()
                tag = self.mc_tag[tclass] & 0x3FF
                self.mc_tag[tclass] += 1
                for index, cell in enumerate(cells):
                    cell.seq = tag << 6 | index
                    self.tx_fifo[("mc", cell.dest)].append(cell)

    # Status cells
    def send_status(self, group, now):
        entry = self.groups.get(group)
        if entry is None:
            return
        dest, first_flow = entry
        self.group_growth[group] = 0
        self.group_sent_tick[group] = self.gap_tick(now)
        first_voq = group * VOQS_PER_GROUP
        pairs = []
        for voq in range(first_voq, first_voq + VOQS_PER_GROUP):
            queue = self.voqs.get(voq)
            pairs.append((queue.enqueued, queue.credit) if queue else (0, 0))
        payload = status_payload(first_flow, first_voq, self.session, pairs)
        self.ctrl_fifo.append(control_cell(CELL_STATUS, self.adapter_id, dest, payload, self.epoch))
        self.counters["status_sent"] += 1

    def dormant_visit(self):
        """Advance every VOQ's quiet count at a scanner visit.

        Returns the groups holding a dormant VOQ and the one VOQ per group that forfeits."""
        periods = self.config.timers["forfeit"]
        groups = set()
        forfeits = {}
        if not periods:
            return groups, forfeits
        for group in sorted(self.groups):
            for voq in range(group * VOQS_PER_GROUP, (group + 1) * VOQS_PER_GROUP):
                queue = self.voqs[voq]
                dormant = queue.forfeit_pending
                if not dormant:
                    queue.quiet_visits += 1
                    if queue.quiet_visits >= periods:
                        queue.quiet_visits = 0
                        dormant = True
                if not dormant:
                    continue
                groups.add(group)

                # Only one VOQ of a group forfeits at a visit, the others wait for the next
                surplus = count_newer(queue.credit, queue.enqueued)
                queue.forfeit_pending = surplus and group in forfeits
                if surplus and group not in forfeits:
                    forfeits[group] = voq
        return groups, forfeits

    def forfeit(self, voq):
        """Advance E and Q together by the surplus C - E."""
        queue = self.voqs[voq]
        surplus = count_diff(queue.credit, queue.enqueued)
        queue.enqueued = queue.credit
        queue.dequeued = (queue.dequeued + surplus) & COUNT_MASK
        self.group_changed.add(voq // VOQS_PER_GROUP)
        self.counters["forfeits"] += 1
        self.counters["forfeited_units"] += surplus

    def refresh(self, now):
        if self.mesh:
            self.beacon_links = set(range(self.links))
        dormant, forfeits = self.dormant_visit()
        outstanding = set()
        for voq, queue in self.voqs.items():
            if count_newer(queue.enqueued, queue.credit):
                outstanding.add(voq // VOQS_PER_GROUP)
        for group in sorted(self.group_changed | outstanding | dormant):
            self.send_status(group, now)
        self.group_changed = set()

        # A forfeited group goes out again at the next visit with E equal to C
        for voq in forfeits.values():
            self.forfeit(voq)

    def on_credit(self, cell):
        message = parse_credit(cell.payload)
        for voq, granted in message["entries"]:
            queue = self.voqs[voq]
            if message["session"] == self.session and count_newer(granted, queue.credit):
                queue.credit = granted
                self.group_changed.add(voq // VOQS_PER_GROUP)
                self.counters["credits_accepted"] += 1
            else:
                self.counters["credits_ignored"] += 1

    # Egress credit scheduler
    def on_status(self, cell, now):
        message = parse_status(cell.payload)
        source = cell.source
        refresh = self.config.timers["refresh"]
        for index, (enqueued, credit) in enumerate(message["entries"]):
            flow_id = message["first_flow"] + index
            entry = self.flow_table.get(flow_id)
            if entry is None or entry.source != source:
                continue
            flow = self.flows[flow_id]
            if (not flow.synced or flow.session != message["session"]
                    or count_newer(credit, flow.granted)):
                flow.requested = enqueued
                flow.granted = credit
                flow.session = message["session"]
                flow.synced = True
                flow.probe = None
                self.counters["adoptions"] += 1
                continue
            if count_newer(enqueued, flow.requested):
                self.charge_spent(entry.port, flow, enqueued)
                flow.requested = enqueued
            if flow.probe is None:
                continue
            awaited, since = flow.probe

            # Resend once the awaited credit is missing later than the source's round trip
            if count_newer(awaited, credit):
                if now - since > self.resend_wait(source, refresh):
                    self.pending_credit[(source, flow.session)][entry.source_voq] = flow.granted
                    flow.probe = (flow.granted, now)
                    self.counters["resends"] += 1
                continue

            # Learn the round trip, then await the newest grant if it is still missing
            self.learn_round_trip(source, now - since, refresh)
            if count_newer(flow.granted, credit):
                flow.probe = (flow.granted, flow.grant_time)
            else:
                flow.probe = None

    def resend_wait(self, source, refresh):
        trip = self.round_trip.get(source)
        if trip is None:
            return RESEND_WAIT_PERIODS * refresh
        return max(refresh, trip)

    def learn_round_trip(self, source, sample, refresh):
        trip = self.round_trip.get(source)
        if trip is None or sample > trip:
            self.round_trip[source] = sample
        elif sample + refresh < trip:
            self.round_trip[source] = trip - refresh / 8

    def idle_credit(self):
        total = 0
        for flow in self.flows.values():
            over = count_diff(flow.granted, flow.requested)
            if over > 0:
                total += over + MAX_PKT_UNITS
        return total

    def charge_spent(self, port, flow, enqueued):
        """Charge the port for idle credit that a status shows spent, the part of the request's
        growth that the flow's grant already covered."""
        if count_newer(flow.granted, flow.requested):
            spent = min(count_diff(enqueued, flow.requested), count_diff(flow.granted, flow.requested))
            self.shaper[port] = max(self.shaper[port] - SHAPER_UNIT * spent, SHAPER_FLOOR)

    def grant_charge(self, flow):
        """Steps a grant charges: the part of the credit that covers the request."""
        return SHAPER_UNIT * min(count_diff(flow.requested, flow.granted), CREDIT_UNITS)

    def return_rounding(self, port, length, cells):
        """Give a unicast packet's rounding to 64-byte units back to its port as it leaves."""
        if cells > 1 or length > PACK_MAX_BYTES:
            self.shaper[port] = min(self.shaper[port] + SHAPER_BYTE * (-length % 64), 2 * 65536)

    def earn(self, port, steps):
        """Add earned shaper steps to a port, with four cut tokens per credit. A port that waits
        for a token picks again once it earns one."""
        self.shaper[port] = min(self.shaper[port] + steps, 2 * 65536)
        phase = self.token_phase[port] + steps * CUT_TOKENS_PER_CREDIT
        if phase >= 65536:
            self.token_wait.discard(port)
        self.cut_tokens[port] = min(self.cut_tokens[port] + phase // 65536, CUT_TOKEN_CAP)
        self.token_phase[port] = phase % 65536

    def port_may_pick(self, port):
        """A port that held a cut grant waits until it holds a token again."""
        return port not in self.token_wait or self.cut_tokens[port] > 0

    def next_grant(self, port, flow):
        """G after a grant to the flow, or None when the grant would be cut and the port holds no
        cut token."""
        new_grant = (flow.granted + CREDIT_UNITS) & COUNT_MASK
        over = count_diff(new_grant, flow.requested)
        if over > 0 and self.idle_credit() + over + MAX_PKT_UNITS > self.config.idle_budget:
            if not self.cut_tokens[port]:
                return None
            self.cut_tokens[port] -= 1
            new_grant = flow.requested
        return new_grant

    def grant(self, now, elapsed):
        rate = self.config.port_rate
        ports = self.config.ports_used
        for port in range(ports):
            self.earn(port, rate * elapsed)
            while self.shaper[port] >= 65536:
                backlog = [flow_id for flow_id, entry in self.flow_table.items()
                           if entry.port == port and flow_id in self.flows
                           and self.flows[flow_id].synced
                           and count_newer(self.flows[flow_id].requested, self.flows[flow_id].granted)]
                if not backlog:
                    self.shaper[port] = min(self.shaper[port], 65536)
                    break
                start = self.flow_rr[port]
                backlog.sort(key=lambda f: (f - start - 1) % 4096)
                flow_id = backlog[0]
                if not self.port_may_pick(port):
                    break
                self.flow_rr[port] = flow_id
                flow = self.flows[flow_id]
                new_grant = self.next_grant(port, flow)
                if new_grant is None:
                    self.token_wait.add(port)
                    continue
                self.shaper[port] -= self.grant_charge(flow)
                flow.granted = new_grant
                flow.grant_time = now
                if flow.probe is None:
                    flow.probe = (new_grant, now)
                entry = self.flow_table[flow_id]
                self.pending_credit[(entry.source, flow.session)][entry.source_voq] = new_grant
                self.counters["credits_sent"] += 1

    def flush_credits(self):
        for (source, session), entries in self.pending_credit.items():
            items = sorted(entries.items())
            for start in range(0, len(items), 8):
                payload = credit_payload(session, items[start:start + 8])
                self.ctrl_fifo.append(control_cell(CELL_CREDIT, self.adapter_id, source, payload,
                                                   self.epoch))
                self.counters["credit_cells"] += 1
        self.pending_credit.clear()

    # Receive side
    def receive(self, cell, link, now):
        if cell.cell_type == CELL_REACH:
            self.reach_rows[link] = (parse_reach(cell.payload)["reach"], now)
            return
        self.check_epoch(cell, now)
        if cell.cell_type == CELL_STATUS:
            self.on_status(cell, now)
        elif cell.cell_type == CELL_CREDIT:
            self.on_credit(cell)
        elif cell.cell_type == CELL_UNICAST:
            self.reorder(cell, now)
        elif cell.cell_type == CELL_MCAST:
            self.mc_arrive(cell, now)

    def check_epoch(self, cell, now):
        last = self.peer_epoch.get(cell.source)
        self.peer_epoch[cell.source] = cell.epoch
        if last is None or last == cell.epoch:
            return
        self.counters["peer_resets"] += 1
        for tclass in range(self.config.size["classes"]):
            context = self.contexts[(cell.source, tclass)]
            if context.open is not None:
                self.counters["open_discards"] += 1
            context.open = None
            context.held = {seq: held for seq, held in context.held.items()
                            if held[0].epoch == cell.epoch}
            context.known = True
            context.expected = 0
            context.drop_to_sop = False
            context.out_of_window = 0

    def reorder(self, cell, now):
        context = self.contexts[(cell.source, cell.tclass)]
        if not context.known:
            if context.first_arrival is None:
                context.first_arrival = now
                context.first_seq = cell.seq
            context.held.setdefault(cell.seq, (cell, now))
            return
        ahead = (cell.seq - context.expected) & SEQ_MASK
        behind = (context.expected - cell.seq) & SEQ_MASK
        if ahead == 0:
            context.out_of_window = 0
            self.release(context, cell, now)
            self.drain(context, now)
        elif ahead < REORDER_WINDOW:
            context.out_of_window = 0
            if cell.seq in context.held:
                self.counters["duplicates"] += 1
            else:
                context.held[cell.seq] = (cell, now)
        elif 1 <= behind <= REORDER_WINDOW:
            context.out_of_window = 0
            self.counters["duplicates"] += 1
        else:
            context.out_of_window += 1
            self.counters["out_of_window"] += 1
            if context.out_of_window >= OUT_OF_WINDOW_RESYNC:
                context.known = False
                context.held = {cell.seq: (cell, now)}
                context.first_arrival = now
                context.first_seq = cell.seq
                context.out_of_window = 0
                if context.open is not None:
                    self.counters["open_discards"] += 1
                context.open = None
                self.counters["resyncs"] += 1

    def drain(self, context, now):
        while context.expected in context.held:
            cell, _ = context.held.pop(context.expected)
            self.release(context, cell, now)

    def release(self, context, cell, now):
        context.expected = (context.expected + 1) & SEQ_MASK
        context.last_release = now
        self.counters["released"] += 1
        if context.drop_to_sop:
            if not cell.sop:
                self.counters["dropped_cells"] += 1
                return
            context.drop_to_sop = False
        if cell.sop:
            if context.open is not None:
                self.counters["open_discards"] += 1
            context.open = [cell]
        elif context.open is None:
            self.counters["dropped_cells"] += 1
            return
        else:
            context.open.append(cell)
        if cell.eop:
            cells, context.open = context.open, None
            self.output(cells, now)

    def output(self, cells, now, port=None):
        if any(c.poison for c in cells):
            self.counters["poison_drops"] += 1
            return
        first = cells[0]
        data = b"".join(c.payload[:c.length] for c in cells)
        lengths = [len(data)]
        if len(cells) == 1 and first.cell_type == CELL_UNICAST:
            lengths = split_packed(first.length, first.offset2, first.offset3)
        position = 0
        for length in lengths:
            if first.cell_type == CELL_UNICAST:
                self.return_rounding(first.port if port is None else port, length, len(cells))
            self.delivered.append(Delivered(
                data=data[position:position + length], source=first.source,
                port=first.port if port is None else port, tclass=first.tclass,
                mcast=int(first.cell_type == CELL_MCAST),
                mc_group=first.dest if first.cell_type == CELL_MCAST else 0, time=now))
            position += length
        self.counters["tx_packets"] += len(lengths)

    def mc_arrive(self, cell, now):
        key = (cell.source, cell.tclass, cell.seq >> 6)
        index = cell.seq & 0x3F
        cells, _ = self.mc_partial.get(key, ({}, now))
        cells[index] = cell
        self.mc_partial[key] = (cells, now)
        if cell.eop:
            del self.mc_partial[key]
            ordered = [cells.get(i) for i in range(index + 1)]
            if None in ordered or not ordered[0].sop:
                self.counters["mc_discards"] += 1
                return
            port = self.config.mc_port(self.adapter_id, cell.dest)
            if port is None:
                self.counters["mc_unmapped"] += 1
                return
            self.output(ordered, now, port)

    # Reorder timers
    def run_timers(self, now):
        timers = self.config.timers
        for context in self.contexts.values():
            if not context.known:
                if context.held and now - context.first_arrival >= timers["skew_hold"]:
                    self.begin_unknown(context, now)
                continue
            while context.held:
                oldest = min(arrival for _, arrival in context.held.values())
                if now - oldest < timers["gap_timeout"]:
                    break
                self.counters["gap_timeouts"] += 1
                if context.open is not None:
                    self.counters["open_discards"] += 1
                context.open = None
                context.expected = min(context.held, key=lambda s: (s - context.expected) & SEQ_MASK)
                context.drop_to_sop = True
                self.drain(context, now)
            if not context.held and context.open is not None:
                if now - context.last_release >= timers["open_timeout"]:
                    self.counters["open_timeouts"] += 1
                    self.counters["open_discards"] += 1
                    context.open = None
                    context.drop_to_sop = True
        # Discard a multicast packet that has had no cell for the gap timeout
        for key in [k for k, (_, last) in self.mc_partial.items()
                    if now - last >= timers["gap_timeout"]]:
            del self.mc_partial[key]
            self.counters["mc_discards"] += 1

    def begin_unknown(self, context, now):
        reference = (context.first_seq - REORDER_WINDOW) & SEQ_MASK
        ordered = sorted(context.held, key=lambda s: (s - reference) & SEQ_MASK)
        sops = [s for s in ordered if context.held[s][0].sop]
        context.known = True
        context.first_arrival = None
        if not sops:
            context.held = {}
            context.drop_to_sop = True
            return
        start = sops[0]
        for seq in ordered:
            if seq == start:
                break
            context.held.pop(seq)
            self.counters["dropped_cells"] += 1
        context.expected = start
        self.drain(context, now)

    # Link choice and transmit
    def reaches(self, link, dest, now):
        row, stamp = self.reach_rows[link]
        if stamp < 0 or now - stamp > self.config.timers["reach_timeout"]:
            return False
        return bool(row >> dest & 1)

    def link_up(self, link, now):
        row, stamp = self.reach_rows[link]
        return row != 0 and 0 <= now - stamp <= self.config.timers["reach_timeout"]

    def pinned_link(self, group, tclass, now):
        bucket = (group * 8 + tclass) % 64
        for step in range(self.links):
            link = (bucket + step) % self.links
            if self.link_up(link, now):
                return link
        return None

    def tick(self, now, xoff=None):
        """Advance to cycle now; cells go out through self.send(link, cell, now)."""
        elapsed = now - self.last_tick
        self.last_tick = now
        if not self.running(now):
            return
        if self.open_pack is not None and now - self.open_pack[2] > self.config.timers["pack_hold"]:
            self.close_pack(now)
        if now >= self.next_refresh:
            self.next_refresh += self.config.timers["refresh"]
            self.refresh(now)
        self.start_packets(now)
        self.grant(now, elapsed)
        self.flush_credits()
        self.run_timers(now)
        self.transmit(now, xoff)

    def transmit(self, now, xoff):
        horizon = now + 8
        links = range(self.links)
        self.free_mask = sum(1 << link for link in links if self.link_busy[link] <= horizon
                             and not (xoff and xoff(self.adapter_id, link)))
        self.named_mask = {}

        # Repeat the pass over the links while one sends, because a destination's turn can fall
        # on a link that the pass has already visited
        sent = True
        while sent and self.free_mask:
            sent = False
            for step in links:
                link = (self.link_rr + step) % self.links
                if not self.free_mask >> link & 1:
                    continue
                cell = self.next_cell(link, now, spray=True)
                if cell is None:
                    continue
                cell.source = self.adapter_id
                cell.epoch = self.epoch
                self.link_busy[link] = max(self.link_busy[link], now) + 1 + payload_words(cell.length)
                if self.link_busy[link] > horizon:
                    self.free_mask &= ~(1 << link)
                if cell.is_data:
                    self.free_buffers += 1
                self.send(link, cell, now)
                sent = True
        self.link_rr = (self.link_rr + 1) % self.links

    def spray_turn(self, dest, link, now, pointers=None):
        """Take the link for a cell of dest only in its turn: the first link from the
        destination's pointer whose row names dest and that has a free slot. Unicast and control
        cells keep separate pointers."""
        pointers = self.spray_next if pointers is None else pointers
        named = self.named_mask.get(dest)
        if named is None:
            named = sum(1 << number for number in range(self.links)
                        if self.reaches(number, dest, now))
            self.named_mask[dest] = named
        candidates = named & self.free_mask
        if not candidates:
            return False
        start = pointers[dest]
        ahead = candidates >> start
        turn = start + (ahead & -ahead).bit_length() - 1 if ahead else \
            (candidates & -candidates).bit_length() - 1
        if turn != link:
            return False
        pointers[dest] = (link + 1) % self.links
        return True

    def next_cell(self, link, now, spray=False):
        if link in self.beacon_links:
            self.beacon_links.discard(link)
            payload = reach_payload(1 << self.adapter_id, sender=self.adapter_id, from_adapter=1)
            return control_cell(CELL_REACH, self.adapter_id, 0, payload, self.epoch)
        for index, cell in enumerate(self.ctrl_fifo):
            if self.reaches(link, cell.dest, now) and (
                    not spray or self.spray_turn(cell.dest, link, now, self.control_next)):
                del self.ctrl_fifo[index]
                return cell
        for dest in list(self.tx_fifo):
            fifo = self.tx_fifo[dest]
            if not fifo:
                del self.tx_fifo[dest]
                continue
            if isinstance(dest, tuple):
                if link == self.pinned_link(dest[1], fifo[0].tclass, now):
                    return fifo.popleft()
                continue
            if self.reaches(link, dest, now) and (not spray or self.spray_turn(dest, link, now)):
                return fifo.popleft()
        return None

"""Top-level tests of the layout-size pair"""

import collections
import dataclasses
import json
import pathlib
import random

import cocotb

import afa_regs as regs
from pair_env import RTL_IDS, PairEnv
from adapter_model import AdapterModel
from cell_codec import CELL_MCAST, CELL_UNICAST, MAX_PKT_BYTES, Cell, parse_m_tuser
from clos_fabric import ClosFabric

CASES = json.loads((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
                    / "layout_cases.json").read_text())
A, B = RTL_IDS
PEER = 2

# Stream of the crafted cells
GAP_CLASS = 5
GAP_PORT = 1
CELL_LENGTH = 64
FILL_START = 20
FABRIC_DELAY = 30
# Largest POLICE_START and POLICE_CEILING
POLICE_MAX = 0xFFFF

# Decision bound of a context that expires alone (Reordering and reachability, Timers) is
# N + 2R + 3 counted cycles, with N = TIMER_TURN and R = contexts / 32 rows. The scan that
# releases the decided cell adds up to 8 cycles, as the reorder unit tests allow.
TIMER_TURN = 4
RELEASE_SCAN = 8

# Egress latency target from the last word of a cell on its link to the first output beat
# (Performance, Egress latency at full size)
EGRESS_LATENCY = 40

# Whole 256-byte cells of the fill toward the silent destination
CELL_BYTES = 256
MAX_PKT_CELLS = MAX_PKT_BYTES // CELL_BYTES
SILENT_SHAPER_RATE = 8192


def alone_bound(contexts):
    rows = contexts // 2 // 16
    return TIMER_TURN + 2 * rows + 3


class SilentModel(AdapterModel):
    """Reference peer that grants no credit until granting is set."""

    granting = False

    def grant(self, now, elapsed):
        if self.granting:
            super().grant(now, elapsed)


class OutputWatch:
    """First output beat of every packet of one stream at A, with its sequence tag."""

    def __init__(self, env, source, tclass):
        dut = env.dut
        self.env = env
        self.key = (source, tclass)
        self.valid = dut.a_m_axis_tvalid
        self.ready = dut.a_m_axis_tready
        self.last = dut.a_m_axis_tlast
        self.user = dut.a_m_axis_tuser
        self.data = dut.a_m_axis_tdata
        self.inside = False
        self.packets = []               # (cycle, 64 bytes)
        env.cycle_hooks.append(self.on_cycle)

        # Take this stream's packets off the scoreboard, which knows only offered packets
        plain = env.scoreboard.deliver

        def deliver(dest, data, source, port, tclass, *rest):
            if dest == A and (source, tclass) == self.key:
                return None
            return plain(dest, data, source, port, tclass, *rest)

        env.scoreboard.deliver = deliver

    def on_cycle(self, now):
        if not (self.valid.value and self.ready.value):
            return
        first = not self.inside
        self.inside = not self.last.value
        if not first:
            return
        fields = parse_m_tuser(self.user.value.to_unsigned())
        if (fields["source"], fields["tclass"]) != self.key:
            return
        data = self.data.value.to_unsigned() & ((1 << 8 * CELL_LENGTH) - 1)
        self.packets.append((now, data.to_bytes(CELL_LENGTH, "little"), fields))


def crafted_payload(seq):
    rng = random.Random(f"layout-gap-{seq}")
    return seq.to_bytes(4, "little") + bytes(rng.getrandbits(8) for _ in range(CELL_LENGTH - 4))


def reference_run(env, start, arrivals, gap_timeout, end):
    """Replay the arrivals at A into the reference model. Return its deliveries, the cycle in
    which each held cell was decided with the arrival of the oldest cell then held, the cycles of
    its gap skips and its counters."""
    model = AdapterModel(A, env.config)
    model.config = dataclasses.replace(env.config, timers=dict(env.config.timers,
                                                                gap_timeout=gap_timeout))
    context = model.contexts[(PEER, GAP_CLASS)]
    context.known = True
    context.expected = start
    by_cycle = {}
    for cycle, cell in arrivals.values():
        by_cycle.setdefault(cycle, []).append(cell)
    first = min(by_cycle)
    decided = {}
    oldest = {}
    skips = []
    for now in range(first, end):
        held = dict(context.held)
        timeouts = model.counters["gap_timeouts"]
        for cell in by_cycle.get(now, []):
            model.reorder(cell.copy(), now)
        model.run_timers(now)
        for seq in held.keys() - context.held.keys():
            decided[seq] = now
            oldest[seq] = min(arrival for _, arrival in held.values())
        skips += [now] * (model.counters["gap_timeouts"] - timeouts)
    delivered = [int.from_bytes(item.data[:4], "little") for item in model.delivered]
    return delivered, decided, oldest, skips, model.counters


async def gap_run(dut, case):
    """Cells of one context held at several places of the window while the gap fills in order.

    The gap timer runs from the arrival of the oldest held cell, also while the receiver looks
    for the first held cell past the gap, and at GAP_TIMEOUT the context skips every gap whose
    held cell is older than the timeout (interface specification, Data cells and sequence
    numbers). Every held cell must leave A within GAP_TIMEOUT of the oldest arrival plus the
    decision bound of a context that expires alone and the egress latency target. GAP_TIMEOUTS
    counts one for each gap skipped, and fill cells that arrive after their gap was skipped are
    duplicates. The reference model replayed with the arrival cycles gives the releases.
    """
    gap_timeout = CASES["gap_timeout"]
    env = PairEnv(dut, case["name"], max_cycles=60000,
                  timers={regs.CSR_GAP_TIMEOUT: gap_timeout},
                  fabric_args={"min_delay": FABRIC_DELAY, "max_delay": FABRIC_DELAY, "jitter": 0})
    await env.bring_up()
    rtl_a = env.rtl_of(A)
    peer = env.peers[PEER]
    timeout = await rtl_a.read(regs.CSR_GAP_TIMEOUT)
    assert timeout == gap_timeout, f"GAP_TIMEOUT reads {timeout}, {gap_timeout} written"

    # Raise A's allowance past the grants, because the crafted cells travel without credit
    await rtl_a.write(regs.EBUF_POLICE_START, POLICE_MAX)
    await rtl_a.write(regs.EBUF_POLICE_CEILING, POLICE_MAX)

    # Start the context with one packet of the peer
    env.offer(env.packet(PEER, A, CELL_LENGTH, port=GAP_PORT, tclass=GAP_CLASS, seed="gap-warm"))
    assert await env.wait_idle(6000), "first packet of the context not delivered"
    last = (peer.seq[(A, GAP_CLASS)] - 1) & 0xFFFF
    watch = OutputWatch(env, PEER, GAP_CLASS)
    before = await env.counters(rtl_a)

    # Plan the held cells at their cycles and the fill from S + 1 one cell a period
    period = case["period"]
    held = [offset for _, offset in case["held"]]
    fill = [offset for offset in range(1, max(held)) if offset not in held]
    schedule = [(cycle, offset) for cycle, offset in case["held"]]
    schedule += [(FILL_START + period * index, offset) for index, offset in enumerate(fill)]
    schedule.sort(key=lambda item: item[0])
    places = ", ".join(f"S + {offset} at cycle {cycle}" for cycle, offset in case["held"])
    env.log.info(f"S = {last}: held {places}, fill of {len(fill)} cells from S + 1 to "
                 f"S + {fill[-1]} one every {period} cycles")

    # Record the arrival of each crafted cell, its last word on A's link
    arrivals = {}

    def arrived(adapter, link, cell, now):
        if adapter == A and cell.cell_type == CELL_UNICAST and cell.source == PEER \
                and cell.tclass == GAP_CLASS and cell.seq != last:
            arrivals[cell.seq] = (now, cell)

    env.fabric.rtl_delivery_listeners.append(arrived)

    # Send through the peer's links in turn
    origin = env.now
    for index, (cycle, offset) in enumerate(schedule):
        while env.now - origin < cycle:
            await env.cycles(1)
        seq = (last + offset) & 0xFFFF
        cell = Cell(cell_type=CELL_UNICAST, source=PEER, dest=A, tclass=GAP_CLASS, seq=seq,
                    epoch=peer.epoch, sop=1, eop=1, length=CELL_LENGTH, port=GAP_PORT,
                    payload=crafted_payload(seq)).seal()
        peer.send(index % env.links, cell, env.now)
        if offset in held:
            env.log.info(f"cycle {env.now}: S + {offset} sent")

    # Wait for every decision and the late fill cells
    settle = timeout + alone_bound(env.config.size["contexts"]) + RELEASE_SCAN + EGRESS_LATENCY
    await env.cycles(settle)
    after = await env.counters(rtl_a)
    end = env.now
    assert len(arrivals) == len(schedule), \
        f"{len(arrivals)} of {len(schedule)} crafted cells reached A"

    # Replay the same arrivals into the reference model
    start = (last + 1) & 0xFFFF
    expected, decided, oldest, skips, counters = reference_run(env, start, arrivals, timeout,
                                                               end)
    assert skips, "the reference model skipped no gap"
    env.log.info(f"the model skips {len(skips)} gaps at cycles {skips}, "
                 f"{counters['duplicates']} duplicates")

    # Collect what A delivered
    delivered = []
    problems = []
    for cycle, data, fields in watch.packets:
        seq = int.from_bytes(data[:4], "little")
        if data != crafted_payload(seq):
            problems.append(f"cycle {cycle}: packet of the stream with a payload of no sent cell")
        delivered.append((seq, cycle))
    seen = {seq: cycle for seq, cycle in delivered}
    order = [(seq - start) & 0xFFFF for seq, _ in delivered]
    if order != sorted(order) or len(set(order)) != len(order):
        problems.append(f"A delivered the stream out of order or twice: offsets "
                        f"{[o + 1 for o in order][:8]}...")

    # Check the held cells against the model's decision, the decision bound and egress latency
    bound = alone_bound(env.config.size["contexts"]) + RELEASE_SCAN + EGRESS_LATENCY
    model_seqs = set(expected)
    for offset in sorted(held):
        seq = (last + offset) & 0xFFFF
        arrival = arrivals[seq][0]
        if seq not in model_seqs or seq not in decided:
            problems.append(f"the reference model did not deliver S + {offset}")
            continue
        rank = sum(1 for other in held if decided.get((last + other) & 0xFFFF) == decided[seq]
                   and other < offset)
        limit = decided[seq] + bound + rank
        since = oldest[seq]
        if seq not in seen:
            problems.append(f"S + {offset} (arrived at cycle {arrival}) not delivered by cycle "
                            f"{end}, the model decided it at {decided[seq]}, limit {limit}")
        elif seen[seq] > limit:
            problems.append(f"S + {offset} left {seen[seq] - arrival} cycles after its arrival "
                            f"and {seen[seq] - since} after the oldest held cell, limit "
                            f"{limit - since} (the model decided it after {decided[seq] - since})")
        else:
            env.log.info(f"S + {offset} left {seen[seq] - arrival} cycles after its arrival "
                         f"and {seen[seq] - since} after the oldest held cell, limit "
                         f"{limit - since}")

    # Check the fill cells against the model. A cell that arrived within the decision bound
    # after one of the model's skips can go either way.
    window = alone_bound(env.config.size["contexts"]) + RELEASE_SCAN
    missing = []
    kept = []
    for offset in fill:
        seq = (last + offset) & 0xFFFF
        cycle = arrivals[seq][0]
        if any(skip <= cycle <= skip + window for skip in skips):
            continue
        if seq in model_seqs and seq not in seen:
            missing.append(offset)
        if seq not in model_seqs and seq in seen:
            kept.append(offset)
    if missing:
        problems.append(f"{len(missing)} fill cells that the model delivers were not delivered, "
                        f"S + {missing[0]} to S + {missing[-1]}")
    if kept:
        problems.append(f"{len(kept)} fill cells that the model drops as duplicates were "
                        f"delivered, S + {kept[0]} to S + {kept[-1]}")
    late = sum(1 for offset in fill if (last + offset) & 0xFFFF not in seen)
    gap_timeouts = after["gap_timeouts"] - before["gap_timeouts"]
    duplicates = after["duplicates"] - before["duplicates"]
    env.log.info(f"A delivered {len(delivered)} cells of the stream, GAP_TIMEOUTS +{gap_timeouts}, "
                 f"DUPLICATES +{duplicates}; the model delivered {len(expected)}")
    if gap_timeouts != counters["gap_timeouts"]:
        problems.append(f"GAP_TIMEOUTS counted {gap_timeouts}, the model {counters['gap_timeouts']}")
    if duplicates != late:
        problems.append(f"DUPLICATES counted {duplicates} for {late} fill cells not delivered")
    if counters["duplicates"] + counters["dropped_cells"] != len(fill) + len(held) \
            - len(expected):
        problems.append("the reference model left cells neither delivered nor dropped")
    for text in problems[:12]:
        env.log.error(text)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    await env.finish()


def gap_test(case):
    async def run(dut):
        await gap_run(dut, case)

    run.__doc__ = gap_run.__doc__
    return cocotb.test(name=case["name"])(run)


for gap_case in (CASES["held_run"] + CASES["held_apart"] + CASES["held_after_run"]
                 + CASES["held_places"]):
    globals()[gap_case["name"]] = gap_test(gap_case)


async def reserve_run(dut, case):
    """A maximum packet offered with the ingress buffer at RESERVE plus a margin.

    A packet is refused when free ingress buffers are below RESERVE, and the reserve lets every
    admitted packet finish (interface specification, Admission and queueing). The destination
    grants no credit while the ingress buffer is filled with whole 256-byte cells toward it and
    the 9,216-byte packet is offered with its 36 beats back to back. An admitted packet takes all
    of its cells and is delivered whole once the destination grants, and a refused one is counted
    in DROP_RESERVE. The reference model, set to the RESERVE and FREE_BUFFERS read from A, decides
    admission.
    """
    env = PairEnv(dut, case["name"], max_cycles=40000,
                  timers={regs.CSR_PACK_HOLD: 0, regs.IBUF_DEPTH_LIMIT: 65535})
    peer = env.peers[PEER]
    peer.__class__ = SilentModel
    peer.config = dataclasses.replace(env.config, shaper_rate=SILENT_SHAPER_RATE)
    await env.bring_up()
    rtl_a = env.rtl_of(A)
    reserve = await rtl_a.read(regs.IBUF_RESERVE)
    free = await rtl_a.read(regs.IBUF_FREE_BUFFERS)
    target = reserve + case["margin"]
    env.log.info(f"RESERVE {reserve}, FREE_BUFFERS {free}, filling to {target} free")

    # Set the reference admission from the registers as read
    model = AdapterModel(A, env.config)
    model.config = dataclasses.replace(env.config, timers=dict(env.config.timers, pack_hold=0))
    model.reserve = reserve
    model.free_buffers = free
    model.depth_limit = 65535

    # Fill with whole cells toward the silent peer, the short packet last, leaving out the lead
    # packet that goes just ahead of the maximum packet
    lead = case.get("lead", 0)
    need = free - target - lead
    sizes = [MAX_PKT_CELLS] * (need // MAX_PKT_CELLS)
    if need % MAX_PKT_CELLS:
        sizes.append(need % MAX_PKT_CELLS)
    for index, cells in enumerate(sizes):
        packet = env.packet(A, PEER, cells * CELL_BYTES, port=index % env.config.ports_used,
                            tclass=index % 4, seed=f"reserve-fill-{index}")
        verdict = model.offer(packet, env.now)
        assert verdict is None, f"the model refuses fill packet {index} ({verdict})"
        env.offer(packet)
    while not rtl_a.source.idle():
        await env.cycles(16)
    await env.cycles(64)
    filled = await rtl_a.read(regs.IBUF_FREE_BUFFERS)
    env.log.info(f"cycle {env.now}: {len(sizes)} fill packets of {need} cells in, FREE_BUFFERS "
                 f"{filled}")
    assert filled == model.free_buffers, \
        f"FREE_BUFFERS reads {filled} after the fill, {model.free_buffers} expected"

    # Offer the lead packet and the maximum packet back to back, and watch the beats
    accepted = []

    def beat(now):
        if rtl_a.s_tvalid.value and rtl_a.s_tready.value:
            accepted.append(now)

    env.cycle_hooks.append(beat)
    if lead:
        packet = env.packet(A, PEER, lead * CELL_BYTES, port=1, tclass=6, seed="reserve-lead")
        verdict = model.offer(packet, env.now)
        assert verdict is None, f"the model refuses the lead packet ({verdict})"
        env.offer(packet)
        env.log.info(f"cycle {env.now}: {lead}-cell lead packet offered, {model.free_buffers} "
                     f"free after it in the model")
    packet = env.packet(A, PEER, MAX_PKT_BYTES, port=0, tclass=6, seed="reserve-jumbo")
    offered_at = model.free_buffers
    verdict = model.offer(packet, env.now)
    env.log.info(f"cycle {env.now}: 9,216-byte packet offered at {offered_at} free in the "
                 f"model, which {'refuses' if verdict else 'admits'} it")
    env.offer(packet, expect_drop=verdict is not None)
    while not rtl_a.source.idle():
        await env.cycles(16)
    await env.cycles(64)
    env.cycle_hooks.remove(beat)
    after = await rtl_a.read(regs.IBUF_FREE_BUFFERS)
    drops = await rtl_a.read(regs.PKT_IN_DROP_RESERVE)
    span = accepted[-1] - accepted[0] + 1 if accepted else 0
    env.log.info(f"{len(accepted)} beats accepted over {span} cycles, FREE_BUFFERS {after}, "
                 f"DROP_RESERVE {drops}")
    problems = []
    beats = lead + MAX_PKT_CELLS
    if len(accepted) != beats or span != beats:
        problems.append(f"{len(accepted)} beats accepted over {span} cycles, {beats} back to "
                        f"back expected")
    if after != model.free_buffers:
        problems.append(f"FREE_BUFFERS {after} after the packet, the model {model.free_buffers}")
    if drops != model.counters["drop_reserve"]:
        problems.append(f"DROP_RESERVE {drops}, the model {model.counters['drop_reserve']}")

    # Let the destination grant, and drain
    peer.granting = True
    drained = await env.wait_idle(30000)
    if not drained:
        problems.append(f"{env.scoreboard.outstanding()} packets still owed after the grants")
    for text in problems:
        env.log.error(text)
    counts = await env.finish(expect_drops=model.counters["drop_reserve"])
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    assert counts[A]["drop_reserve"] == model.counters["drop_reserve"], "DROP_RESERVE at the end"
    assert counts[A]["ibuf_free"] == free, \
        f"FREE_BUFFERS ends at {counts[A]['ibuf_free']}, {free} at the start"


def reserve_test(case):
    async def run(dut):
        await reserve_run(dut, case)

    run.__doc__ = reserve_run.__doc__
    return cocotb.test(name=case["name"])(run)


for reserve_case in CASES["reserve_margins"]:
    globals()[reserve_case["name"]] = reserve_test(reserve_case)


# Multicast relink after a link loss
RELINK = CASES["mc_relink"]
TAG_COUNT_BITS = 5
INDEX_BITS = 6
INDEX_MASK = (1 << INDEX_BITS) - 1


def cell_chunks(data):
    return [data[start:start + CELL_BYTES] for start in range(0, len(data), CELL_BYTES)]


class BeatWatch:
    """First and last accepted beat of every packet on A's s_axis, in order."""

    def __init__(self, env):
        dut = env.dut
        self.valid = dut.a_s_axis_tvalid
        self.ready = dut.a_s_axis_tready
        self.last = dut.a_s_axis_tlast
        self.first = []
        self.end = []
        self.inside = False
        env.cycle_hooks.append(self.on_cycle)

    def on_cycle(self, now):
        if not (self.valid.value and self.ready.value):
            return
        if not self.inside:
            self.first.append(now)
        self.inside = not self.last.value
        if self.last.value:
            self.end.append(now)


class CellLedger:
    """Every multicast cell that A sent, matched by payload to the packet it belongs to."""

    def __init__(self, packets):
        self.packets = packets
        self.chunks = [cell_chunks(packet.data) for packet in packets]
        self.by_flow = collections.defaultdict(list)
        for number, (packet, chunks) in enumerate(zip(packets, self.chunks)):
            for index, chunk in enumerate(chunks):
                self.by_flow[(packet.mc_group, packet.tclass)].append((number, index, chunk))
        self.seen = collections.defaultdict(dict)   # number -> index -> [(cycle, link, kind, tag)]
        self.ordered = []                           # (cycle, link, cell, kind, (number, index))

    def identify(self, cell, complete):
        """Return the (packet number, cell index) that the cell's payload belongs to, looking
        past the index in its header, which may be wrong."""
        claimed = cell.seq & INDEX_MASK
        places = self.by_flow.get((cell.dest, cell.tclass), [])
        if complete:
            match = [(n, i) for n, i, chunk in places if chunk == cell.payload]
        elif cell.payload:
            match = [(n, i) for n, i, chunk in places if chunk.startswith(cell.payload)]
        else:
            match = [(n, i) for n, i, _ in places if i == claimed]
        if not match:
            return None

        # Prefer the claimed index, then a cell not yet seen, for short chunks that are equal
        match.sort(key=lambda place: (place[1] != claimed, place[1] in self.seen[place[0]]))
        return match[0]

    def load(self, paths, source):
        records = []
        for cell_paths in paths.values():
            for path in cell_paths:
                cell = path.cell
                if path.uplink[0] != source or cell.cell_type != CELL_MCAST:
                    continue
                reasons = {reason for reason, *_ in path.lost}
                kind = "cut" if path.cut else "down" if "uplink down" in reasons else "sent"
                records.append((path.sent, path.uplink[1], cell, kind))
        records.sort(key=lambda record: (record[0], record[1]))
        for cycle, link, cell, kind in records:
            place = self.identify(cell, kind != "cut")
            self.ordered.append((cycle, link, cell, kind, place))
            if place is not None:
                number, index = place
                self.seen[number].setdefault(index, []).append(
                    (cycle, link, kind, cell.seq >> INDEX_BITS))

    def numbering_problems(self, name):
        """Check the tag and index of every whole cell on every link, class by class."""
        problems = []
        state = {}
        for cycle, link, cell, kind, place in self.ordered:
            if kind != "sent":
                continue
            tag = cell.seq >> INDEX_BITS
            index = cell.seq & INDEX_MASK
            count = tag & ((1 << TAG_COUNT_BITS) - 1)
            where = f"cycle {cycle}, link {link}, class {cell.tclass}"
            if place is None:
                problems.append(f"{where}: tag {tag} index {index} matches no offered packet")
                continue
            number, true_index = place
            faults = []
            if tag >> TAG_COUNT_BITS != link:
                faults.append(f"the tag names link {tag >> TAG_COUNT_BITS}")
            if index != true_index:
                faults.append(f"the cell carries index {index}")
            entry = state.setdefault((link, cell.tclass), {"open": None, "tag": None, "next": 0,
                                                           "count": None})
            if cell.sop:
                last = entry["count"]
                if entry["open"] is not None:
                    total = len(self.chunks[entry["open"]])
                    faults.append(f"while {name(entry['open'])} under tag {entry['tag']} has "
                                  f"sent {entry['next']} of its {total} cells")
                elif last is not None and count != (last + 1) % (1 << TAG_COUNT_BITS):
                    faults.append(f"the tag count follows {last}")
            elif entry["open"] is None:
                faults.append("sop is clear and no packet of the class is open")
            elif (number, tag, true_index) != (entry["open"], entry["tag"], entry["next"]):
                faults.append(f"cell {entry['next']} of {name(entry['open'])} under tag "
                              f"{entry['tag']} was due")
            if faults:
                problems.append(f"{where}: cell {true_index} of {name(number)} under tag {tag}, "
                                + ", ".join(faults))
            if cell.sop or faults:
                entry.update(open=number, tag=tag, count=count)
            entry["next"] = true_index + 1
            if cell.eop:
                entry["open"] = None
        return problems


async def relink_run(dut, case):
    """A link is lost while packets of one class are open on both links.

    A is the only member of eight multicast groups, and the fabric returns every copy on the
    link it left on. After one unicast packet per class has opened A's contexts and one short
    packet per (group, class) flow has shown the link of each flow's bucket, A takes about 100
    multicast packets of 1 to 9,216 bytes in random classes and groups. Link 1 fails a set time
    after the last beat of a long packet whose flow is on link 0, with an earlier packet of the
    same class queued for link 1, and stays down.

    Cells of one class leave one packet after another on each link, and each packet keeps one
    tag, from cell index 0 up (Links, spray and receive arbiter, Cell build). On the relink only
    packets with a cell on the lost link are lost (Aedicule-FA interface specification, Multicast
    cells), so every other packet is delivered whole and in order, and ABANDONED_CELLS and
    DROPPED_LINK_DOWN count only cells of packets that had a cell on link 1. The test also checks
    that the case was produced: a relinked packet of a class followed, on link 0, a packet of
    that class that entered after it and had started on link 0 before the relink.
    """
    lost_link = RELINK["lost_link"]
    timers = {regs.CSR_SKEW_HOLD: RELINK["skew_hold"],
              regs.CSR_LINK_UP_CYCLES: RELINK["link_up_cycles"],
              regs.CSR_QUIET_CYCLES: RELINK["quiet_cycles"]}
    delay = RELINK["return_delay"]
    env = PairEnv(dut, case["name"], max_cycles=90000, timers=timers,
                  fabric_args={"min_delay": delay, "max_delay": delay, "jitter": 0})
    rng = random.Random(case["seed"])
    ports = env.config.ports_used
    classes = env.config.size["classes"]
    kept_link = 1 - lost_link

    # Make A the only member of eight groups
    groups = sorted(rng.sample(range(env.config.size["mc_groups"]), RELINK["groups"]))
    for group in groups:
        env.config.mc_groups[group] = {A: rng.randrange(ports)}
    env.log.info(f"groups {groups}, MC_PORT {[env.config.mc_groups[g][A] for g in groups]}")
    await env.bring_up()
    env.fabric.record_paths()
    rtl_a = env.rtl_of(A)

    # Open every class context of A with one unicast packet to itself
    for tclass in range(classes):
        env.offer(env.packet(A, A, CELL_LENGTH, port=tclass % ports, tclass=tclass,
                             seed=f"{case['seed']}-open-{tclass}"))
    assert await env.wait_idle(8000), "the unicast packets that open the contexts were lost"
    env.log.info(f"cycle {env.now}: {classes} class contexts open")

    # Send one short packet per flow to learn the link of its bucket
    packets = []
    flow_link = {}

    def note_flow(adapter, link, cell):
        if adapter == A and cell.cell_type == CELL_MCAST:
            flow_link.setdefault((cell.dest, cell.tclass), set()).add(link)

    env.fabric.rtl_cell_listeners.append(note_flow)
    for group in groups:
        for tclass in range(classes):
            packet = env.packet(A, 0, CELL_LENGTH, tclass=tclass, mcast=1, mc_group=group,
                                seed=f"{case['seed']}-flow-{group}-{tclass}")
            packets.append(packet)
            env.offer(packet)
    assert await env.wait_idle(8000), "a packet that shows a flow's link was lost"
    env.fabric.rtl_cell_listeners.remove(note_flow)
    split = {flow: links for flow, links in flow_link.items() if len(links) != 1}
    assert not split and len(flow_link) == len(groups) * classes, \
        f"flows not seen on exactly one link: {split or len(flow_link)}"
    flow_link = {flow: links.pop() for flow, links in flow_link.items()}
    on_lost = sum(1 for link in flow_link.values() if link == lost_link)
    env.log.info(f"cycle {env.now}: {on_lost} of {len(flow_link)} flows on link {lost_link}")

    # Draw the packets, and pick the long packet on the kept link after which the link fails
    lengths = RELINK["lengths"]
    burst = []
    for index in range(RELINK["packets"]):
        group = rng.choice(groups)
        tclass = rng.randrange(classes)
        burst.append(env.packet(A, 0, rng.randint(*lengths), tclass=tclass, mcast=1,
                                mc_group=group, seed=f"{case['seed']}-{index}"))
    cells_of = [len(cell_chunks(packet.data)) for packet in burst]
    target = None
    total = 0
    for index, packet in enumerate(burst):
        total += cells_of[index]
        if total > RELINK["free_run_cells"]:
            break
        earlier = [other for other in burst[:index] if other.tclass == packet.tclass
                   and flow_link[(other.mc_group, other.tclass)] == lost_link]
        if flow_link[(packet.mc_group, packet.tclass)] == kept_link and earlier \
                and cells_of[index] >= RELINK["open_cells"] \
                and total - cells_of[index] >= RELINK["lead_cells"]:
            target = index
            break
    assert target is not None, f"seed {case['seed']} draws no long packet on link {kept_link} " \
        f"behind a packet of its class on link {lost_link}"
    env.log.info(f"packet {target} of the burst ({cells_of[target]} cells, group "
                 f"{burst[target].mc_group}, class {burst[target].tclass}) sets the failure")

    # Offer the first packets back to back, and the rest only when the buffer can take them
    first = len(packets)
    packets += burst

    def name(number):
        if number < first:
            return f"flow packet {number}"
        packet = packets[number]
        return f"packet {number - first} of the burst (group {packet.mc_group}, " \
            f"{len(packet.data)} bytes)"

    reserve = await rtl_a.read(regs.IBUF_RESERVE)
    before = await env.counters(rtl_a)
    beats = BeatWatch(env)
    origin = env.now
    env.log.info(f"cycle {origin}: burst of {len(burst)} packets, {sum(cells_of)} cells")

    async def feed():
        offered = 0
        for index, packet in enumerate(burst):
            if offered + cells_of[index] > RELINK["free_run_cells"]:
                while True:
                    while not rtl_a.source.idle():
                        await env.cycles(8)
                    await env.cycles(16)
                    free = await rtl_a.read(regs.IBUF_FREE_BUFFERS)
                    if free - cells_of[index] >= reserve + RELINK["reserve_margin"]:
                        break
                    await env.cycles(64)
            env.offer(packet)
            offered += cells_of[index]
            if index % 20 == 19:
                env.log.info(f"cycle {env.now}: {index + 1} packets offered")

    feeder = cocotb.start_soon(feed())

    # Fail the link a set time after the last beat of the chosen packet
    while len(beats.end) <= target:
        await env.cycles(1)
    await env.cycles(RELINK["fail_after_last_beat"])
    fail_at = env.now
    env.fabric.fail_link(A, lost_link, line="pcs", now=fail_at)
    env.log.info(f"cycle {fail_at}: link_pcs_ok[{lost_link}] falls, {len(beats.end)} packets in")

    # Wait for the rest, then for every delivery that can still come
    await feeder
    while not rtl_a.source.idle():
        await env.cycles(64)
    env.log.info(f"cycle {env.now}: every packet offered")
    await env.wait_idle(60000, quiet=env.config.timers["gap_timeout"] + 1000)
    env.log.info(f"cycle {env.now}: deliveries have stopped")
    after = await env.counters(rtl_a)
    delta = {key: after[key] - before[key] for key in after}

    # Match every cell A sent to its packet, and check the numbering on each link
    ledger = CellLedger(packets)
    ledger.load(env.fabric.paths, A)
    problems = ledger.numbering_problems(name)
    assert len(beats.end) == len(burst), f"{len(beats.end)} of {len(burst)} packets accepted"
    end = [None] * first + beats.end
    start = [None] * first + beats.first

    # Sort the packets by the links their cells used
    lost_packets = set()
    unseen = 0
    for number, packet in enumerate(packets):
        seen = ledger.seen[number]
        count = len(ledger.chunks[number])
        links = {link for records in seen.values() for _, link, _, _ in records}
        flow = flow_link[(packet.mc_group, packet.tclass)]
        if not seen and flow == lost_link and number >= first and end[number] < fail_at:
            lost_packets.add(number)
            unseen += count
            continue
        if lost_link in links:
            lost_packets.add(number)
            unseen += count - len(seen)
            if kept_link in links:
                problems.append(f"{name(number)} has cells on both links")
            continue
        missing = [index for index in range(count) if index not in seen]
        twice = [index for index, records in seen.items() if len(records) > 1]
        tags = sorted({records[0][3] for records in seen.values()})
        if missing:
            problems.append(f"{name(number)}, with no cell on link {lost_link}, sent "
                            f"{count - len(missing)} of its {count} cells")
        if twice:
            problems.append(f"{name(number)} sent cell indexes {twice} twice")
        if len(tags) > 1:
            problems.append(f"{name(number)} left under tags {tags}")
    env.log.info(f"{len(lost_packets)} packets had a cell on link {lost_link} or were queued for "
                 f"it, with {unseen} cells never sent")

    # Check the counters against the cells of those packets
    freed = delta["abandoned_cells"] + delta["dropped_link_down"]
    env.log.info(f"ABANDONED_CELLS +{delta['abandoned_cells']}, DROPPED_LINK_DOWN "
                 f"+{delta['dropped_link_down']}, against {unseen} unsent cells of those packets")
    if freed > unseen:
        problems.append(f"ABANDONED_CELLS and DROPPED_LINK_DOWN count {freed} cells, the packets "
                        f"with a cell on link {lost_link} left {unseen} unsent")
    wholly = sum(1 for number in lost_packets if not ledger.seen[number])
    if wholly > delta["dropped_link_down"]:
        problems.append(f"{wholly} packets queued for link {lost_link} sent no cell, and "
                        f"DROPPED_LINK_DOWN counts {delta['dropped_link_down']}")
    refused = sum(delta[key] for key in ("drop_depth", "drop_reserve", "drop_class"))
    if refused:
        problems.append(f"{refused} packets refused at admission")

    # Check that every lost packet had a cell on the lost link
    number_of = {packet.ident: number for number, packet in enumerate(packets)}
    for _, packet in env.scoreboard.lost():
        number = number_of.get(packet.ident)
        if number is not None and number not in lost_packets:
            seen = ledger.seen[number]
            problems.append(f"{name(number)} not delivered, though it had no cell on link "
                            f"{lost_link} ({len(seen)} of {len(ledger.chunks[number])} cells sent "
                            f"on link {kept_link})")

    # Find a relinked packet that followed an earlier-started packet of its class on link 0
    starts = {}
    for cycle, link, cell, kind, place in ledger.ordered:
        if kind == "sent" and link == kept_link and place is not None and place[1] == 0:
            starts.setdefault(place[0], cycle)
    by_class = collections.defaultdict(list)
    for number, cycle in sorted(starts.items(), key=lambda item: item[1]):
        by_class[packets[number].tclass].append((cycle, number))
    cases = []
    for tclass, order in by_class.items():
        for (_, ahead), (cycle, number) in zip(order, order[1:]):
            relinked = (number >= first and number not in lost_packets and end[number] < fail_at
                        and flow_link[(packets[number].mc_group, tclass)] == lost_link
                        and cycle > fail_at)
            queued = (ahead >= first and end[ahead] < fail_at
                      and flow_link[(packets[ahead].mc_group, tclass)] == kept_link
                      and start[ahead] > end[number])
            if relinked and queued:
                cases.append((ahead, number))
    for ahead, number in cases:
        env.log.info(f"relink case: {name(number)}, class {packets[number].tclass}, queued for "
                     f"link {lost_link}, followed {name(ahead)} ({len(ledger.chunks[ahead])} "
                     f"cells, last beat {fail_at - end[ahead]} cycles before the failure) on "
                     f"link {kept_link}")
    if not cases:
        problems.append(f"no relinked packet followed a packet of its class that had started on "
                        f"link {kept_link}, so the case was not produced")

    for text in problems[:16]:
        env.log.error(text)
    try:
        await env.finish(allow_loss=True)
    except AssertionError as error:
        problems.append(f"end of test: {error}")
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


def relink_test(case):
    async def run(dut):
        await relink_run(dut, case)

    run.__doc__ = relink_run.__doc__
    return cocotb.test(name=case["name"])(run)


for relink_case in RELINK["runs"]:
    globals()[relink_case["name"]] = relink_test(relink_case)
# A's own jumbo packets, each cell returned on the link it left on
LOOP_DELAY = 30
LOOP_SIZES = (7168, 9216)
LOOP_PACKETS = 32
LOOP_GAP = (0, 100)
LOOP_SEED = "layout-loop-rowan"
DELIVERY_LIMIT = 4000


class LoopFabric(ClosFabric):
    """Fabric that returns every cell an adapter sends to itself on the link it left on, after
    the same delay, so it adds no skew."""

    def route(self, source, dest, cell, now):
        if dest != source.adapter:
            super().route(source, dest, cell, now)
            return
        self.loop_back(source, cell, now, LOOP_DELAY)


class FirstBeats:
    """Cycle of the first output beat of every packet at A."""

    def __init__(self, env):
        self.rtl = env.rtl_of(A)
        self.last = env.dut.a_m_axis_tlast
        self.inside = False
        self.cycles = []
        env.cycle_hooks.append(self.on_cycle)

    def on_cycle(self, now):
        if not (self.rtl.m_tvalid.value and self.rtl.m_tready.value):
            return
        if not self.inside:
            self.cycles.append(now)
        self.inside = not self.last.value


@cocotb.test()
async def egress_latency_own_jumbo(dut):
    """A sends itself 7,168 to 9,216-byte packets one at a time, with the egress admission by
    flow credit at its reset settings, over a fabric that returns every cell on the link it left
    on after 30 cycles. Every packet must leave A within the egress latency target of the last
    word of its last cell on a link, and arrive whole and in order."""
    env = PairEnv(dut, "egress_latency_own_jumbo", system_size=2, max_cycles=60000)
    env.fabric.__class__ = LoopFabric
    await env.bring_up()
    rtl_a = env.rtl_of(A)
    ports = env.config.ports_used
    classes = env.config.size["classes"]

    # Check the admission settings that the flows start from
    start = await rtl_a.read(regs.EBUF_POLICE_START)
    ceiling = await rtl_a.read(regs.EBUF_POLICE_CEILING)
    env.log.info(f"POLICE_START {start}, POLICE_CEILING {ceiling}")
    assert start == regs.POLICE_START_DEFAULT, f"POLICE_START reads {start}"
    assert ceiling == regs.police_ceiling_default(env.config.size["ebufs"]), \
        f"POLICE_CEILING reads {ceiling}"

    # Start every class context, because a new context holds its first arrivals for SKEW_HOLD
    for tclass in range(classes):
        env.offer(env.packet(A, A, LOOP_SIZES[0], port=tclass % ports, tclass=tclass,
                             seed=f"loop-warm-{tclass}"))
    assert await env.wait_idle(8000), "warm-up packets not delivered"
    env.log.info(f"{classes} class contexts started by cycle {env.now}")

    beats = FirstBeats(env)
    rng = random.Random(LOOP_SEED)
    latencies = []
    over = []
    for index in range(LOOP_PACKETS):
        await env.cycles(rng.randint(*LOOP_GAP))
        length = rng.randint(*LOOP_SIZES)
        tclass = rng.randrange(classes)
        env.last_word_to_rtl.clear()
        beats.cycles.clear()
        env.offer(env.packet(A, A, length, port=index % ports, tclass=tclass,
                             seed=f"loop-{index}"))
        assert await env.wait_idle(DELIVERY_LIMIT), \
            f"packet {index} of {length} bytes not delivered in {DELIVERY_LIMIT} cycles"

        # Count from the last word of its last cell into A to its first beat
        ends = [now for adapter, source, _, now in env.last_word_to_rtl
                if adapter == A and source == A]
        assert ends and beats.cycles, f"packet {index}: arrival or output not seen"
        latency = beats.cycles[0] - max(ends)
        latencies.append(latency)
        env.log.info(f"packet {index} of {length} bytes on class {tclass}: first beat {latency} "
                     f"cycles after its last cell")
        if latency > EGRESS_LATENCY:
            over.append((index, length, latency))
    env.log.info(f"{LOOP_PACKETS} packets, egress latency {min(latencies)} to {max(latencies)} "
                 f"cycles, median {sorted(latencies)[LOOP_PACKETS // 2]}, {len(over)} above "
                 f"{EGRESS_LATENCY}")
    counts = await env.finish()
    assert counts[A]["adoptions"] > 0, "A adopted no status, so no flow of A was checked"
    assert counts[A]["police_drops"] == 0, "a packet of A's own flows was refused"
    assert not over, f"{len(over)} packets above {EGRESS_LATENCY} cycles, first (index, bytes, " \
        f"cycles) {over[0]}"

"""Top-level fault and recovery tests"""

import collections
import itertools
import random

import cocotb

import afa_regs as regs
from pair_env import LINKS, RTL_IDS, PairEnv
from adapter_model import segment, split_packed
from cell_codec import (
    CELL_BYTES, CELL_CREDIT, CELL_MCAST, CELL_STATUS, CELL_UNICAST, CREDIT_UNITS, PACK_MAX_BYTES,
    UNIT_BYTES, WORD_BYTES, parse_credit, parse_status, units_of,
)
from system_config import VOQS_PER_GROUP, SystemConfig
from traffic_patterns import LINE_BYTES_PER_CYCLE, TrafficGenerator

A, B = RTL_IDS
PEERS = (2, 3)
REFRESH = 425
CREDIT_BYTES = CREDIT_UNITS * UNIT_BYTES
EXCLUDE_TARGET = 32
SILENCE_CYCLES = 64
BURST_ERRORS = 4

# Gap timeout shortened from 1,700 cycles so that each recovery fits a short run
FAULT_GAP = 600
FAULT_TIMERS = {regs.CSR_GAP_TIMEOUT: FAULT_GAP}

# Cells that left the failed link this long before the failure may still be lost inside the
# receiver's pipeline, so they count as carried by that link
LINK_WINDOW = 300


async def started(dut, name, **args):
    env = PairEnv(dut, name, **args)
    await env.bring_up()
    return env


async def mixed_traffic(env, stop, sources, dests, classes, gap, seed, sizes=(200, 2000)):
    """Offer packets on every (source, destination, class) stream in turn until stop is set."""
    rng = random.Random(seed)
    streams = [(s, d, c) for s in sources for d in dests if d != s for c in classes]
    index = 0
    while not stop[0]:
        for source in sources:
            own = [stream for stream in streams if stream[0] == source]
            _, dest, tclass = own[index % len(own)]
            port = rng.randrange(env.config.ports_used)
            length = rng.randint(*sizes)
            env.offer(env.packet(source, dest, length, port=port, tclass=tclass,
                                 seed=f"{seed}-{env.ident}"))
        index += 1
        await env.cycles(gap)


# Path record of the fabric model
class PathAudit:
    """Maps packets to the cells the fabric recorded and checks losses against failed links."""

    def __init__(self, env):
        self.env = env
        self.index = {}
        self.cut = []
        self.seen = collections.defaultdict(set)
        for paths in env.fabric.paths.values():
            for path in paths:
                cell = path.cell

                # Keep cut cells apart, because only the words sent before the cut are known
                if path.cut:
                    self.cut.append(path)
                    continue
                self.seen[(cell.cell_type, cell.source, cell.dest, cell.tclass)].add(cell.seq)
                for part in self.parts(cell):
                    self.index[(cell.cell_type, cell.source, cell.dest, cell.tclass, part)] = path

    @staticmethod
    def spans(cell):
        """Offset and length of each packet in a cell."""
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
        cell_type, source, address, tclass, chunk = index_key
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

    def cells_of(self, key, packet):
        """Index key and recorded path of each cell of a packet, None where no link carried it."""
        dest, source, _, tclass, mcast, group = key
        cell_type = CELL_MCAST if mcast else CELL_UNICAST
        address = group if mcast else dest
        if len(packet.data) <= PACK_MAX_BYTES and not mcast:
            chunks = [packet.data]
        else:
            chunks = [cell.payload[:cell.length] for cell in segment(packet)]
        keys = [(cell_type, source, address, tclass, chunk) for chunk in chunks]
        return [(index_key, self.index.get(index_key) or self.cut_path(index_key))
                for index_key in keys]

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

    def check_losses(self, failed, since):
        """Every lost packet had a cell on a failed link. Returns the problems, the cells that
        no link carried, and the marks of the lost cells of each stream."""
        log = self.env.log
        problems = []
        unseen = set()
        streams = collections.defaultdict(set)
        for key, packet in self.env.scoreboard.lost():
            cells = self.cells_of(key, packet)
            missing = [index_key for index_key, path in cells if path is None]
            paths = [path for _, path in cells if path is not None]
            hit = [path for path in paths if self.on_links(path, failed, since)]
            unseen.update(missing)
            stream = (key[1], key[0], key[3], key[4])
            streams[stream].update(self.mark(path) for path in paths)
            if missing:
                streams[stream].add(None)
            if not hit and not missing:
                problems.append(f"packet {packet.ident} from {key[1]} to {key[0]} class {key[3]} "
                                f"lost, but none of its {len(paths)} cells used links {failed}")
            log.info(f"lost packet {packet.ident} from {key[1]} to {key[0]} class {key[3]}: "
                     f"{len(hit)} cells on the failed link, {len(missing)} never on a link")
            for path in paths:
                log.info(f"  sequence {path.cell.seq:#x} sent on {path.uplink} at {path.sent}, "
                         f"delivered on {path.downlinks}, lost {path.lost}")
        return problems, len(unseen), streams

    def log_stream(self, cell_type, source, dest, tclass, low, high):
        """Log the cells of one stream from sequence low to high with their links and times."""
        paths = self.env.fabric.paths
        for seq in range(low, high + 1):
            for path in paths.get((cell_type, source, dest, tclass, seq), []):
                cell = path.cell
                self.env.log.info(f"  sequence {seq:#x} sop {int(cell.sop)} eop {int(cell.eop)} "
                                  f"sent on {path.uplink} at {path.sent}, delivered on "
                                  f"{path.downlinks}, lost {path.lost}")

    @staticmethod
    def mark(path):
        """Place of a cell in its stream: the sequence number of a unicast cell, the send cycle
        of a multicast cell."""
        # Multicast packet tags carry the link and a 5-bit count, so they do not order a flow
        if path.cell.cell_type == CELL_MCAST:
            return path.sent
        return path.cell.seq

    def first_past(self, stream, after):
        """Delivery cycle of the first packet of a stream whose cells follow mark after."""
        source, dest, tclass, mcast = stream
        best = None
        for (key, data), (ident, time) in self.env.scoreboard.history.items():
            if (key[1], key[0], key[3], key[4]) != stream:
                continue
            cell_type = CELL_MCAST if mcast else CELL_UNICAST
            address = key[5] if mcast else dest
            chunk = data if len(data) <= PACK_MAX_BYTES and not mcast else data[:CELL_BYTES]
            path = self.index.get((cell_type, source, address, tclass, chunk))
            if path is None or self.mark(path) <= after:
                continue
            if best is None or time < best[0]:
                best = (time, ident, path.sent)
        return best


def skew_paths(fabric, skew):
    """Set the two middle elements of every plane the given number of cycles apart."""
    for plane in range(fabric.planes):
        for source in range(4):
            for middle in range(fabric.middles):
                for target in range(4):
                    fabric.path_delay[(plane, source, middle, target)] = 20 + skew * (middle % 2)


def arrival_skew(fabric, dest):
    """Largest number of cycles by which a cell of a unicast stream into dest reached its link
    after a later cell of the same stream, with the stream and sequence number of that cell."""
    arrivals = collections.defaultdict(dict)
    for (cell_type, source, address, tclass, seq), paths in fabric.paths.items():
        if cell_type != CELL_UNICAST or address != dest:
            continue
        times = [time for path in paths for adapter, _, time in path.downlinks if adapter == dest]
        if times:
            arrivals[(source, tclass)][seq] = min(times)
    worst = (0, None, None)
    for stream, by_seq in arrivals.items():
        latest_later = None
        for seq in sorted(by_seq, reverse=True):
            if latest_later is not None and by_seq[seq] - latest_later > worst[0]:
                worst = (by_seq[seq] - latest_later, stream, seq)
            if latest_later is None or by_seq[seq] < latest_later:
                latest_later = by_seq[seq]
    return worst


async def audit_failure(env, failed, fail_at, cut_allowance=1):
    """Check loss and resume against one link failure at cycle fail_at."""
    audit = PathAudit(env)
    since = fail_at - LINK_WINDOW
    problems, unseen, streams = audit.check_losses(failed, since)
    dropped = 0
    abandoned = 0
    for rtl in env.rtl:
        dropped += await rtl.read(regs.SPRAY_DROPPED_LINK_DOWN)
        abandoned += await rtl.read(regs.ISCHED_ABANDONED_CELLS)
    # The multicast packet in progress on a lost link has its remaining cells freed unsent and
    # counted in ABANDONED_CELLS (doc/interface.rst, Multicast cells), so they count as dropped
    env.log.info(f"{unseen} lost cells never reached a link, {dropped} counted in "
                 f"DROPPED_LINK_DOWN, {abandoned} in ABANDONED_CELLS, {cut_allowance} may be cut "
                 f"in progress")
    if unseen > dropped + abandoned + cut_allowance:
        problems.append(f"{unseen} lost cells never reached a link, but only {dropped} were "
                        f"counted as dropped for a lost link and {abandoned} as abandoned")

    # Resume of every stream that lost a packet
    bound = FAULT_GAP + REFRESH
    worst = 0
    for stream, seqs in sorted(streams.items(), key=str):
        source, dest, tclass, mcast = stream
        cell_type = CELL_MCAST if mcast else CELL_UNICAST
        if None in seqs:
            seqs.discard(None)
            if not mcast:
                seqs |= audit.holes(cell_type, source, dest, tclass)
        if not seqs:
            problems.append(f"stream {stream} lost a packet whose cells cannot be placed")
            continue
        first = audit.first_past(stream, max(seqs))
        if first is None:
            problems.append(f"stream {stream}: nothing delivered past the gap")
            continue
        # Count from the later of the failure and the first send past the gap, because a stream
        # whose source sends nothing for a while cannot resume before its next packet exists
        resume = first[0] - max(fail_at, first[2])
        worst = max(worst, resume)
        env.log.info(f"stream {source}->{dest} class {tclass} mcast {mcast}: gap up to "
                     f"{'cycle' if mcast else 'sequence'} {max(seqs)}, packet {first[1]} (sent at "
                     f"{first[2]}) delivered "
                     f"{first[0] - fail_at} cycles after the failure, {resume} after the later "
                     f"of the failure and its send, bound {bound}")
        if resume > bound:
            problems.append(f"stream {source}->{dest} class {tclass} resumed {resume} cycles "
                            f"after the failure or its next send, bound {bound}")
    env.log.info(f"{len(streams)} streams lost packets, slowest resume {worst} cycles")
    return problems, worst, len(streams)


def start_watch(env, adapter, link):
    """Record the cycle of every header the RTL adapter starts on one link."""
    starts = []

    def listener(source, number, word, now):
        if (source, number) == (adapter, link):
            starts.append((now, word >> 125 & 7, word >> 104 & 0x1FFF, word >> 101 & 7))

    env.fabric.rtl_start_listeners.append(listener)
    return starts


def exclusion(starts, down_at, until):
    """Cycles from the down indication to the last cell started on the link before until."""
    late = [time for time, *_ in starts if down_at <= time < until]
    return max(late) - down_at if late else 0


async def link_fault(dut, name, mode, adapter, link, flap=False):
    """One link of an RTL adapter fails under load, recovers, and rejoins the spray set. With
    flap set, pcs_ok returns for less than LINK_UP_CYCLES and falls again before the repair."""
    env = await started(dut, name, timers=FAULT_TIMERS, max_cycles=40000)
    env.fabric.record_paths()
    rtl = env.rtl_of(adapter)
    link_up = env.timers[regs.CSR_LINK_UP_CYCLES]
    starts = start_watch(env, adapter, link)
    share = collections.Counter()
    share_from = [None]
    env.fabric.rtl_start_listeners.append(
        lambda source, number, word, now: share.update([number])
        if source == adapter and share_from[0] is not None and now >= share_from[0] else None)
    stop = [False]
    traffic = cocotb.start_soon(mixed_traffic(env, stop, (A, B) + PEERS, (A, B) + PEERS, (1, 6),
                                              gap=24, seed=name))
    await env.cycles(1500)
    down_before = await rtl.read(regs.link_counter_address(link, 3))

    # Fail the link and note the cycle at which the link layer must report it
    fail_at = env.now
    corrupted = []
    if mode == "pcs":
        env.fabric.fail_link(adapter, link, line="pcs", now=fail_at)
        down_at = fail_at
    elif mode == "silent":
        env.fabric.fail_link(adapter, link, line="silent", now=fail_at)
        down_at = fail_at + SILENCE_CYCLES
    else:
        def corrupt(target, number, cell):
            if (target, number) == (adapter, link) and cell.is_data \
                    and len(corrupted) < BURST_ERRORS:
                corrupted.append(cell)
                return True
            return False

        ends = []

        # Tell the fabric when the adapter takes the link down, because its transmitter may
        # then cut the cell in progress while the fabric still keeps the line up
        def delivered(target, number, cell, now):
            if (target, number) != (adapter, link) or cell not in corrupted:
                return
            ends.append(now)
            if len(ends) == BURST_ERRORS:
                env.fabric.adapter_link_down(adapter, link, now, now + link_up)

        env.fabric.corrupt_hook = corrupt
        env.fabric.rtl_delivery_listeners.append(delivered)
        while len(ends) < BURST_ERRORS:
            await env.cycles(1)
        env.fabric.corrupt_hook = None
        down_at = ends[-1]
    env.log.info(f"link {link} of adapter {adapter} failed by {mode} at cycle {fail_at}, down indication due at "
                 f"cycle {down_at}")

    # Hold the failure past the recovery bound, then restore the link
    await env.cycles(down_at - env.now + FAULT_GAP + REFRESH + 400)
    up = await rtl.read(regs.LINK_UP)
    if mode == "corrupt":
        restore_at = down_at
    else:
        assert not up >> link & 1, f"LINK_UP {up:#x} still shows link {link} during the failure"
        if flap:
            env.fabric.restore_link(adapter, link, hold=link_up + 64, now=env.now)
            await env.cycles(link_up // 2)
            env.fabric.fail_link(adapter, link, line=mode, now=env.now)
            env.log.info(f"link {link} came back for {link_up // 2} cycles and failed again")
            await env.cycles(100)
        restore_at = env.now
        env.fabric.restore_link(adapter, link, hold=link_up + 64, now=restore_at)
        env.log.info(f"link {link} restored at cycle {restore_at}")
    rejoin_from = restore_at + link_up
    await env.cycles(max(0, rejoin_from - env.now) + 100)
    share_from[0] = env.now
    await env.cycles(700)
    shares = [share[number] for number in range(LINKS)]
    stop[0] = True
    await traffic
    await env.wait_idle(12000, quiet=3000)

    # Exclusion, rejoin and link counters
    excluded = exclusion(starts, down_at, rejoin_from)
    early = [time for time, *_ in starts if down_at + EXCLUDE_TARGET < time < rejoin_from]
    rejoined = [time for time, *_ in starts if time >= rejoin_from]
    up = await rtl.read(regs.LINK_UP)
    down_count = await rtl.read(regs.link_counter_address(link, 3)) - down_before
    env.log.info(f"last cell started {excluded} cycles after the down indication (target "
                 f"{EXCLUDE_TARGET}), first cell after the clean period at "
                 f"{rejoined[0] - rejoin_from if rejoined else None} cycles, DOWN_COUNT "
                 f"+{down_count}")

    problems, worst, streams = await audit_failure(env, {(adapter, link)}, fail_at)
    counts = await env.finish(allow_loss=True)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    assert excluded <= EXCLUDE_TARGET and not early, \
        f"cells started on link {link} {excluded} cycles after the down indication"
    assert down_count == 1, f"DOWN_COUNT of link {link} rose by {down_count}"
    assert up >> link & 1, f"LINK_UP {up:#x}: link {link} did not come back"
    assert rejoined and rejoined[0] - rejoin_from <= 400, "link did not rejoin the spray set"
    env.log.info(f"cells started per link in 700 cycles after the rejoin: {shares}")
    assert shares[link] >= sum(shares) / LINKS / 2, \
        f"the returned link carried {shares[link]} of {sum(shares)} cells after the rejoin"
    if mode == "corrupt":
        assert counts[adapter]["crc_errors"] >= BURST_ERRORS, "corrupt cells not counted"
    env.log.info(f"{mode}: {streams} streams recovered, slowest in {worst} cycles")


@cocotb.test()
async def link_fault_pcs(dut):
    """pcs_ok of a link falls under load: exclusion, recovery, loss and rejoin."""
    await link_fault(dut, "link_fault_pcs", "pcs", A, 5)


@cocotb.test()
async def link_fault_lost_words(dut):
    """A link stops delivering words under load: exclusion, recovery, loss and rejoin."""
    await link_fault(dut, "link_fault_lost_words", "silent", B, 2)


@cocotb.test()
async def link_fault_flap(dut):
    """pcs_ok returns for half the clean period and falls again: the link stays out until a
    full clean period after the last repair."""
    await link_fault(dut, "link_fault_flap", "pcs", B, 6, flap=True)


@cocotb.test()
async def link_fault_corrupt(dut):
    """Four corrupt cells take a link down under load, and it rejoins after the clean period."""
    await link_fault(dut, "link_fault_corrupt", "corrupt", A, 5)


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
    """A multicast flow's pinned link fails mid-packet, the flow moves and stays in order."""
    group, tclass = 5, 3
    groups = {group: {B: 2, PEERS[0]: 0, PEERS[1]: 1}}
    # Hold the moved flow for 850 cycles. At the 1,275-cycle reset value its packet every 50
    # cycles backs up past the reduced build's DEPTH_LIMIT and one packet is refused at A.
    timers = dict(FAULT_TIMERS)
    timers[regs.CSR_SKEW_HOLD] = 850
    env = await started(dut, "multicast_pinned_link", mc_groups=groups, timers=timers,
                        max_cycles=40000)
    env.fabric.record_paths()
    skew_hold = env.config.timers["skew_hold"]
    bucket_address = [regs.address(regs.WIN_SPRAY, regs.TABLE + b) for b in range(64)]
    flow_cells = []
    env.fabric.rtl_start_listeners.append(
        lambda adapter, link, word, now: flow_cells.append((now, link, word >> 83 & 1))
        if adapter == A and word >> 125 & 7 == CELL_MCAST and word >> 104 & 0x1FFF == group
        and word >> 101 & 7 == tclass else None)

    async def flow(stop):
        index = 0
        while not stop[0]:
            env.offer(env.packet(A, 0, 1200 + 37 * (index % 20), tclass=tclass, mcast=1,
                                 mc_group=group, seed=f"mc-{index}"))
            index += 1
            await env.cycles(50)

    stop = [False]
    traffic = cocotb.start_soon(flow(stop))
    background = cocotb.start_soon(mixed_traffic(env, stop, (B,) + PEERS, (A,), (0,), gap=60,
                                                 seed="mc-background"))
    while len(flow_cells) < 30:
        await env.cycles(16)
    pinned = {link for _, link, _ in flow_cells}
    assert len(pinned) == 1, f"one multicast flow used links {pinned}"
    link = pinned.pop()
    buckets = [await env.rtl[0].read(address) for address in bucket_address]
    assert buckets == [b % LINKS for b in range(64)], f"MC_BUCKET after reset {buckets}"

    # Fail the pinned link just after a cell that starts a packet
    count = len(flow_cells)
    while not (len(flow_cells) > count and flow_cells[-1][2]):
        await env.cycles(1)
    started_at = flow_cells[-1][0]
    await env.cycles(8)
    fail_at = env.now
    env.fabric.fail_link(A, link, line="pcs", now=fail_at)
    env.log.info(f"pinned link {link} failed at cycle {fail_at}, in the middle of a packet")
    await env.cycles(2000)
    stop[0] = True
    await traffic
    await background
    moved = [await env.rtl[0].read(address) for address in bucket_address]
    env.log.info(f"MC_BUCKET before {buckets}, after {moved}")
    await env.wait_idle(12000, quiet=3000)

    # Where the flow went and when
    late = [now for now, used, _ in flow_cells if used == link and now > fail_at]
    after = [(now, used) for now, used, _ in flow_cells if now > fail_at and used != link]
    new_links = {used for _, used in after}
    env.log.info(f"flow cells on the failed link after the failure at {late}, first on link "
                 f"{after[0][1] if after else None} at {after[0][0] - fail_at if after else None} "
                 f"cycles")
    problems, worst, streams = await audit_failure(env, {(A, link)}, fail_at)

    # Find the lost packets of the flow and the one started on the link just before the failure
    audit = PathAudit(env)
    lost = {}
    for key, packet in env.scoreboard.lost():
        if key[4] and key[1] == A:
            paths = [path for _, path in audit.cells_of(key, packet) if path is not None]
            lost[packet.ident] = any(path.uplink == (A, link) and path.sent == started_at
                                     for path in paths)
    env.log.info(f"flow packets lost {sorted(lost)}, the packet started at cycle {started_at} "
                 f"{'among them' if any(lost.values()) else 'not among them'}")
    await env.finish(allow_loss=True)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"

    # Check the exclusion of the failed link, then the hold of the new link
    assert not late or max(late) - fail_at <= EXCLUDE_TARGET, \
        f"flow cells started on the failed link {max(late) - fail_at} cycles after the failure"
    assert after, "the flow sent nothing on another link after the failure"

    # The bucket move is not seen at the ports. It falls between the down indication and 32
    # cycles later, so the first cell on the new link may come SKEW_HOLD after the earliest move
    # and must come within 32 cycles of the hold that follows the latest one.
    first = after[0][0] - fail_at
    assert skew_hold <= first <= skew_hold + 2 * EXCLUDE_TARGET, \
        f"first flow cell on the new link {first} cycles after the failure, expected from " \
        f"{skew_hold} to {skew_hold + 2 * EXCLUDE_TARGET}"
    assert len(lost) == 1 and all(lost.values()), \
        f"the flow lost packets {sorted(lost)}, only the one started at cycle {started_at} " \
        f"on link {link} may be lost"
    assert len(new_links) == 1, f"the flow was not pinned after the move, it used {new_links}"
    new_link = new_links.pop()
    expected = moved_buckets(buckets, link, ((1 << LINKS) - 1) & ~(1 << link))
    wrong = [(bucket, new, want) for bucket, (new, want) in enumerate(zip(moved, expected))
             if new != want]
    assert not wrong, f"MC_BUCKET after the loss of link {link} (bucket, read, expected): {wrong}"
    assert new_link in {new for old, new in zip(buckets, moved) if old == link}, \
        f"the flow moved to link {new_link}, which no moved bucket names"
    env.log.info(f"multicast flow moved from link {link} to {new_link}, {streams} streams lost "
                 f"packets, slowest resume {worst} cycles")


# Multicast of B gathered on one link of A
GATHER_GROUPS = (16, 18, 20, 22)
GATHER_GAP = 300
GATHER_CYCLES = 6000


async def gathered_multicast(dut, name, path):
    """B sends one multicast flow of class 0 to each of four groups of A, on B's links 0, 2, 4 and
    6 (buckets 16 to 22), beside unicast from the peers to A. The fabric takes the member's link
    from path. Every packet must arrive."""
    groups = {group: {A: group % 4} for group in GATHER_GROUPS}
    env = await started(dut, name, mc_groups=groups, timers=FAULT_TIMERS, max_cycles=40000,
                        fabric_args={"multicast_path": path})
    env.fabric.record_paths()
    gap = env.config.timers["gap_timeout"]

    # Offer 2,048-byte packets on each flow, about half of one link's rate
    async def flows(stop):
        index = 0
        while not stop[0]:
            for group in GATHER_GROUPS:
                env.offer(env.packet(B, 0, 2048, tclass=0, mcast=1, mc_group=group,
                                     seed=f"gather-{group}-{index}"))
            index += 1
            await env.cycles(GATHER_GAP)

    stop = [False]
    multicast = cocotb.start_soon(flows(stop))
    unicast = cocotb.start_soon(mixed_traffic(env, stop, PEERS, (A,), (0, 1), gap=60,
                                              seed=f"{name}-unicast"))
    await env.cycles(GATHER_CYCLES)
    stop[0] = True
    await multicast
    await unicast
    await env.wait_idle(12000, quiet=3000)

    # Links of A that carried the multicast, and the worst late arrival of a unicast cell
    links = collections.Counter()
    for paths in env.fabric.paths.values():
        for path in paths:
            if path.cell.cell_type == CELL_MCAST:
                links.update(link for adapter, link, _ in path.downlinks if adapter == A)
    late, stream, seq = arrival_skew(env.fabric, A)
    env.log.info(f"multicast path {path}: copies on links of A {dict(sorted(links.items()))}, "
                 f"unicast cell {seq} of {stream} arrived {late} cycles after a later cell, gap "
                 f"timeout {gap}")
    await env.finish()
    assert late < gap, f"a unicast cell of {stream} arrived {late} cycles after a later cell"


@cocotb.test()
async def multicast_gathered_link(dut):
    """Each copy keeps the link position it entered the fabric on, so the four flows reach A on
    four links and no unicast cell waits past the gap timeout."""
    await gathered_multicast(dut, "multicast_gathered_link", "link")


@cocotb.test()
async def multicast_gathered_link_hashed(dut):
    """With the member's link taken from the flow hash, the four flows all reach link 0 of A, so
    the unicast cells sprayed onto that link wait behind them past the gap timeout."""
    await gathered_multicast(dut, "multicast_gathered_link_hashed", "flow")


# Control-message loss on one backlogged VOQ
LOSS_SEED = "control-loss"
LOSS_PORT, LOSS_CLASS = 1, 2
LOSS_PACKET = 1024
LOSS_GAP = 48
LOSS_AT = 3000
LOSS_WINDOW = (2500, 6500)
baseline_runs = {}

# Bound taken for "at once": a status cell is built and framed within the ingress latency target
PRIORITY_BOUND = 48

# A lost credit is resent after the first status that arrives a refresh period after it, and
# statuses come once a period; allow two fabric crossings and the burst's last packet on top
RESEND_BOUND = 2 * REFRESH + 300


class EgressMeter:
    """Counts the bytes of one stream leaving an RTL adapter's m_axis, beat by beat."""

    def __init__(self, env, rtl, source, port, tclass):
        prefix = rtl.prefix
        self.valid = rtl.m_tvalid
        self.ready = rtl.m_tready
        self.keep = getattr(env.dut, f"{prefix}_m_axis_tkeep")
        self.user = getattr(env.dut, f"{prefix}_m_axis_tuser")
        self.want = (source, port, tclass)
        self.total = 0
        self.samples = []
        self.origin = env.now
        env.cycle_hooks.append(self.sample)

    def sample(self, now):
        if not (self.valid.value and self.ready.value):
            return
        user = self.user.value.to_unsigned()
        if self.want[0] is not None \
                and (user >> 6 & 0xFF, user >> 1 & 0x1F, user >> 14 & 7) != self.want:
            return
        self.total += self.keep.value.to_unsigned().bit_length()
        self.samples.append((now - self.origin, self.total))

    def bytes_by(self, cycle):
        total = 0
        for time, count in self.samples:
            if time > cycle:
                break
            total = count
        return total


def matches_voq(cell, voq):
    if cell.cell_type == CELL_STATUS and (cell.source, cell.dest) == (A, B):
        return parse_status(cell.payload)["first_voq"] == voq - voq % VOQS_PER_GROUP
    if cell.cell_type == CELL_CREDIT and (cell.source, cell.dest) == (B, A):
        return any(entry == voq for entry, _ in parse_credit(cell.payload)["entries"])
    return False


async def control_loss_run(dut, name, kind=None, corrupt=False):
    """Steady load on one backlogged VOQ of A toward B, losing one control cell of kind."""
    env = await started(dut, name, seed=LOSS_SEED, max_cycles=30000)
    voq = env.config.voq_base(B, LOSS_PORT) + LOSS_CLASS
    meter = EgressMeter(env, env.rtl[1], A, LOSS_PORT, LOSS_CLASS)
    origin = env.now
    lost = []

    def chosen(cell):
        return (not lost and env.now - origin >= LOSS_AT and cell.cell_type == kind
                and matches_voq(cell, voq))

    def drop(adapter, link, cell):
        if chosen(cell):
            lost.append((env.now, link))
            return True
        return False

    def corrupt_toward(adapter, link, cell):
        return adapter == (A if kind == CELL_CREDIT else B) and drop(adapter, link, cell)

    if kind is not None and corrupt:
        env.fabric.corrupt_hook = corrupt_toward
    elif kind is not None:
        env.fabric.drop_hook = drop

    # Offer a little above the rate that port's shaper grants, so the VOQ stays backlogged
    offered = 0
    for index in range((LOSS_WINDOW[1] + 500) // LOSS_GAP):
        env.offer(env.packet(A, B, LOSS_PACKET, port=LOSS_PORT, tclass=LOSS_CLASS,
                             seed=f"{LOSS_SEED}-{index}"))
        offered += LOSS_PACKET
        await env.cycles(LOSS_GAP)
    while env.now - origin < LOSS_WINDOW[1]:
        await env.cycles(16)
    start, end = LOSS_WINDOW
    delivered = meter.bytes_by(end)
    rate = (delivered - meter.bytes_by(start)) / (end - start)
    env.log.info(f"{name}: {delivered} bytes out by cycle {end}, {rate:.2f} bytes a cycle from "
                 f"{start}, {offered} offered, lost control cell {lost}")
    await env.wait_idle(20000)
    counts = await env.finish()
    return {"delivered": delivered, "rate": rate, "lost": lost, "counts": counts,
            "backlog": offered - delivered}


async def control_loss(dut, name, kind, corrupt=False):
    base = baseline_runs.get("control")
    assert base is not None, "control_baseline must run first in the same group"
    run = await control_loss_run(dut, name, kind, corrupt)
    assert len(run["lost"]) == 1, f"{len(run['lost'])} control cells lost, exactly one wanted"
    deficit = base["delivered"] - run["delivered"]
    allowed = base["rate"] * REFRESH
    dut._log.info(f"{name}: deficit {deficit} bytes against the run without loss, at most "
                  f"{allowed:.0f} allowed (one refresh period at {base['rate']:.2f} bytes a cycle)")
    if corrupt:
        victim = A if kind == CELL_CREDIT else B
        assert run["counts"][victim]["crc_errors"] >= 1, "corrupted control cell not counted"
    assert deficit <= allowed, f"a lost control cell cost {deficit} bytes, allowed {allowed:.0f}"


@cocotb.test()
async def control_baseline(dut):
    """The loss-free run that the control-loss runs are measured against."""
    run = await control_loss_run(dut, "control_baseline")
    baseline_runs["control"] = run
    config = SystemConfig()
    shaped = config.port_rate * CREDIT_BYTES / 65536
    dut._log.info(f"baseline: {run['rate']:.2f} bytes a cycle against {shaped:.2f} from the "
                  f"shaper, backlog {run['backlog']} bytes")
    assert run["backlog"] > 4 * LOSS_PACKET, "the VOQ was not backlogged"
    assert abs(run["rate"] - shaped) <= 0.05 * shaped, "the VOQ did not run at its shaped rate"


@cocotb.test()
async def priority_status_at_once(dut):
    """A VOQ that goes from idle to backlogged sends its status without waiting for the scanner."""
    env = await started(dut, "priority_status_at_once", max_cycles=20000)
    statuses = []
    env.fabric.ingress_hook = lambda adapter, link, cell, now: statuses.append(
        (now, parse_status(cell.payload)["first_voq"])) \
        if cell.cell_type == CELL_STATUS and adapter == A else None
    delays = []
    for index, (port, tclass) in enumerate(((1, 2), (2, 5), (1, 2))):
        await env.cycles(3 * REFRESH)
        voq = env.config.voq_base(B, port) + tclass
        statuses.clear()
        offered = env.now
        env.offer(env.packet(A, B, 600, port=port, tclass=tclass, seed=f"priority-{index}"))
        await env.cycles(REFRESH)
        first = [now - offered for now, first_voq in statuses
                 if first_voq == voq - voq % VOQS_PER_GROUP]
        delays.append(first[0] if first else None)
        env.log.info(f"VOQ {voq} idle to backlogged at cycle {offered}, its first status "
                     f"{delays[-1]} cycles later")
    assert await env.wait_idle(8000), "packets not delivered"
    priority = await env.rtl[0].read(regs.REQ_PRIORITY_SENT)
    await env.finish()
    env.log.info(f"PRIORITY_SENT {priority}, status delays {delays}")
    assert all(d is not None and d <= PRIORITY_BOUND for d in delays), \
        f"status {delays} cycles after the VOQ became backlogged, bound {PRIORITY_BOUND}"
    assert priority >= len(delays), f"PRIORITY_SENT {priority}"


@cocotb.test()
async def credit_resent_after_loss(dut):
    """The credit that covers the end of a burst is lost, and the egress sends it again."""
    env = await started(dut, "credit_resent_after_loss", max_cycles=20000)
    port, tclass, count = 3, 4, 8
    voq = env.config.voq_base(B, port) + tclass
    packets = [env.packet(A, B, LOSS_PACKET, port=port, tclass=tclass, seed=f"resend-{index}")
               for index in range(count)]
    units = sum(units_of(len(packet.data)) for packet in packets)
    lost = []

    # Start B's reorder context of (A, class) on another port first, so that its start hold after
    # B's reset does not count against the resend
    env.offer(env.packet(A, B, LOSS_PACKET, port=0, tclass=tclass, seed="resend-start"))
    assert await env.wait_idle(4000), "the packet that starts the context was not delivered"

    def drop(adapter, link, cell):
        if lost or cell.cell_type != CELL_CREDIT or (cell.source, cell.dest) != (B, A):
            return False
        granted = dict(parse_credit(cell.payload)["entries"]).get(voq)
        if granted is not None and granted >= units:
            lost.append(env.now)
            return True
        return False

    env.fabric.drop_hook = drop
    for packet in packets:
        env.offer(packet)
    while not lost and env.now < 20000:
        await env.cycles(16)
    assert lost, "no credit covering the burst was seen"
    env.log.info(f"credit covering {units} units lost at cycle {lost[0]}")
    assert await env.wait_idle(6 * REFRESH), "the burst was not delivered after the lost credit"
    done = max(time for (key, _), (_, time) in env.scoreboard.history.items() if key[0] == B)
    counts = await env.finish()
    env.log.info(f"burst delivered {done - lost[0]} cycles after the loss, RESENDS at B "
                 f"{counts[B]['resends']}")
    assert counts[B]["resends"] >= 1, "the lost credit was recovered without a resend"
    assert done - lost[0] <= RESEND_BOUND, \
        f"burst delivered {done - lost[0]} cycles after the loss, bound {RESEND_BOUND}"


@cocotb.test()
async def status_lost(dut):
    """One status cell of the VOQ's group is lost in the fabric."""
    await control_loss(dut, "status_lost", CELL_STATUS)


@cocotb.test()
async def credit_lost(dut):
    """One credit cell for the VOQ is lost in the fabric."""
    await control_loss(dut, "credit_lost", CELL_CREDIT)


@cocotb.test()
async def credit_corrupted(dut):
    """One credit cell for the VOQ arrives corrupted and the link drops it."""
    await control_loss(dut, "credit_corrupted", CELL_CREDIT, corrupt=True)


@cocotb.test()
async def status_corrupted(dut):
    """One status cell of the VOQ's group arrives corrupted and the link drops it."""
    await control_loss(dut, "status_corrupted", CELL_STATUS, corrupt=True)


# Design review rows
def watch_resends(env):
    """Log every credit an RTL adapter sends again with a G it already sent."""
    sent = {}
    statuses = collections.defaultdict(list)

    def delivered(adapter, link, cell, now):
        if cell.cell_type == CELL_STATUS and adapter in RTL_IDS:
            message = parse_status(cell.payload)
            for index, (_, credit) in enumerate(message["entries"]):
                statuses[(cell.source, adapter, message["first_voq"] + index)].append((now, credit))

    def ingress(adapter, link, cell, now):
        if cell.cell_type != CELL_CREDIT or adapter not in RTL_IDS:
            return
        for voq, granted in parse_credit(cell.payload)["entries"]:
            key = (cell.dest, adapter, voq)
            if key in sent and sent[key][1] == granted:
                env.log.info(f"credit G {granted} for VOQ {voq} of {cell.dest} sent again at "
                             f"{now}, first at {sent[key][0]}, last statuses (arrival, C) "
                             f"{statuses[key][-2:]}")
            sent[key] = (now, granted)

    env.fabric.rtl_delivery_listeners.append(delivered)
    env.fabric.ingress_hook = ingress


async def no_resend_run(dut, name, delay):
    env = await started(dut, name, max_cycles=40000,
                        fabric_args={"min_delay": delay, "max_delay": delay, "jitter": 0})
    watch_resends(env)
    traffic = TrafficGenerator("resend-heron", range(4), range(4), env.config.ports_used,
                               load=0.3)
    start = env.now
    while env.now - start < 8000:
        for packet in traffic.until(env.now - start):
            env.offer(packet)
        await env.cycles(32)
    assert await env.wait_idle(20000), "traffic did not drain"
    counts = await env.finish()
    model = {adapter: peer.counters["resends"] for adapter, peer in env.peers.items()}
    resends = {adapter: counts[adapter]["resends"] for adapter in RTL_IDS}
    credits = {adapter: counts[adapter]["credits_sent"] for adapter in RTL_IDS}
    env.log.info(f"{delay}-cycle fabric delay: RESENDS {resends} with {credits} credits granted, "
                 f"the reference model peers resent {model}")
    return resends, model


@cocotb.test()
async def no_resend_at_one_microsecond(dut):
    """Loss-free uniform load with 1 us of fabric delay sends no credit twice."""
    resends, _ = await no_resend_run(dut, "no_resend_at_one_microsecond", REFRESH)
    assert not any(resends.values()), f"RESENDS {resends} under loss-free load"


@cocotb.test()
async def no_resend_within_refresh(dut):
    """With the round trip under one refresh period no status can show a missing credit."""
    resends, model = await no_resend_run(dut, "no_resend_within_refresh", 150)
    assert not any(model.values()), f"the reference model resent {model}, the case is invalid"
    assert not any(resends.values()), f"RESENDS {resends} under loss-free load"


def load_words(env, adapter, links, window):
    """Words that an RTL adapter sent on some links inside a window of cycles, cells only."""
    words = collections.Counter()

    def listener(source, link, cell):
        if source == adapter and link in links and window[0] <= cell.meta["start"] < window[1]:
            words[link] += 1 + max(4, (cell.length + 15) // 16)

    env.fabric.rtl_cell_listeners.append(listener)
    return words


@cocotb.test()
async def sustained_link_load(dut):
    """Near-full load on four links with the other four down and the egress throttled, by its
    output and by the release of a gap: no receive overflow and no CRC drop. In the last part the
    fabric raises XOFF on A's busy links, which reaches A inside cell headers."""
    env = await started(dut, "sustained_link_load", max_cycles=60000)
    env.fabric.record_paths()
    down = (4, 5, 6, 7)
    up = [link for link in range(LINKS) if link not in down]
    for rtl in env.rtl:
        for link in down:
            env.fabric.fail_link(rtl.adapter_id, link, now=env.now)
    await env.cycles(100)
    for rtl in env.rtl:
        links = await rtl.read(regs.LINK_UP)
        assert links == 0x0F, f"LINK_UP {links:#x} with links 4 to 7 failed"

    # Throttle both egress outputs to one beat in four, just above the links' payload rate
    for rtl in env.rtl:
        rtl.sink.set_pause_generator(itertools.cycle([1, 1, 1, 0]))
    header_xoff = collections.Counter()
    env.fabric.rtl_start_listeners.append(
        lambda adapter, link, word, now: header_xoff.update([adapter]) if word >> 79 & 1 else None)
    start = env.now
    window = (start + 1500, start + 5000)
    words = load_words(env, A, up, window)

    # Lose one cell from A to B, whose gap holds and then releases a burst at B
    dropped = []

    def drop(adapter, link, cell):
        if not dropped and env.now - start >= 3000 and adapter == A and cell.is_data \
                and not cell.sop and not cell.eop:
            dropped.append(cell.payload[:cell.length])
            return True
        return False

    env.fabric.drop_hook = drop

    # Count the fabric's XOFF that reaches A in a header, while a cell is on the link
    fabric_xoff = collections.Counter()
    note_sent_xoff = env.fabric.note_sent_xoff

    def count_sent_xoff(port, xoff, now):
        if xoff and not port.sent_xoff and port.adapter == A and port.words:
            fabric_xoff["header"] += 1
        note_sent_xoff(port, xoff, now)

    env.fabric.note_sent_xoff = count_sent_xoff
    held = [env.fabric.ports[(A, link)] for link in up]

    # Offer each RTL adapter's four links about 90 percent of the payload they carry
    rate = 0.9 * len(up) * 16 * 256 / (256 + 16)
    rng = random.Random("sustained-larch")
    credit = {A: 0.0, B: 0.0}
    while env.now - start < 7000:
        for source, dest in ((A, B), (B, A)):
            credit[source] += rate * 16
            while credit[source] > 0:
                length = rng.randint(2000, 9216)
                credit[source] -= length
                env.offer(env.packet(source, dest, length, port=rng.randrange(4), tclass=0,
                                     seed=f"sustained-{env.ident}"))

        # Hold XOFF on each of A's links for 64 cycles in every 256, one link after another
        phase = env.now - window[1]
        for index, port in enumerate(held):
            port.forced_xoff = phase >= 0 and (phase - 64 * index) % 256 < 64
        await env.cycles(16)
    for port in held:
        port.forced_xoff = False
    load = sum(words.values()) / (window[1] - window[0]) / len(up)
    for rtl in env.rtl:
        rtl.sink.set_pause_generator(None)
        rtl.sink.pause = False
    await env.wait_idle(30000, quiet=4000)
    audit = PathAudit(env)
    reached = [packet for key, packet in env.scoreboard.lost()
               if any(path is not None for _, path in audit.cells_of(key, packet))]
    refused = len(env.scoreboard.lost()) - len(reached)
    counts = await env.finish(allow_loss=True)
    env.log.info(f"A sent cells on links {up} for {load:.3f} of the cycles from {window[0]} to "
                 f"{window[1]}, headers with XOFF from A {header_xoff[A]} and B {header_xoff[B]}, "
                 f"XOFF raised toward A inside a cell {fabric_xoff['header']} times, "
                 f"{len(reached)} lost packets left their ingress, {refused} did not")
    for adapter in RTL_IDS:
        assert counts[adapter]["crc_errors"] == 0, f"adapter {adapter} counted CRC errors"
        assert counts[adapter]["admit_drops"] == 0, f"adapter {adapter} refused packets"
    refusals = sum(counts[a]["drop_depth"] + counts[a]["drop_reserve"] for a in RTL_IDS)
    assert refused <= refusals, f"{refused} packets never left the ingress, {refusals} counted"
    assert load >= 0.85, f"link load {load:.3f}, the run did not reach near-full load"
    assert fabric_xoff["header"] > 0, "the fabric's XOFF never reached A inside a cell"
    assert len(reached) == 1 and dropped[0] in reached[0].data, \
        f"{len(reached)} packets lost after leaving their ingress, only the dropped cell's may be"


@cocotb.test()
async def over_length_near_full(dut):
    """Over-length packets at a nearly full ingress buffer take 36 buffers and cost nothing else."""
    env = await started(dut, "over_length_near_full", max_cycles=60000)
    rtl = env.rtl[0]
    held_port = 3
    reserve = await rtl.read(regs.IBUF_RESERVE)
    total = await rtl.read(regs.IBUF_FREE_BUFFERS)

    # Stop B granting credit on one port, so A's packets toward it stay queued
    await env.rtl[1].write(regs.shaper_address(held_port), 0)
    fill = []
    while total - sum(len(segment(p)) for p in fill) > reserve + 36 + 12:
        fill.append(env.packet(A, B, 1024, port=held_port, tclass=len(fill) % 2,
                               seed=f"fill-{len(fill)}"))
    for packet in fill:
        env.offer(packet)
    await env.cycles(600)
    expected = total - sum(len(segment(p)) for p in fill)
    free = await rtl.read(regs.IBUF_FREE_BUFFERS)
    env.log.info(f"{len(fill)} packets queued toward a port without credit, FREE_BUFFERS {free} "
                 f"of {total}, reserve {reserve}")
    assert free == expected, f"FREE_BUFFERS {free} after the fill, expected {expected}"

    # An over-length packet to the held port takes exactly its 36 cells
    long_packet = env.packet(A, B, 20000, port=held_port, tclass=2, seed="over-length-held")
    env.offer(long_packet, expect_drop=True)
    await env.cycles(300)
    free = await rtl.read(regs.IBUF_FREE_BUFFERS)
    expected -= len(segment(long_packet))
    env.log.info(f"after a 20,000-byte packet FREE_BUFFERS {free}, expected {expected}")
    assert free == expected, \
        f"FREE_BUFFERS {free} after the over-length packet, expected {expected}"

    # Traffic on credited ports goes on beside a second over-length packet
    for index in range(6):
        env.offer(env.packet(A, B, 1500, port=index % 3, tclass=index % 8, seed=f"beside-{index}"))
        await env.cycles(150)
    env.offer(env.packet(A, B, 15000, port=0, tclass=4, seed="over-length-sent"), expect_drop=True)
    await env.cycles(1500)
    for index in range(6):
        env.offer(env.packet(A, B, 700 + 300 * index, port=index % 3, tclass=index % 8,
                             seed=f"after-{index}"))
        await env.cycles(150)
    await env.cycles(1500)

    # Release the held port and drain everything
    await env.rtl[1].write(regs.shaper_address(held_port), env.config.port_rate)
    assert await env.wait_idle(30000), "queued packets did not drain"
    await env.cycles(500)
    counts = await env.finish(expect_drops=2)
    assert counts[A]["truncated"] == 2, f"TRUNCATED {counts[A]['truncated']}"
    assert counts[A]["drop_reserve"] == 0, f"DROP_RESERVE {counts[A]['drop_reserve']}"
    assert counts[A]["ibuf_free"] == total, f"FREE_BUFFERS {counts[A]['ibuf_free']} after draining"
    assert counts[B]["poison_drops"] == 2, f"POISON_DROPS at B {counts[B]['poison_drops']}"


class PacedOffer:
    """Offers one destination the reduced build's line rate, shared evenly by the sources."""

    STEP = 16

    def __init__(self, env, sources, dest, rng_name, lengths, classes, seed):
        self.env = env
        self.sources = sources
        self.dest = dest
        self.rng = random.Random(rng_name)
        self.lengths = lengths
        self.classes = classes
        self.seed = seed
        self.rate = LINE_BYTES_PER_CYCLE / len(sources)
        self.budget = {source: 0.0 for source in sources}
        self.turn = collections.Counter()

    def step(self):
        # Offer one step's bytes per source, ports and classes in turn
        for source in self.sources:
            self.budget[source] += self.rate * self.STEP
            while self.budget[source] > 0:
                length = self.rng.randint(*self.lengths)
                self.budget[source] -= length
                turn = self.turn[source]
                self.env.offer(self.env.packet(source, self.dest, length, port=turn % 4,
                                               tclass=turn % self.classes,
                                               seed=f"{self.seed}-{self.env.ident}"))
                self.turn[source] += 1


@cocotb.test()
async def skew_and_gap_hold(dut):
    """Two microseconds of path skew and a gap hold at the reduced line rate drop nothing else."""
    skew = 2 * REFRESH
    sources = (A,) + PEERS
    env = await started(dut, "skew_and_gap_hold", max_cycles=80000, fabric_args={"jitter": 4})
    env.fabric.record_paths()

    # Set alternate middle elements 2 us apart, so consecutive cells of a stream are skewed
    skew_paths(env.fabric, skew)

    # Lose one cell of every stream into B at once, so all three contexts hold together
    dropped = {}
    armed = [False]

    def drop(adapter, link, cell):
        if armed[0] and adapter not in dropped and cell.is_data and cell.dest == B \
                and not cell.sop and not cell.eop:
            dropped[adapter] = (env.now, cell.seq, cell.payload[:cell.length])
            return True
        return False

    env.fabric.drop_hook = drop
    meter = EgressMeter(env, env.rtl[1], None, None, None)
    stash = []
    free = []
    gaps = []

    async def watch_stash():
        while True:
            stash.append(await env.rtl[1].read(regs.REORDER_STASH_USED))
            free.append(await env.rtl[1].read(regs.EBUF_FREE_BUFFERS))
            count = await env.rtl[1].read(regs.REORDER_GAP_TIMEOUTS)
            if not gaps or count != gaps[-1][1]:
                gaps.append((env.now, count))
            await env.cycles(32)

    # Offer B the reduced build's line rate, a third from each source, ports in turn
    pacer = PacedOffer(env, sources, B, "skew-willow", (2000, 9216), classes=1, seed="skew")
    start = env.now
    while env.now - start < 10000:
        pacer.step()
        if env.now - start >= 4500 and not armed[0]:
            armed[0] = True
            watcher = cocotb.start_soon(watch_stash())
        await env.cycles(PacedOffer.STEP)
    offered_until = env.now
    watcher.cancel()
    await env.wait_idle(40000, quiet=4000)
    hold = await env.rtl[1].read(regs.REORDER_HOLD_CYCLES)
    carried = (meter.bytes_by(4500) - meter.bytes_by(2500)) / 2000

    # Packets that never reached a link were refused at their ingress while the links were held
    audit = PathAudit(env)
    refused = collections.Counter()
    reached = []
    env.log.info(f"GAP_TIMEOUTS at B by cycle {gaps}")
    for key, packet in env.scoreboard.lost():
        seqs = [path.cell.seq for _, path in audit.cells_of(key, packet) if path is not None]
        if not seqs:
            refused[packet.source] += 1
            continue
        reached.append(packet)
        env.log.info(f"lost packet {packet.ident} from {packet.source}, sequences {min(seqs)} to "
                     f"{max(seqs)}")
        audit.log_stream(CELL_UNICAST, packet.source, B, packet.tclass, min(seqs) - 12,
                         max(seqs) + 12)
    env.log.info(f"cells dropped {[(s, d[:2]) for s, d in dropped.items()]}, lost packets that "
                 f"reached B {[p.ident for p in reached]}, refused at the source {dict(refused)}, "
                 f"HOLD_CYCLES at B {hold}, most STASH_USED seen {max(stash)}, fewest free egress "
                 f"buffers {min(free)}, "
                 f"{LINE_BYTES_PER_CYCLE:.1f} bytes a cycle offered until {offered_until}, "
                 f"{carried:.1f} carried before the gap")
    counts = await env.finish(allow_loss=True)
    refusals = {A: counts[A]["drop_depth"] + counts[A]["drop_reserve"]}
    for peer in PEERS:
        model = env.peers[peer].counters
        refusals[peer] = model["drop_depth"] + model["drop_reserve"]
    assert len(dropped) == len(sources), f"cells dropped from {sorted(dropped)} only"
    assert carried >= 0.9 * LINE_BYTES_PER_CYCLE, \
        f"{carried:.1f} bytes a cycle carried, the run did not reach the line rate"
    assert counts[B]["gap_timeouts"] >= 1, "the gaps were not timed out at B"
    for source in sources:
        assert refused[source] <= refusals[source], \
            f"{refused[source]} packets never left {source}, it counted {refusals[source]}"
    victims = {source: data for source, (_, _, data) in dropped.items()}
    wrong = [p.ident for p in reached if victims.get(p.source, b"\0") not in p.data]
    assert not wrong and len(reached) <= len(sources), \
        f"packets {wrong} reached B and were lost without a dropped cell"


@cocotb.test()
async def skew_at_context_start(dut):
    """Every context of B starts while its first cells cross middle elements 2 us apart and B's
    links run near the line rate, so a first cell can reach B more than 2 us after a later cell
    of its stream. The start hold keeps every packet."""
    skew = 2 * REFRESH
    sources = (A,) + PEERS
    classes = 8
    env = await started(dut, "skew_at_context_start", max_cycles=40000, fabric_args={"jitter": 4})
    env.fabric.record_paths()
    skew_paths(env.fabric, skew)
    hold = await env.rtl[1].read(regs.CSR_SKEW_HOLD)
    env.log.info(f"path skew {skew} cycles, SKEW_HOLD at B {hold}")

    # Offer B the reduced build's line rate over every (source, class) stream
    pacer = PacedOffer(env, sources, B, "skew-start-alder", (1000, 9216), classes=classes,
                       seed="skew-start")
    start = env.now
    while env.now - start < 3000:
        pacer.step()
        await env.cycles(PacedOffer.STEP)
    drained = await env.wait_idle(20000, quiet=4000)

    # Compare the start hold with the largest arrival skew inside a stream
    late, stream, seq = arrival_skew(env.fabric, B)
    resyncs = await env.rtl[1].read(regs.REORDER_RESYNCS)
    lost = env.scoreboard.lost()
    env.log.info(f"largest arrival skew {late} cycles, sequence {seq} of (source, class) {stream}; "
                 f"RESYNCS at B {resyncs}, {len(lost)} packets lost")
    audit = PathAudit(env)
    for key, packet in lost:
        seqs = [path.cell.seq for _, path in audit.cells_of(key, packet) if path is not None]
        env.log.info(f"lost packet {packet.ident} from {packet.source} class {packet.tclass}, "
                     f"sequences {min(seqs, default=None)} to {max(seqs, default=None)}")
        if seqs:
            audit.log_stream(CELL_UNICAST, packet.source, B, packet.tclass, min(seqs) - 4,
                             max(seqs) + 4)
    await env.finish()
    assert drained, "packets were still owed at the end of the drain"
    assert late > skew, f"the largest arrival skew was {late} cycles, the case did not occur"
    assert resyncs == len(sources) * classes, \
        f"RESYNCS {resyncs}, every one of {len(sources) * classes} contexts starts once"


@cocotb.test()
async def plane_capacity(dut):
    """Two of B's four links in plane 0 fail. Every source then finds B named on as many of its
    plane-0 links as B has left there, A spreads its cells for B over exactly those links, and
    B's six working links share the load evenly with nothing lost and no gap timeout."""
    failed = (0, 2)
    planes = 2
    env = await started(dut, "plane_capacity", plane_count=planes, max_cycles=40000)
    for link in failed:
        env.fabric.fail_link(B, link, now=env.now)
    await env.cycles(2 * REFRESH + 200)

    # Rows that A and B hold after the next reachability cells
    def working(adapter):
        return [link for link in range(LINKS) if not (adapter == B and link in failed)]

    rows = {}
    row_problems = []
    for rtl in env.rtl:
        rows[rtl.adapter_id] = [await rtl.read(regs.reach_row_address(link, 0)) & 0xFFFF
                                for link in range(LINKS)]
    for source, dest in ((A, B), (B, A)):
        named = [link for link in working(source) if rows[source][link] >> dest & 1]
        for plane in range(planes):
            own = sum(1 for link in working(source) if link % planes == plane)
            theirs = sum(1 for link in working(dest) if link % planes == plane)
            count = sum(1 for link in named if link % planes == plane)
            env.log.info(f"adapter {source}: {dest} named on {count} of its {own} links in plane "
                         f"{plane}, where {dest} has {theirs}")
            if count != min(own, theirs):
                row_problems.append(f"adapter {source} rows {rows[source]}: {dest} named on "
                                    f"{count} plane-{plane} links")
    named_b = {link for link in range(LINKS) if rows[A][link] >> B & 1}

    # Count A's cells for B per link, and the words B receives per link, inside a window
    start = env.now
    window = (start + 1500, start + 6000)
    cells_for_b = collections.Counter()
    words_at_b = collections.Counter()
    env.fabric.rtl_cell_listeners.append(
        lambda adapter, link, cell: cells_for_b.update([link])
        if adapter == A and cell.cell_type == CELL_UNICAST and cell.dest == B
        and window[0] <= cell.meta["start"] < window[1] else None)
    env.fabric.rtl_delivery_listeners.append(
        lambda adapter, link, cell, now: words_at_b.update(
            {link: 1 + max(4, (cell.length + 15) // 16)})
        if adapter == B and window[0] <= now < window[1] else None)

    # Offer B 0.85 of the reduced line rate, a third from each source, which B's two links left
    # in plane 0 could not carry if every source still sent half of its cells through that plane
    sources = (A,) + PEERS
    rate = 0.85 * LINE_BYTES_PER_CYCLE / len(sources)
    rng = random.Random("plane-capacity-rowan")
    budget = {source: 0.0 for source in sources}
    turn = collections.Counter()
    while env.now - start < 6000:
        for source in sources:
            budget[source] += rate * 16
            while budget[source] > 0:
                length = rng.randint(200, 9216)
                budget[source] -= length
                env.offer(env.packet(source, B, length, port=turn[source] % 4,
                                     tclass=turn[source] % 2, seed=f"plane-{env.ident}"))
                turn[source] += 1
        await env.cycles(16)
    drained = await env.wait_idle(20000)

    # Shares inside the window
    total = sum(cells_for_b.values())
    per_plane = [sum(n for link, n in cells_for_b.items() if link % planes == plane)
                 for plane in range(planes)]
    expected = [sum(1 for link in named_b if link % planes == plane) / len(named_b)
                for plane in range(planes)]
    receive = [words_at_b[link] for link in working(B)]
    mean = sum(receive) / len(receive)
    env.log.info(f"A's cells for B per link {[cells_for_b[l] for l in range(LINKS)]}, links naming "
                 f"B {sorted(named_b)}, per plane {per_plane} against shares {expected}")
    env.log.info(f"words received by B on links {working(B)}: {receive}, mean {mean:.0f}, "
                 f"{mean / (window[1] - window[0]):.3f} of each link's cycles")
    counts = await env.finish()
    assert not row_problems, row_problems[0]
    assert drained, "packets still owed after the drain"
    assert counts[B]["gap_timeouts"] == 0, f"{counts[B]['gap_timeouts']} gap timeouts at B"
    assert total > 300, f"only {total} cells from A to B in the window"
    stray = {link: n for link, n in cells_for_b.items() if link not in named_b}
    assert not stray, f"A sent cells for B on links that do not name B: {stray}"
    for plane in range(planes):
        assert abs(per_plane[plane] / total - expected[plane]) <= 0.04, \
            f"plane {plane} took {per_plane[plane]} of A's {total} cells for B"
    assert max(receive) <= 1.15 * mean and min(receive) >= 0.85 * mean, \
        f"B's working links received {receive} words"

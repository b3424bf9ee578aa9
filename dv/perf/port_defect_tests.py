"""Full-size held cell and ingress reserve tests"""

import collections
import copy
import heapq
import json
import os
import pathlib

import cocotb
from cocotb.triggers import ClockCycles

import afa_regs as regs
from perf_env import FULL, LINKS, RTL_IDS, CellFabric, PerfEnv, pattern_bytes
from perf_tests import drain

# perf_env puts the model folder on the path
from adapter_model import AdapterModel, Packet  # noqa: E402
from cell_codec import CELL_UNICAST, SEQ_MASK, Cell  # noqa: E402

CASES = json.loads((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
                    / "port_defect_cases.json").read_text())

A = RTL_IDS[0]
PEER = 2

# Held cells: every packet one 64-byte cell from the peer's sequence space toward A
GAP_TIMEOUT = 1700
# Largest POLICE_START and POLICE_CEILING
POLICE_MAX = 0xFFFF
CELL_LENGTH = 64
HELD_SPACING = 3
FILL_DELAY = 20
WINDOW_EDGE = 4096
TAIL_CELLS = 2

# Start the runs of one bench this far apart, so that each context expires alone
RUN_STAGGER = 4000

# Past SKEW_HOLD, for the first cell of each context
START_WAIT = 2500

# Past the gap timeout and its decision, after the last cell of the last run
END_WAIT = 2500

# Decision bound of a context that expires alone, N + 2R + 3 counted cycles
TIMER_TURN = 4
SLICE_ROWS = FULL["contexts"] // 2 // 16
DECISION_BOUND = TIMER_TURN + 2 * SLICE_ROWS + 3

# Last word of a cell to the first output beat, and the sink's record, seen two cycles after the
# beat
EGRESS_LATENCY = 40
RECORD_CYCLES = 2
HELD_ALLOWANCE = DECISION_BOUND + EGRESS_LATENCY + RECORD_CYCLES

# A fill cell that reaches the receiver between the expiry and the decision may be taken either
# way. The 8 cycles are the pipeline from the decision to the release, as in the reorder unit tests.
DECISION_SPREAD = DECISION_BOUND + 8

# Ingress reserve: whole 256-byte cells toward a peer that grants nothing until it is opened
BEAT_BYTES = 256
MAX_CELLS = 36
FILL_CLASS = 2
DEPTH_LIMIT = 65535
FILL_LIMIT = 40000
DRAIN_LIMIT = 60000


class ArrivalFabric(CellFabric):
    """Cell fabric that keeps every cell handed to a link of A until its last word arrives."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.handed = collections.defaultdict(collections.deque)

    def next_for(self, port, now, adapter_xoff):
        cell = super().next_for(port, now, adapter_xoff)
        if cell is not None and port.adapter == A:
            self.handed[port.link].append(cell)
        return cell

    def schedule(self, link, cell, ready):
        """Queue a crafted cell for one link of A from cycle ready on."""
        self.order += 1
        heapq.heappush(self.ports[(A, link)].queue, (ready, self.order, cell))


class HeldEnv(PerfEnv):
    """Full-size pair that stamps A's arrivals and output records by cycle."""

    def __init__(self, dut, name, **kwargs):
        super().__init__(dut, name, fabric_class=ArrivalFabric, **kwargs)
        self.delivered_at = {}
        self.rx_ends = dut.a_rx_ends
        self.last_ends = 0
        self.cycle_hooks.append(self.stamp_arrivals)

    def on_record(self, rtl, record, now):
        if rtl.adapter_id == A:
            self.delivered_at.setdefault(record >> 1 & 0xFFFFFFFF, now)
        super().on_record(rtl, record, now)

    def stamp_arrivals(self, now):
        value = self.rx_ends.value.to_unsigned()
        if value == self.last_ends:
            return
        for link in range(LINKS):
            ended = (value >> (8 * link) & 0xFF) - (self.last_ends >> (8 * link) & 0xFF)
            for _ in range(ended & 0xFF):
                cell = self.fabric.handed[link].popleft()
                cell.meta.setdefault("arrived", now)
        self.last_ends = value


class HeldRun:
    """One context of the peer toward A: its start cell, the held cells, the in-order fill that
    leaves them out, and two cells past the window edge."""

    def __init__(self, env, case, index):
        self.env = env
        self.name = case["name"]
        self.held = list(case["held"])
        self.delays = list(case.get("delays", [0, HELD_SPACING]))
        self.spacing = case["spacing"]
        self.start_seq = case["start"]
        self.tclass = case["tclass"]
        self.port = self.tclass % env.config.ports_used
        self.link_base = 5 * index
        self.cells = {}
        self.start = None
        self.end = None

    def craft(self, offset):
        """Owe one single-cell packet at sequence S + offset and build its cell."""
        env = self.env
        env.ident += 1
        packet = Packet(data=bytes(CELL_LENGTH), dest=A, port=self.port, tclass=self.tclass,
                        source=PEER, ident=env.ident, time=env.now)
        env.scoreboard.offer(packet)
        cell = Cell(cell_type=CELL_UNICAST, source=PEER, dest=A, tclass=self.tclass,
                    seq=(self.start_seq + offset) & SEQ_MASK, epoch=env.peers[PEER].epoch,
                    sop=1, eop=1, length=CELL_LENGTH, port=self.port,
                    payload=pattern_bytes(env.ident, CELL_LENGTH)).seal()
        cell.meta.update(offset=offset, ident=env.ident)
        self.cells[offset] = cell
        return cell

    def send_start(self, when):
        self.env.fabric.schedule(self.link_base % LINKS, self.craft(0), when)

    def send_run(self, start):
        """Schedule the held cells, the fill and the tail from cycle start."""
        self.start = start
        offsets = range(1, WINDOW_EDGE + 1 + TAIL_CELLS)
        cells = {offset: self.craft(offset) for offset in offsets}
        times = {offset: start + delay for offset, delay in zip(self.held, self.delays)}
        when = start + FILL_DELAY
        for offset in offsets:
            if offset in times:
                continue
            times[offset] = when
            when += self.spacing
        self.end = when
        for step, (offset, ready) in enumerate(sorted(times.items(), key=lambda item: item[1])):
            self.env.fabric.schedule((self.link_base + step) % LINKS, cells[offset], ready)

    def arrivals(self):
        missing = [offset for offset, cell in self.cells.items() if "arrived" not in cell.meta]
        assert not missing, (f"{self.name}: {len(missing)} cells never reached A, first "
                             f"S + {min(missing)}")
        return sorted(((cell.meta["arrived"], offset, cell)
                       for offset, cell in self.cells.items()), key=lambda item: item[:2])

    def delivered(self):
        """Offsets of the run's packets in the order A delivered them, with their cycles."""
        env = self.env
        out = [(env.delivered_at[cell.meta["ident"]], offset)
               for offset, cell in self.cells.items() if cell.meta["ident"] in env.delivered_at]
        return [(offset, time) for time, offset in sorted(out)]


def next_timer(model):
    """Cycle of the next reorder timer of the model's contexts, or None."""
    timers = model.config.timers
    due = []
    for context in model.contexts.values():
        if context.held and not context.known:
            due.append(context.first_arrival + timers["skew_hold"])
        elif context.held:
            due.append(min(arrival for _, arrival in context.held.values()) + timers["gap_timeout"])
        elif context.open is not None:
            due.append(context.last_release + timers["open_timeout"])
    return min(due) if due else None


def replay(config, arrivals, gap_timeout):
    """Reference model of A's receiver fed the run's cells at the cycles they reached A, with
    every timer decided at its expiry. Returns the delivered offsets with their cycles, and the
    gap timeouts and duplicates counted."""
    config = copy.deepcopy(config)
    config.timers["gap_timeout"] = gap_timeout
    model = AdapterModel(A, config)
    offset_of = {cell.meta["ident"]: offset for _, offset, cell in arrivals}

    def run_timers(until):
        due = next_timer(model)
        while due is not None and due <= until:
            model.run_timers(due)
            due = next_timer(model)

    for arrived, _, cell in arrivals:
        run_timers(arrived)
        model.receive(cell.copy(), 0, arrived)
    run_timers(arrivals[-1][0] + 4 * gap_timeout)
    delivered = [(offset_of[int.from_bytes(item.data[:4], "little")], item.time)
                 for item in model.delivered]
    return delivered, model.counters["gap_timeouts"], model.counters["duplicates"]


def expected_outcomes(config, arrivals):
    """Outcomes of the model with the decision made at the expiry or up to DECISION_SPREAD
    cycles later, by the first delay that gives each."""
    outcomes = {}
    for delay in range(DECISION_SPREAD + 1):
        delivered, gaps, duplicates = replay(config, arrivals, GAP_TIMEOUT + delay)
        key = (tuple(offset for offset, _ in delivered), gaps, duplicates)
        outcomes.setdefault(key, (delay, dict(delivered)))
    return outcomes


def oldest_held(arrived, released, when):
    """Arrival of the oldest cell that the model holds in cycle when."""
    return min(arrived[offset] for offset, time in released.items()
               if arrived[offset] <= when <= time and arrived[offset] < time)


def describe(offsets):
    return ", ".join(f"S + {offset}" for offset in offsets)


def span(counts):
    """Gap timeouts and duplicates of a set of outcomes, as ranges."""
    text = []
    for name, values in zip(("gap timeouts", "duplicates"), zip(*counts)):
        low, high = min(values), max(values)
        text.append(f"{name} {low}" if low == high else f"{name} {low} to {high}")
    return ", ".join(text)


def judge_run(env, run):
    """Compare one run with the model and time its held cells. Returns (faults, gap timeouts
    and duplicates the matching outcomes count, figures)."""
    arrivals = run.arrivals()
    outcomes = expected_outcomes(env.config, arrivals)
    first = min(outcomes.values(), key=lambda value: value[0])[1]
    seen = run.delivered()
    seen_offsets = tuple(offset for offset, _ in seen)
    seen_at = dict(seen)
    arrived = {offset: time for time, offset, _ in arrivals}
    faults = []

    # Delivered packets against every outcome the decision bound allows
    matching = {(gaps, duplicates) for (offsets, gaps, duplicates) in outcomes
                if offsets == seen_offsets}
    if not matching:
        closest = min(outcomes, key=lambda key: abs(len(key[0]) - len(seen_offsets)))[0]
        differ = next((index for index, pair in enumerate(zip(seen_offsets, closest))
                       if pair[0] != pair[1]), min(len(seen_offsets), len(closest)))
        faults.append(f"{run.name}: {len(seen_offsets)} packets delivered, the model delivers "
                      f"{min(len(key[0]) for key in outcomes)} to "
                      f"{max(len(key[0]) for key in outcomes)}; first difference at position "
                      f"{differ}: delivered {describe(seen_offsets[differ:differ + 2])}, model "
                      f"{describe(closest[differ:differ + 2])}")

    # Every held cell decided within the bound from the model's expiry, and never before it
    figures = []
    for offset in run.held:
        due = first.get(offset)
        if due is None:
            faults.append(f"{run.name}: the model does not deliver S + {offset}")
            continue
        left = seen_at.get(offset)
        if left is None:
            faults.append(f"{run.name}: S + {offset} never delivered, model at cycle "
                          f"{due - run.start} of the run")
            continue
        since = left - arrived[offset]
        model_since = due - arrived[offset]
        figure = (f"S + {offset} left {since} cycles after it arrived (model {model_since}, "
                  f"limit {model_since + HELD_ALLOWANCE})")
        oldest = oldest_held(arrived, first, due)
        if oldest < arrived[offset]:
            figure += (f", {left - oldest} after the oldest held cell (limit "
                       f"{due - oldest + HELD_ALLOWANCE})")
        figures.append(figure)
        if left > due + HELD_ALLOWANCE:
            faults.append(f"{run.name}: S + {offset} left {left - due} cycles after the model's "
                          f"decision, {HELD_ALLOWANCE} allowed ({since} cycles after it "
                          f"arrived)")
        if left < due:
            faults.append(f"{run.name}: S + {offset} left {due - left} cycles before the gap "
                          f"timeout of the model")
    counted = matching or {(gaps, duplicates) for (_, gaps, duplicates) in outcomes}
    return faults, counted, figures


async def wait_delivered(env, idents, limit, text):
    start = env.now
    while not all(ident in env.delivered_at for ident in idents):
        assert env.now - start < limit, f"{text} not delivered within {limit} cycles"
        await ClockCycles(env.dut.clk, 32)


async def held_cells(dut, case):
    """Runs of cells held across one gap or several, each from its own context of the peer."""
    name = f"held_{case}_cells"
    env = HeldEnv(dut, name, system_size=4, seed=f"{name}-fabric", max_cycles=60000)
    await env.bring_up()
    rtl = env.rtl[0]
    await rtl.write(regs.CSR_GAP_TIMEOUT, GAP_TIMEOUT)

    # Raise A's allowance past the grants, because the crafted cells travel without credit
    await rtl.write(regs.EBUF_POLICE_START, POLICE_MAX)
    await rtl.write(regs.EBUF_POLICE_CEILING, POLICE_MAX)
    env.config.timers["skew_hold"] = await rtl.read(regs.CSR_SKEW_HOLD)
    await env.mark_traffic_start()
    runs = [HeldRun(env, item, index) for index, item in enumerate(CASES["held"][case])]

    # Start every context at its S, held for SKEW_HOLD as the first cell of a context
    for index, run in enumerate(runs):
        run.send_start(env.now + 8 + 4 * index)
    await wait_delivered(env, [run.cells[0].meta["ident"] for run in runs], START_WAIT,
                         "the first cell of every context")
    env.log.info(f"cycle {env.now}: {len(runs)} contexts of peer {PEER} started")

    # Schedule the runs, each its own context, RUN_STAGGER apart
    before = {"gap_timeouts": await rtl.read(regs.REORDER_GAP_TIMEOUTS),
              "duplicates": await rtl.read(regs.REORDER_DUPLICATES)}
    first = env.now + 64
    for index, run in enumerate(runs):
        run.send_run(first + index * RUN_STAGGER)
        env.log.info(f"{run.name}: {describe(run.held)} held from cycle {run.start}, fill every "
                     f"{run.spacing} cycles to cycle {run.end}, S = {run.start_seq}, class "
                     f"{run.tclass}")
    # Report the counters over each run's window, up to the start of the next run
    end = max(run.end for run in runs) + END_WAIT
    marks = [run.start + RUN_STAGGER for run in runs[:-1]] + [end]
    last = dict(before)
    for run, mark in zip(runs, marks):
        while env.now < mark:
            await ClockCycles(dut.clk, 256)
        counts = {"gap_timeouts": await rtl.read(regs.REORDER_GAP_TIMEOUTS),
                  "duplicates": await rtl.read(regs.REORDER_DUPLICATES)}
        env.log.info(f"cycle {env.now}: window of {run.name}, GAP_TIMEOUTS "
                     f"+{counts['gap_timeouts'] - last['gap_timeouts']}, DUPLICATES "
                     f"+{counts['duplicates'] - last['duplicates']}, "
                     f"{len(env.delivered_at)} packets out of A")
        last = counts

    # Counters of A and the model's outcomes
    moved = {"gap_timeouts": await rtl.read(regs.REORDER_GAP_TIMEOUTS) - before["gap_timeouts"],
             "duplicates": await rtl.read(regs.REORDER_DUPLICATES) - before["duplicates"]}
    faults = []
    counts = []
    for run in runs:
        run_faults, counted, figures = judge_run(env, run)
        faults += run_faults
        counts.append(counted)
        env.log.info(f"{run.name}: {len(run.delivered())} packets delivered; "
                     f"{'; '.join(figures)}; the model {span(counted)}")
    totals = {(0, 0)}
    for counted in counts:
        totals = {(gaps + more_gaps, duplicates + more_duplicates)
                  for gaps, duplicates in totals for more_gaps, more_duplicates in counted}
    seen = (moved["gap_timeouts"], moved["duplicates"])
    expected = span(totals)
    env.log.info(f"GAP_TIMEOUTS +{seen[0]}, DUPLICATES +{seen[1]}, the model {expected}")
    if seen not in totals:
        faults.append(f"GAP_TIMEOUTS +{seen[0]} and DUPLICATES +{seen[1]}, the model counts "
                      f"{expected}")

    # The late cells were owed, so only the scoreboard's other checks apply
    problems, _ = await env.finish(expected=("gap_timeouts", "duplicates"), audited=True)
    faults += problems
    for text in faults[:12]:
        env.log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test()
async def held_far_cells(dut):
    """S + 4,096 and then a far S + M held while the gap fills in order without S + M."""
    await held_cells(dut, "far")


@cocotb.test()
async def held_near_cells(dut):
    """A near S + m and then S + 4,096 held while the gap fills in order up to S + m."""
    await held_cells(dut, "near")


@cocotb.test()
async def held_scattered_cells(dut):
    """Cells held at four or five places of the window while the gap fills in order."""
    await held_cells(dut, "scattered")


class CreditGate:
    """Holds back every grant of a peer until it is opened."""

    def __init__(self, peer):
        self.opened = False
        self.grant = peer.grant
        peer.grant = self.pass_grant

    def pass_grant(self, now, elapsed):
        if self.opened:
            self.grant(now, elapsed)


class AcceptWatch:
    """Cycles of the first and last accepted byte of a packet at A's ingress."""

    def __init__(self, env, base, length):
        self.log = env.log
        self.counter = env.rtl[0].bytes_accepted
        self.base = base
        self.length = length
        self.first = None
        self.last = None
        env.cycle_hooks.append(self.sample)

    def sample(self, now):
        if self.last is not None:
            return
        accepted = self.counter.value.to_unsigned() - self.base
        if accepted and self.first is None:
            self.first = now
        if accepted >= self.length:
            self.last = now

            # Report at once, because a checker may stop the simulation a few cycles later
            self.log.info(f"cycle {now}: {self.length} bytes accepted at A in "
                          f"{now - self.first + 1} cycles")


async def accepted_bytes(env, total, limit):
    rtl = env.rtl[0]
    start = env.now
    while rtl.pending or rtl.bytes_accepted.value.to_unsigned() < total:
        assert env.now - start < limit, (
            f"{rtl.bytes_accepted.value.to_unsigned()} of {total} bytes accepted at A in "
            f"{limit} cycles")
        await ClockCycles(env.dut.clk, 64)


async def reserve_level(dut, level):
    env = PerfEnv(dut, f"reserve_level_{level}", system_size=4,
                  seed=f"reserve-level-{level}-fabric", max_cycles=150000)
    gate = CreditGate(env.peers[PEER])
    await env.bring_up()
    rtl = env.rtl[0]
    ports = env.config.ports_used
    await rtl.write(regs.CSR_PACK_HOLD, 0)
    await rtl.write(regs.IBUF_DEPTH_LIMIT, DEPTH_LIMIT)
    assert await rtl.read(regs.IBUF_DEPTH_LIMIT) == DEPTH_LIMIT, "DEPTH_LIMIT not written"
    await env.mark_traffic_start()
    reserve = await rtl.read(regs.IBUF_RESERVE)
    free = await rtl.read(regs.IBUF_FREE_BUFFERS)
    drops = await rtl.read(regs.PKT_IN_DROP_RESERVE)

    # Follow the admission in the reference model from the buffers read at A
    model = AdapterModel(A, copy.deepcopy(env.config))
    model.reserve = reserve
    model.free_buffers = free
    model.depth_limit = DEPTH_LIMIT

    def offer(cells, port):
        packet = env.make_packet(A, PEER, cells * BEAT_BYTES, port=port, tclass=FILL_CLASS)
        decision = model.offer(copy.copy(packet), env.now)
        env.offer(packet)
        return packet, decision

    # Fill to the level in whole cells, so that the last fill packet takes exactly 36 cells
    cells = free - level
    assert cells >= 0, f"FREE_BUFFERS {free} is already below the level {level}"
    sizes = ([cells % MAX_CELLS] if cells % MAX_CELLS else []) + [MAX_CELLS] * (cells // MAX_CELLS)
    env.log.info(f"cycle {env.now}: RESERVE {reserve}, FREE_BUFFERS {free}, filling {cells} "
                 f"cells in {len(sizes)} packets toward peer {PEER}, which grants nothing")
    base = rtl.bytes_accepted.value.to_unsigned()
    refused = [index for index, count in enumerate(sizes) if offer(count, index % ports)[1]]
    assert not refused, f"the model refuses fill packet {refused[0]}, so the level is not reached"
    await accepted_bytes(env, base + cells * BEAT_BYTES, FILL_LIMIT)
    await ClockCycles(dut.clk, 64)
    reached = await rtl.read(regs.IBUF_FREE_BUFFERS)
    moved = await rtl.read(regs.PKT_IN_DROP_RESERVE) - drops
    assert moved == 0, f"DROP_RESERVE counted {moved} fill packets"
    assert reached == model.free_buffers == level, (
        f"FREE_BUFFERS reads {reached} after the fill, the model {model.free_buffers}, the level "
        f"{level}")

    # One maximum packet, its 36 beats back to back
    reserve = await rtl.read(regs.IBUF_RESERVE)
    model.reserve = reserve
    base = rtl.bytes_accepted.value.to_unsigned()
    AcceptWatch(env, base, MAX_CELLS * BEAT_BYTES)
    big, decision = offer(MAX_CELLS, 0)
    expect_refused = decision == "reserve"
    env.log.info(f"cycle {env.now}: FREE_BUFFERS {reached}, RESERVE {reserve}: the rule "
                 f"{'refuses' if expect_refused else 'admits'} a 9,216-byte packet")
    await accepted_bytes(env, base + MAX_CELLS * BEAT_BYTES, 2000)
    await ClockCycles(dut.clk, 64)
    after = await rtl.read(regs.IBUF_FREE_BUFFERS)
    counted = await rtl.read(regs.PKT_IN_DROP_RESERVE) - drops
    env.log.info(f"cycle {env.now}: DROP_RESERVE +{counted}, FREE_BUFFERS {after}")
    faults = []
    if expect_refused:
        if counted != 1 or after != reached:
            faults.append(f"at FREE_BUFFERS {reached} below RESERVE {reserve}, DROP_RESERVE "
                          f"+{counted} and FREE_BUFFERS {after}, one refusal and {reached} "
                          f"expected")
        owed = env.scoreboard.streams[(PEER, A, big.port, big.tclass)].owed
        assert owed and owed[-1][0] == big.ident, "the refused packet is not last in its stream"
        owed.pop()
    elif counted or after != reached - MAX_CELLS:
        faults.append(f"at FREE_BUFFERS {reached} and RESERVE {reserve} the packet is admitted, "
                      f"but DROP_RESERVE +{counted} and FREE_BUFFERS {after}, "
                      f"{reached - MAX_CELLS} expected")

    # Grant, and every packet owed must arrive whole
    gate.opened = True
    env.log.info(f"cycle {env.now}: peer {PEER} grants from now on")
    drained = await drain(env, DRAIN_LIMIT, quiet=4000)
    board = env.scoreboard
    env.log.info(f"cycle {env.now}: {board.delivered_packets} of {board.offered_packets} "
                 f"packets delivered at peer {PEER}")
    if not drained:
        faults.append(f"{board.outstanding()} packets still owed after {DRAIN_LIMIT} cycles")
    problems, _ = await env.finish(expected=("drop_reserve",) if expect_refused else ())
    faults += problems
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test()
async def reserve_at_level(dut):
    """A 9,216-byte packet offered with FREE_BUFFERS at the level in AFA_RESERVE_LEVEL."""
    await reserve_level(dut, int(os.environ["AFA_RESERVE_LEVEL"]))

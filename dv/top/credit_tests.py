"""Top-level tests of egress credit scheduling"""

import collections
import math
import random

import cocotb

import afa_regs as regs
from pair_env import LINKS, RTL_IDS
from feature_tests import INGRESS_TARGET, FeatureEnv, packet_units, paced
from adapter_model import AdapterModel, Packet
from cell_codec import (
    CELL_CREDIT, CELL_STATUS, CELL_UNICAST, COUNT_MASK, CREDIT_UNITS, count_diff, count_newer,
    parse_credit, parse_status, s_tuser,
)
from port_throughput import PortModel, Stream, line_bytes
from system_config import VOQS_PER_GROUP, SystemConfig, flow_word

A, B = RTL_IDS
PEER = 2
FAR_PEER = 3
PHASE = 65536

# First flow of every group moved off the bank boundary, so bank and class differ
FLOW_SHIFT = 3

# Budget low enough that many flows fill it and see grants cut, and within the reduced egress
# buffer
IDLE_BUDGET = 1888

# The specification gives no latency from a status to the credit cell it causes. This allows
# for the status intake and its waits, the grant pipeline, the two-cycle hold of an open credit
# cell, the queue of eight cells ahead of the control lane and the cell's own five words.
GRANT_LATENCY = 128

# Window after a FLOW write in which a grant decided before it may still leave
WRITE_GRACE = GRANT_LATENCY

# Credit cells for one VOQ that reach a source this close may be taken in either order. One
# can wait behind a data cell of its own link for a turn of the data arbiter over eight links,
# and behind another credit cell of up to eight entries, which the intake checks one a cycle.
ORDER_WINDOW = 16

# Steps of a flow's G that a late credit entry may still split
OPEN_STEPS = 8


# One credit entry as seen leaving the adapter, with the backlogged classes of its port and the
# backlogged flows of its class just before it
Grant = collections.namedtuple("Grant", "now flow port tclass granted classes flows")


class ShiftedFlowConfig(SystemConfig):
    """System tables with every first remote flow moved by FLOW_SHIFT.

    Groups whose eight flows would pass the last flow are left unmapped."""

    flow_shift = 0

    def flow_base(self, source, port):
        return super().flow_base(source, port) + self.flow_shift

    def mapped(self, source, port):
        return self.flow_base(source, port) + VOQS_PER_GROUP <= self.size["flows"]

    def groups_of(self, source):
        return {group: (dest, first) for group, (dest, first) in super().groups_of(source).items()
                if first + VOQS_PER_GROUP <= self.size["flows"]}

    def flow_table(self, adapter):
        return {flow: entry for flow, entry in super().flow_table(adapter).items()
                if self.mapped(entry.source, entry.port)}


class CreditEnv(FeatureEnv):
    """Pair environment with shifted flows, per-port shaper rates and esched class weights."""

    def __init__(self, dut, name, rates=None, weights=None, forfeit=0, **args):
        super().__init__(dut, name, forfeit=forfeit, **args)
        config = self.config
        config.__class__ = ShiftedFlowConfig
        config.flow_shift = FLOW_SHIFT
        config.idle_budget = IDLE_BUDGET
        for adapter, model in self.peers.items():
            model.groups = config.groups_of(adapter)
            model.flow_table = config.flow_table(adapter)
        self.rates = {adapter: [config.port_rate] * config.ports_used for adapter in RTL_IDS}
        self.rates.update(rates or {})
        self.weights = {adapter: [1] * 8 for adapter in RTL_IDS}
        self.weights.update(weights or {})

    async def bring_up(self):
        await super().bring_up()

        # Wait for rows that name every adapter, because grants go only to reachable sources
        for rtl in self.rtl:
            start = self.now
            while True:
                named = 0
                for link in range(LINKS):
                    named |= await rtl.read(regs.reach_row_address(link, 0))
                missing = [adapter for adapter in range(self.config.system_size)
                           if adapter != rtl.adapter_id and not named >> adapter & 1]
                if not missing:
                    break
                assert self.now - start < 4000, \
                    f"adapter {rtl.adapter_id} reaches no link to {missing}"
                await self.cycles(32)
        self.log.info(f"every adapter reachable at cycle {self.now}")

    async def configure(self, rtl):
        await super().configure(rtl)

        # Set the scheduler knobs of this test
        adapter = rtl.adapter_id
        await rtl.write(regs.ESCHED_IDLE_BUDGET, IDLE_BUDGET)
        word = sum((weight & 0xF) << 4 * tclass
                   for tclass, weight in enumerate(self.weights[adapter]))
        await rtl.write(regs.ESCHED_CLASS_WEIGHT, word)
        for port, rate in enumerate(self.rates[adapter]):
            await rtl.write(regs.shaper_address(port), rate)

    def make_packet(self, source, dest, port, tclass, length, seed):
        data = random.Random(seed).randbytes(length)
        return Packet(data=data, dest=dest, port=port, tclass=tclass, source=source)


class GrantChecker:
    """Follows one RTL adapter's egress flows from the statuses it receives and the credits it
    sends, and checks every credit against the grant rules.

    The flow state (R, G, session, adoption) is the reference model's own, fed with each status
    as it reaches the adapter. G then follows the credit cells the adapter sends."""

    def __init__(self, env, adapter, streams):
        self.env = env
        self.adapter = adapter
        self.shadow = AdapterModel(adapter, env.config)
        self.table = dict(self.shadow.flow_table)
        self.flow_of = {(entry.source, entry.source_voq): flow
                        for flow, entry in self.table.items()}
        self.since = {}
        self.disabled = {}
        self.grants = []
        self.grant_count = 0
        self.repeats = 0
        self.cells = 0
        self.cuts = 0
        self.errors = []
        self.longest = collections.defaultdict(int)
        self.longest_events = {}
        self.raises = collections.defaultdict(list)
        self.sent = collections.defaultdict(set)
        self.steps = collections.defaultdict(lambda: collections.deque(maxlen=OPEN_STEPS))
        self.requests = collections.defaultdict(set)
        self.late_count = 0
        self.flow_grants = collections.Counter()
        self.history = collections.defaultdict(lambda: collections.deque(maxlen=10))
        self.idle_peak = 0

        # Group the driven flows by port and class
        self.driven = collections.defaultdict(set)
        for source, port, tclass in streams:
            self.driven[(port, tclass)].add(self.flow_of_stream(source, port, tclass))
        self.bounds = {flow: self.bound(flow) for flows in self.driven.values() for flow in flows}
        env.fabric.rtl_delivery_listeners.append(self.on_delivery)
        env.fabric.rtl_cell_listeners.append(self.on_cell)

    def flow_of_stream(self, source, port, tclass):
        voq = self.env.config.voq_base(self.adapter, port) + tclass
        return self.flow_of[(source, voq)]

    def bound(self, flow):
        """Longest wait of a backlogged flow for a credit (doc/egress.rst, Grants).

        The port earns a credit every PHASE / rate cycles. Its flows of one class are served in
        the order they became backlogged, so at most n - 1 flows of its class are ahead of it,
        and a class takes w credits in a row per round of W, the weights of the port's driven
        classes. The flow's credit therefore comes within ceil(n / w) full rounds after the
        round in progress, one earning period for the shaper phase, and GRANT_LATENCY."""
        entry = self.table[flow]
        weights = self.env.weights[self.adapter]
        classes = [tclass for port, tclass in self.driven if port == entry.port]
        total = sum(max(1, weights[tclass]) for tclass in classes)
        weight = max(1, weights[entry.tclass])
        flows = len(self.driven[(entry.port, entry.tclass)])
        period = PHASE / self.env.rates[self.adapter][entry.port]
        return ((math.ceil(flows / weight) + 1) * total + 1) * period + GRANT_LATENCY

    def backlogged(self, flow):
        state = self.shadow.flows[flow]
        return (flow not in self.disabled and state.synced
                and count_newer(state.requested, state.granted))

    def error(self, text):
        self.errors.append(f"adapter {self.adapter} cycle {self.env.now}: {text}")

    # Statuses that reach the adapter
    def on_delivery(self, adapter, link, cell, now):
        if adapter != self.adapter or cell.cell_type != CELL_STATUS:
            return
        message = parse_status(cell.payload)
        flows = [message["first_flow"] + index for index in range(VOQS_PER_GROUP)]
        before = {flow: (self.backlogged(flow), self.shadow.flows[flow].requested)
                  for flow in flows}
        self.shadow.on_status(cell, now)
        for flow, (enqueued, _) in zip(flows, message["entries"]):
            was, requested = before[flow]
            now_backlogged = self.backlogged(flow)
            if now_backlogged and not was:
                self.since[flow] = now
            elif not now_backlogged:
                self.since.pop(flow, None)
            state = self.shadow.flows[flow]
            self.requests[flow].add(enqueued)
            if state.requested != requested:
                self.raises[flow].append((now, requested, state.requested))
                self.history[flow].append((now, "status", state.requested, state.granted))

    # Credit cells that leave the adapter
    def on_cell(self, adapter, link, cell):
        if adapter != self.adapter or cell.cell_type != CELL_CREDIT:
            return
        now = self.env.now
        self.cells += 1
        message = parse_credit(cell.payload)
        if not message["entries"]:
            self.error("credit cell without an entry")
        for voq, granted in message["entries"]:
            flow = self.flow_of.get((cell.dest, voq))
            if flow is None:
                self.error(f"credit to source {cell.dest} VOQ {voq}, which no valid flow names")
                continue
            self.on_entry(flow, granted, message["session"], now)

    def on_entry(self, flow, granted, session, now):
        state = self.shadow.flows[flow]
        entry = self.table[flow]
        if session != state.session:
            self.error(f"flow {flow} credit echoes session {session}, the flow holds "
                       f"{state.session}")
        previous = state.granted
        step = count_diff(granted, previous)
        disabled_at = self.disabled.get(flow)
        if disabled_at is not None and now > disabled_at + WRITE_GRACE and step:
            self.error(f"flow {flow} granted G {granted} {now - disabled_at} cycles after its "
                       f"FLOW entry was cleared")

        # Take an older G as a grant that another link overtook, when a step left room for it
        if step < 0:
            if self.fill_gap(flow, granted):
                self.record(flow, granted, now, late=True)
            elif granted in self.sent[flow]:
                self.repeats += 1
            else:
                self.error(f"flow {flow} sent G {granted} behind G {previous}, and no grant "
                           f"sent since left room for it")
            return

        # Count a repeat of the flow's current G as a resend
        if step == 0:
            self.repeats += 1
            return

        # Check that a grant adds 32 or is cut to R, and keep room for the entries of the step
        # that are still to come. Two cut grants a few cycles apart can leave on two links in
        # either order, so a step shorter than a credit may still be split by a late entry.
        last = previous
        self.steps[flow].append((previous, granted, step < CREDIT_UNITS))
        if step > CREDIT_UNITS:
            last = (granted - CREDIT_UNITS) & COUNT_MASK
        if not state.synced or not count_newer(state.requested, last):
            self.error(f"flow {flow} granted G {granted} while not backlogged (R "
                       f"{state.requested}, G {previous})")
        if step < CREDIT_UNITS and count_newer(granted, state.requested):
            self.error(f"flow {flow} G moved by {step} units to {granted}, past R "
                       f"{state.requested}")
        elif step < CREDIT_UNITS:
            self.cuts += 1

        # Check the wait since the flow became backlogged, or since its last credit
        since = self.since.get(flow)
        if since is not None and disabled_at is None:
            wait = now - since
            if wait > self.longest[flow]:
                self.longest[flow] = wait
                self.longest_events[flow] = list(self.history[flow])
            limit = self.bounds.get(flow)
            if limit is not None and wait > limit:
                self.error(f"flow {flow} (source {entry.source} port {entry.port} class "
                           f"{entry.tclass}) waited {wait} cycles for a credit, bound "
                           f"{limit:.0f}, last events (cycle, event, R, G) "
                           f"{list(self.history[flow])}")
        self.record(flow, granted, now)
        state.granted = granted
        if self.backlogged(flow):
            self.since[flow] = now
        else:
            self.since.pop(flow, None)

        # Check the idle credit against the budget. The model's R is never older than the
        # adapter's, so its sum is never the higher one.
        idle = self.shadow.idle_credit()
        self.idle_peak = max(self.idle_peak, idle)
        if idle > IDLE_BUDGET:
            self.error(f"idle credit {idle} units after a grant to flow {flow}, budget "
                       f"{IDLE_BUDGET}")

    def record(self, flow, granted, now, late=False):
        entry = self.table[flow]
        state = self.shadow.flows[flow]
        self.grant_count += 1
        self.late_count += late
        self.flow_grants[flow] += 1
        self.sent[flow].add(granted)
        self.history[flow].append((now, "late credit" if late else "credit", state.requested,
                                   granted))
        flows = frozenset(f for f in self.driven[(entry.port, entry.tclass)] if self.backlogged(f))
        self.grants.append(Grant(now, flow, entry.port, entry.tclass, granted,
                                 self.classes_backlogged(entry.port), flows))

    def fill_gap(self, flow, granted):
        """Place an older G inside a step that it explains, and split the step there. The older G
        must be a whole credit above the step's start or an E that a status of the flow carried,
        because a cut grant sets G to R. Each part shorter than a credit is a cut grant, less the
        cut already counted for the whole step."""
        steps = self.steps[flow]
        for index, (low, high, cut) in enumerate(steps):
            whole = count_diff(granted, low) == CREDIT_UNITS
            if (count_newer(granted, low) and count_newer(high, granted)
                    and (whole or granted in self.requests[flow])):
                del steps[index]
                self.cuts -= cut
                for part in ((low, granted), (granted, high)):
                    short = count_diff(part[1], part[0]) < CREDIT_UNITS
                    steps.append((*part, short))
                    self.cuts += short
                return True
        return False

    def classes_backlogged(self, port):
        """Driven classes of the port with a backlogged flow."""
        return frozenset(tclass for (flow_port, tclass), flows in self.driven.items()
                         if flow_port == port and any(self.backlogged(f) for f in flows))

    # FLOW table writes
    def disable(self, flow, now):
        self.disabled[flow] = now
        self.since.pop(flow, None)
        del self.shadow.flow_table[flow]

    def enable(self, flow):
        self.disabled.pop(flow)
        self.shadow.flow_table[flow] = self.table[flow]
        self.shadow.flows[flow].synced = False
        self.since.pop(flow, None)

    def check_waits(self, now):
        """Every flow still backlogged has waited no longer than its bound."""
        for flow, since in self.since.items():
            limit = self.bounds.get(flow)
            if limit is not None and flow not in self.disabled and now - since > limit:
                entry = self.table[flow]
                self.error(f"flow {flow} (source {entry.source} port {entry.port} class "
                           f"{entry.tclass}) backlogged since cycle {since} without a credit")

    def shares(self, port, start, end):
        """Credits per class of one port in [start, end], and the classes that lacked backlog."""
        counts = collections.Counter()
        gaps = []
        driven = {tclass for flow_port, tclass in self.driven if flow_port == port}
        for grant in self.grants:
            if grant.port != port or not start <= grant.now <= end:
                continue
            counts[grant.tclass] += 1
            if grant.classes != driven:
                gaps.append((grant.now, sorted(driven - grant.classes)))
        return counts, gaps

    def turns(self, port, tclass, start, end):
        """Credits per flow of one port and class in [start, end], and the flows that lacked
        backlog."""
        counts = collections.Counter({flow: 0 for flow in self.driven[(port, tclass)]})
        gaps = []
        for grant in self.grants:
            if (grant.port, grant.tclass) != (port, tclass) or not start <= grant.now <= end:
                continue
            counts[grant.flow] += 1
            if grant.flows != self.driven[(port, tclass)]:
                gaps.append((grant.now, sorted(self.driven[(port, tclass)] - grant.flows)))
        return counts, gaps


class CreditIntake:
    """Applies the credit cells that reach one RTL source to the reference model's VOQs, in the
    order in which the fabric delivered them.

    Cells that arrive on different links close together may be taken in either order, and each
    such pair for one VOQ can turn one accepted entry into an ignored one or back."""

    def __init__(self, env, adapter, session):
        self.adapter = adapter
        self.model = AdapterModel(adapter, env.config)
        self.model.session = session
        self.last_arrival = {}
        self.close = 0
        env.fabric.rtl_delivery_listeners.append(self.on_delivery)

    def on_delivery(self, adapter, link, cell, now):
        if adapter != self.adapter or cell.cell_type != CELL_CREDIT:
            return
        for voq, _ in parse_credit(cell.payload)["entries"]:
            if now - self.last_arrival.get(voq, -ORDER_WINDOW - 1) <= ORDER_WINDOW:
                self.close += 1
            self.last_arrival[voq] = now
        self.model.on_credit(cell)


async def credit_intakes(env):
    intakes = {}
    for rtl in env.rtl:
        session = await rtl.read(regs.CSR_SESSION)
        intakes[rtl.adapter_id] = CreditIntake(env, rtl.adapter_id, session)
    return intakes


class Traffic:
    """Keeps the units offered on each stream a fixed depth ahead of the destination's grants,
    with named seeds."""

    def __init__(self, env, streams, seed, checkers,
                 lengths=(200, 700, 1000, 1500, 2048)):
        self.env = env
        self.streams = dict(streams)
        self.checkers = {checker.adapter: checker for checker in checkers}
        self.rng = random.Random(seed)
        self.seed = seed
        self.lengths = lengths
        self.units = collections.Counter()
        self.offered = collections.Counter()
        self.running = True

    def ungranted(self, source, dest, port, tclass):
        checker = self.checkers[dest]
        flow = checker.flow_of_stream(source, port, tclass)
        return count_diff(self.units[(source, dest, port, tclass)],
                          checker.shadow.flows[flow].granted)

    def offer(self, source, dest, port, tclass, length):
        env = self.env
        index = self.offered[(source, dest, port, tclass)]
        packet = env.make_packet(source, dest, port, tclass, length,
                                 f"{self.seed}-{source}-{dest}-{port}-{tclass}-{index}")
        self.offered[(source, dest, port, tclass)] += 1
        self.units[(source, dest, port, tclass)] += packet_units(packet)
        env.offer(packet)

        # Stop at once when a model peer refuses a packet, which is a fault of the stimulus
        peer = env.peers.get(source)
        if peer is not None:
            refused = {name: peer.counters[name] for name in ("drop_reserve", "drop_depth")}
            assert not any(refused.values()), f"adapter {source} refused packets: {refused}"

    async def keep_backlog(self, period=32):
        while self.running:
            for (source, dest, port, tclass), depth in self.streams.items():
                while self.ungranted(source, dest, port, tclass) < depth:
                    self.offer(source, dest, port, tclass, self.rng.choice(self.lengths))
            await self.env.cycles(period)


def flow_streams(streams, dest):
    return [(source, port, tclass) for source, to, port, tclass in streams if to == dest]


async def settle(env, checkers, limit=20000):
    if not await env.wait_idle(limit):
        for checker in checkers:
            checker.check_waits(env.now)
        errors = [text for checker in checkers for text in checker.errors]
        await log_owed(env, checkers)
        raise AssertionError(f"{env.scoreboard.outstanding()} packets still owed after {limit} "
                             f"cycles, {len(errors)} problems, first: {errors[:1]}")

    # Let the last credits and the statuses that show them cross the fabric
    await env.cycles(3 * env.config.timers["refresh"])


async def log_owed(env, checkers):
    """Log the credit state of every stream that still owes packets."""
    by_adapter = {checker.adapter: checker for checker in checkers}
    for key, queue in env.scoreboard.expected.items():
        if not queue:
            continue
        dest, source, port, tclass = key[:4]
        text = f"{len(queue)} packets owed from {source} to {dest} port {port} class {tclass}"
        checker = by_adapter.get(dest)
        if checker is not None:
            flow = checker.flow_of_stream(source, port, tclass)
            state = checker.shadow.flows[flow]
            text += (f", flow {flow} R {state.requested} G {state.granted} synced "
                     f"{state.synced}, events {list(checker.history[flow])[-6:]}")
        voq = env.config.voq_base(dest, port) + tclass
        if source in RTL_IDS:
            rtl = env.rtl_of(source)
            text += (f", source CREDIT {await rtl.read(regs.credit_address(voq))} DEQUEUED "
                     f"{await rtl.read(regs.dequeued_address(voq))}")
        else:
            queue_state = env.peers[source].voqs[voq]
            text += (f", source E {queue_state.enqueued} C {queue_state.credit} Q "
                     f"{queue_state.dequeued} packets {len(queue_state.packets)}, cells waiting "
                     f"for a link {len(env.peers[source].tx_fifo[dest])}")
        env.log.error(text)
    for rtl in env.rtl:
        shown = {name: value for name, value in (await env.counters(rtl)).items() if value}
        env.log.error(f"adapter {rtl.adapter_id} counters {shown}")
    env.log.error(f"fabric {dict(env.fabric.stats)}, lost so far {len(env.scoreboard.skipped)}")


async def read_stable(env, rtl, address, expected, tries=4):
    """Read a register that a late status may still move, until it equals the model value."""
    value = None
    for _ in range(tries):
        value = await rtl.read(address)
        if value == expected():
            return value
        await env.cycles(64)
    return value


async def check_counts(env, checkers, intakes, traffic):
    """Compare the esched and isched registers of both RTL adapters with the model."""
    problems = []
    for checker in checkers:
        rtl = env.rtl_of(checker.adapter)
        shadow = checker.shadow
        values = {name: await rtl.read(address) for name, address in (
            ("credits_sent", regs.ESCHED_CREDITS_SENT), ("credit_cells", regs.ESCHED_CREDIT_CELLS),
            ("resends", regs.ESCHED_RESENDS), ("adoptions", regs.ESCHED_ADOPTIONS),
            ("idle_peak", regs.ESCHED_IDLE_PEAK), ("budget_cuts", regs.ESCHED_BUDGET_CUTS),
            ("credit_drops", regs.ESCHED_CREDIT_DROPS))}
        values["idle_total"] = await read_stable(env, rtl, regs.ESCHED_IDLE_TOTAL,
                                                 shadow.idle_credit)
        expected = {"credits_sent": checker.grant_count, "credit_cells": checker.cells,
                    "resends": checker.repeats, "adoptions": shadow.counters["adoptions"],
                    "budget_cuts": checker.cuts, "credit_drops": 0,
                    "idle_total": shadow.idle_credit()}
        env.log.info(f"adapter {checker.adapter} esched registers {values}, model {expected}, "
                     f"model idle peak {checker.idle_peak}")
        for name, value in expected.items():
            if values[name] != value:
                problems.append(f"adapter {checker.adapter} {name} reads {values[name]}, "
                                f"model {value}")
        if not checker.idle_peak <= values["idle_peak"] <= IDLE_BUDGET:
            problems.append(f"adapter {checker.adapter} IDLE_PEAK {values['idle_peak']}, model "
                            f"peak {checker.idle_peak}, budget {IDLE_BUDGET}")

    # Compare the credit intake of the sources with the model, in the order of delivery
    for source, intake in intakes.items():
        rtl = env.rtl_of(source)
        accepted = await rtl.read(regs.ISCHED_CREDITS_ACCEPTED)
        ignored = await rtl.read(regs.ISCHED_CREDITS_IGNORED)
        counters = intake.model.counters
        model = (counters["credits_accepted"], counters["credits_ignored"])
        env.log.info(f"adapter {source} accepted {accepted} and ignored {ignored} credits, "
                     f"model {model[0]} and {model[1]} with {intake.close} entries that may "
                     f"swap with the one before")
        if accepted + ignored != sum(model) or abs(accepted - model[0]) > intake.close:
            problems.append(f"adapter {source} CREDITS_ACCEPTED {accepted} and "
                            f"CREDITS_IGNORED {ignored}, model {model[0]} and {model[1]} "
                            f"within {intake.close}")
    # Compare the counts of every VOQ of the RTL sources, and the units they forfeited
    forfeited = collections.Counter()
    for (source, dest, port, tclass), units in sorted(traffic.units.items()):
        if source not in RTL_IDS:
            continue
        checker = next(c for c in checkers if c.adapter == dest)
        rtl = env.rtl_of(source)
        voq = env.config.voq_base(dest, port) + tclass
        state = checker.shadow.flows[checker.flow_of_stream(source, port, tclass)]
        credit = await rtl.read(regs.credit_address(voq))
        dequeued = await rtl.read(regs.dequeued_address(voq))
        held = intakes[source].model.voqs[voq].credit

        # A status reports E with the units the VOQ forfeited added
        surplus = count_diff(state.requested, units)
        forfeited[source] += surplus
        if surplus < 0 or surplus and not env.forfeit:
            problems.append(f"adapter {source} VOQ {voq}: last status E {state.requested}, "
                            f"{units} enqueued")
        if dequeued != units & COUNT_MASK:
            problems.append(f"adapter {source} VOQ {voq} DEQUEUED {dequeued}, E {units} from "
                            f"the model")
        if held != state.granted or credit != (held - surplus) & COUNT_MASK:
            problems.append(f"adapter {source} VOQ {voq} CREDIT {credit}, model C {held} less "
                            f"{surplus} forfeited, last G sent {state.granted}")
        if not 0 <= count_diff(credit, dequeued) < CREDIT_UNITS:
            problems.append(f"adapter {source} VOQ {voq} holds {count_diff(credit, dequeued)} "
                            f"units of credit with nothing queued")
    for source in sorted(forfeited):
        units = await env.rtl_of(source).read(regs.ISCHED_FORFEITED_UNITS)
        env.log.info(f"adapter {source} FORFEITED_UNITS {units}, statuses show "
                     f"{forfeited[source]}")
        if units != forfeited[source] & 0xFFFFFFFF:
            problems.append(f"adapter {source} FORFEITED_UNITS {units}, statuses show "
                            f"{forfeited[source]}")
    return problems


def report(env, checkers):
    for checker in checkers:
        longest = sorted(((wait, flow) for flow, wait in checker.longest.items()), reverse=True)
        env.log.info(f"adapter {checker.adapter}: {checker.grant_count} grants ({checker.cuts} "
                     f"cut, {checker.late_count} overtaken), {checker.repeats} resends, "
                     f"{checker.cells} credit cells, longest "
                     f"waits {[(f, w, round(checker.bounds.get(f, 0))) for w, f in longest[:4]]}")
        if longest:
            wait, flow = longest[0]
            env.log.info(f"events (cycle, event, R, G) of flow {flow} before its longest wait: "
                         f"{checker.longest_events.get(flow)}")


def finish_checks(env, checkers, problems):
    for checker in checkers:
        checker.check_waits(env.now)
        problems = checker.errors + problems
    for text in problems[:16]:
        env.log.error(text)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# Many flows over every bank, class and port

MANY_STREAMS = (
    [((source, B, 0, tclass), 64) for source in (A, PEER, FAR_PEER) for tclass in range(8)]
    + [((source, B, 1, tclass), 96) for source, tclass in ((A, 0), (PEER, 0), (A, 5),
                                                            (FAR_PEER, 5))]
    + [((source, B, 2, tclass), 96) for source, tclass in ((A, 3), (PEER, 3), (FAR_PEER, 3),
                                                            (FAR_PEER, 6))]
    + [((source, B, 3, tclass), 96) for source, tclass in ((A, 1), (PEER, 7), (A, 7))]
    + [((B, A, 0, tclass), 48) for tclass in range(8)]
    + [((source, A, port, tclass), 48) for source, port, tclass in (
        (PEER, 1, 1), (PEER, 1, 3), (PEER, 1, 7), (B, 2, 2), (B, 2, 5), (PEER, 3, 0),
        (PEER, 3, 4))]
)
MANY_WEIGHTS = [1, 2, 3, 4, 1, 2, 3, 4]
MANY_RATES = {B: [1568, 313, 313, 313], A: [313, 313, 313, 313]}
MANY_CYCLES = 20000
MANY_WARMUP = 2000
SHARE_MIN_GRANTS = 40


@cocotb.test()
async def credit_many_flows(dut):
    """35 flows into B over all eight banks, four ports and eight weighted classes, and 15 into
    A: every credit legal, no flow starved, class shares by weight, counters as the model."""
    env = CreditEnv(dut, "credit_many_flows", rates=MANY_RATES, weights={B: MANY_WEIGHTS},
                    max_cycles=60000)
    await env.bring_up()
    intakes = await credit_intakes(env)
    streams = [stream for stream, _ in MANY_STREAMS]
    checkers = [GrantChecker(env, dest, flow_streams(streams, dest)) for dest in (B, A)]
    banks = {flow % 8 for flows in checkers[0].driven.values() for flow in flows}
    env.log.info(f"B drives {sum(len(f) for f in checkers[0].driven.values())} flows in banks "
                 f"{sorted(banks)}, A drives {sum(len(f) for f in checkers[1].driven.values())}")
    assert banks == set(range(8)), f"B's flows miss banks {set(range(8)) - banks}"

    # Keep every stream backlogged for the measured time, then drain
    traffic = Traffic(env, MANY_STREAMS, "many-flows-heron", checkers)
    start = env.now
    cocotb.start_soon(traffic.keep_backlog())
    for _ in range(MANY_CYCLES // 2000):
        await env.cycles(2000)
        for checker in checkers:
            checker.check_waits(env.now)
        report(env, checkers)
        env.log.info(f"cycle {env.now}: {env.scoreboard.delivered} of "
                     f"{env.scoreboard.offered} packets delivered")
    traffic.running = False
    end = env.now
    await settle(env, checkers)

    # Check the class shares on each port of B while every driven class was backlogged
    problems = []
    weights = MANY_WEIGHTS
    checker = checkers[0]
    for port in range(env.config.ports_used):
        counts, gaps = checker.shares(port, start + MANY_WARMUP, end)
        total = sum(counts.values())
        classes = sorted({tclass for flow_port, tclass in checker.driven if flow_port == port})
        weight_sum = sum(weights[tclass] for tclass in classes)
        env.log.info(f"B port {port}: {total} credits over cycles {start + MANY_WARMUP} to "
                     f"{end}, per class {dict(sorted(counts.items()))}, weights "
                     f"{[weights[tclass] for tclass in classes]}")
        if gaps:
            problems.append(f"B port {port}: classes without backlog at {len(gaps)} credits, "
                            f"first at cycle {gaps[0][0]} classes {gaps[0][1]}")
            continue
        if total < SHARE_MIN_GRANTS:
            problems.append(f"B port {port}: only {total} credits in the window")
            continue

        # One round of the weighted round robin gives class c exactly w credits of W, so any
        # run of N credits holds N w / W within w. Credit cells list entries by position and can
        # overtake each other on the links, which moves at most one credit of the port across
        # each end of the window.
        for tclass in classes:
            expected = total * weights[tclass] / weight_sum
            tolerance = weights[tclass] + 2
            if abs(counts[tclass] - expected) > tolerance:
                problems.append(f"B port {port} class {tclass} took {counts[tclass]} of {total} "
                                f"credits, weight {weights[tclass]} of {weight_sum} gives "
                                f"{expected:.1f} within {tolerance}")

    # Flows of one port and class take turns, so any two differ by one credit in a window. An
    # entry that overtook another can move one more across each end.
    for (port, tclass), flows in sorted(checker.driven.items()):
        if len(flows) < 2:
            continue
        counts, gaps = checker.turns(port, tclass, start + MANY_WARMUP, end)
        shown = dict(sorted(counts.items()))
        env.log.info(f"B port {port} class {tclass}: credits per flow {shown}")
        if gaps:
            problems.append(f"B port {port} class {tclass}: flows without backlog at "
                            f"{len(gaps)} credits, first at cycle {gaps[0][0]} flows {gaps[0][1]}")
        elif max(counts.values()) - min(counts.values()) > 3:
            problems.append(f"B port {port} class {tclass}: credits per flow {shown} differ by "
                            f"more than 3")

    await env.finish()
    problems += await check_counts(env, checkers, intakes, traffic)
    report(env, checkers)
    finish_checks(env, checkers, problems)


# Flows that go idle and return in random bursts

CHURN_SOURCES = {B: (A, PEER, FAR_PEER), A: (B, PEER)}
CHURN_CLASSES = (0, 2, 3, 5, 6)
CHURN_WEIGHTS = [3, 1, 2, 1, 4, 2, 1, 1]
CHURN_CYCLES = 15000
CHURN_GAP = (1000, 3800)
CHURN_BURST = (1, 3)


async def churn(dut, name, seed, forfeit=0, drained=None):
    """Run the churn traffic, call drained once every packet is out, check the rest, and return
    the environment, its checkers and the problems found."""
    env = CreditEnv(dut, name, weights={B: CHURN_WEIGHTS, A: CHURN_WEIGHTS}, forfeit=forfeit,
                    max_cycles=60000)
    await env.bring_up()
    intakes = await credit_intakes(env)
    streams = [(source, dest, port, tclass) for dest, sources in CHURN_SOURCES.items()
               for source in sources for port in range(env.config.ports_used)
               for tclass in CHURN_CLASSES if env.config.mapped(source, port)]
    checkers = [GrantChecker(env, dest, flow_streams(streams, dest)) for dest in (B, A)]
    traffic = Traffic(env, {}, seed, checkers)
    rng = random.Random(f"{seed}-gaps")
    env.log.info(f"{len(streams)} flows, {sum(1 for s in streams if s[1] == B)} into B, "
                 f"IDLE_FORFEIT {forfeit}")

    # Offer bursts of one to three packets after idle gaps, on every flow independently
    async def bursts(stream):
        end = env.now + CHURN_CYCLES
        await env.cycles(rng.randint(1, CHURN_GAP[1]))
        while env.now < end:
            for _ in range(rng.randint(*CHURN_BURST)):
                traffic.offer(*stream, rng.choice(traffic.lengths))
            await env.cycles(rng.randint(*CHURN_GAP))

    tasks = [cocotb.start_soon(bursts(stream)) for stream in streams]
    for _ in range(CHURN_CYCLES // 3000):
        await env.cycles(3000)
        for checker in checkers:
            checker.check_waits(env.now)
        report(env, checkers)
        env.log.info(f"cycle {env.now}: {env.scoreboard.delivered} of "
                     f"{env.scoreboard.offered} packets delivered")
    for task in tasks:
        await task
    await settle(env, checkers)
    problems = await drained(env, checkers) if drained else []
    await env.finish()
    problems += await check_counts(env, checkers, intakes, traffic)
    report(env, checkers)
    return env, checkers, problems


@cocotb.test()
async def credit_flow_churn(dut):
    """Flows on every port of both adapters alternate between idle and short random bursts, so
    the port lists gain and lose flows all the time; every credit legal and no flow starved."""
    env, checkers, problems = await churn(dut, "credit_flow_churn", "churn-osprey")
    finish_checks(env, checkers, problems)


@cocotb.test()
async def credit_churn_forfeit(dut):
    """The churn traffic with IDLE_FORFEIT 2: forfeits raise R to G at the destinations, and the
    idle credit of every quiet flow is back within the reclaim bound."""
    periods = 2

    # Idle credit returns within (N + 9) refresh periods of the last enqueue or credit, plus the
    # status's way through the fabric (doc/credit.rst, Idle credit reclaim)
    async def reclaimed(env, checkers):
        problems = []
        last = max(grant.now for checker in checkers for grant in checker.grants)
        fabric = env.fabric.max_delay + env.fabric.jitter
        bound = last + fabric + (periods + 9) * env.config.timers["refresh"] + fabric
        assert env.now < bound, f"drained at cycle {env.now}, after the bound {bound}"
        await env.cycles(bound - env.now)
        for checker in checkers:
            total = await env.rtl_of(checker.adapter).read(regs.ESCHED_IDLE_TOTAL)
            model = checker.shadow.idle_credit()
            env.log.info(f"adapter {checker.adapter} IDLE_TOTAL {total} at cycle {env.now}, "
                         f"model {model}, last credit left at cycle {last}")
            if total or model:
                problems.append(f"adapter {checker.adapter} IDLE_TOTAL {total}, model {model}, "
                                f"at cycle {env.now} after the last credit at {last}")
        return problems

    env, checkers, problems = await churn(dut, "credit_churn_forfeit", "churn-plover",
                                          forfeit=periods, drained=reclaimed)
    finish_checks(env, checkers, problems)


# A flow that drains and is backlogged again at once

# Three flows of one bank (flows 25, 97 and 113), each alone on its port
REFILL_STREAMS = ((A, B, 2, 6), (PEER, B, 3, 6), (FAR_PEER, B, 1, 6))
REFILL_RATE = 1024
REFILL_ROUNDS = 40
REFILL_BURST = 4
REFILL_AIM = 12
REFILL_WINDOW = (-8, 40)
REFILL_MIN_RACES = 10


@cocotb.test()
async def credit_drain_and_refill(dut):
    """Three flows of one bank, each alone on its port, are drained by a credit while a status
    asks for more, in 40 rounds each with the status aimed around the draining grant."""
    env = CreditEnv(dut, "credit_drain_and_refill",
                    rates={B: [627, REFILL_RATE, REFILL_RATE, REFILL_RATE]}, max_cycles=60000)
    await env.bring_up()
    intakes = await credit_intakes(env)
    checker = GrantChecker(env, B, flow_streams(REFILL_STREAMS, B))
    flows = [checker.flow_of_stream(source, port, tclass)
             for source, _, port, tclass in REFILL_STREAMS]
    assert len({flow % 8 for flow in flows}) == 1, f"flows {flows} are not in one bank"
    traffic = Traffic(env, {}, "refill-wren", [checker])
    rng = random.Random("refill-wren-aim")
    period = PHASE // REFILL_RATE
    length = CREDIT_UNITS * 64

    async def wait_for(condition, what, limit=4000):
        start = env.now
        while not condition():
            await env.cycles(1)
            assert env.now - start < limit, f"{what} not seen within {limit} cycles"

    # In each round a burst of four credits' worth takes the port's two banked credits, so the
    # last two grants come one earning period apart, and a refill is aimed at the last one
    async def rounds(stream):
        source, dest, port, tclass = stream
        flow = checker.flow_of_stream(source, port, tclass)
        state = checker.shadow.flows[flow]
        latency = 60
        for index in range(REFILL_ROUNDS):
            for _ in range(REFILL_BURST):
                traffic.offer(source, dest, port, tclass, length)
            total = traffic.units[stream]
            await wait_for(lambda: state.granted == (total - CREDIT_UNITS) & COUNT_MASK,
                           f"flow {flow} third credit of round {index}")
            await env.cycles(max(1, period - latency + rng.randint(-REFILL_AIM, REFILL_AIM)))
            offered_at = env.now
            traffic.offer(source, dest, port, tclass, length)
            total = traffic.units[stream]
            await wait_for(lambda: state.requested == total, f"flow {flow} refill status")
            latency = (3 * latency + env.now - offered_at) // 4
            await wait_for(lambda: state.granted == total, f"flow {flow} drained")

            # Let the port bank two credits again
            await env.cycles(3 * period)
            if index % 10 == 9:
                env.log.info(f"cycle {env.now}: {index + 1} rounds on flow {flow}, status "
                             f"latency {latency}")

    offers = [cocotb.start_soon(rounds(stream)) for stream in REFILL_STREAMS]
    for task in offers:
        await task
    await settle(env, [checker])
    await env.finish()

    # Count the statuses that raise R from exactly the G of a credit leaving close to them,
    # which refill a flow that the credit had just drained
    races = []
    for source, _, port, tclass in REFILL_STREAMS:
        flow = checker.flow_of_stream(source, port, tclass)
        departures = collections.defaultdict(list)
        for grant in checker.grants:
            if grant.flow == flow:
                departures[grant.granted].append(grant.now)
        for raised_at, old, new in checker.raises[flow]:
            for departed in departures.get(old, ()):
                offset = departed - raised_at
                if REFILL_WINDOW[0] <= offset <= REFILL_WINDOW[1]:
                    races.append((flow, raised_at, offset))
        env.log.info(f"flow {flow}: {sum(len(d) for d in departures.values())} credits, "
                     f"{len(checker.raises[flow])} raises of R")
    offsets = collections.Counter(offset for _, _, offset in races)
    env.log.info(f"{len(races)} refills within {REFILL_WINDOW} cycles of the credit that drained "
                 f"the flow, credit minus status cycles {dict(sorted(offsets.items()))}")
    problems = await check_counts(env, [checker], intakes, traffic)
    if len(races) < REFILL_MIN_RACES:
        problems.append(f"only {len(races)} refills met a draining credit, the stimulus needs "
                        f"{REFILL_MIN_RACES}")
    report(env, [checker])
    finish_checks(env, [checker], problems)


# A backlogged flow disabled by its FLOW entry

DISABLE_TARGET = (A, B, 1, 4)
DISABLE_OTHERS = {(PEER, B, 1, 4): 128, (FAR_PEER, B, 1, 4): 128, (A, B, 1, 0): 128}
DISABLE_RATE = 1024
DISABLE_HOLD = 2500


@cocotb.test()
async def credit_flow_disabled(dut):
    """A backlogged flow whose FLOW entry is cleared gets no credit, its port's other flows run
    on, and once it is written again the flow adopts the next status and drains."""
    env = CreditEnv(dut, "credit_flow_disabled", rates={B: [627, DISABLE_RATE, 627, 627]},
                    max_cycles=40000)
    await env.bring_up()
    intakes = await credit_intakes(env)
    streams = [DISABLE_TARGET] + list(DISABLE_OTHERS)
    checker = GrantChecker(env, B, flow_streams(streams, B))
    source, dest, port, tclass = DISABLE_TARGET
    flow = checker.flow_of_stream(source, port, tclass)
    voq = env.config.voq_base(dest, port) + tclass
    rtl_b = env.rtl_of(B)
    rtl_a = env.rtl_of(A)
    word = regs.flow_address(flow)
    valid_word = flow_word(checker.table[flow])

    # Queue six credits' worth on the target and keep the others backlogged
    traffic = Traffic(env, DISABLE_OTHERS, "disable-kestrel", [checker])
    for index in range(8):
        traffic.offer(source, dest, port, tclass, 1500)
    cocotb.start_soon(traffic.keep_backlog())
    while checker.flow_grants[flow] < 2 or not checker.backlogged(flow) \
            or count_diff(checker.shadow.flows[flow].requested,
                          checker.shadow.flows[flow].granted) < 2 * CREDIT_UNITS:
        await env.cycles(16)
        assert env.now < 20000, "target flow never held two credits of backlog"
    granted_before = checker.shadow.flows[flow].granted
    await rtl_b.write(word, valid_word & ~1)
    checker.disable(flow, env.now)
    disabled_at = env.now
    env.log.info(f"flow {flow} disabled at cycle {disabled_at} with R "
                 f"{checker.shadow.flows[flow].requested} and G {granted_before}")

    # Offer two more packets, which enter A's VOQ and wait there
    await env.cycles(600)
    adoptions_disabled = await rtl_b.read(regs.ESCHED_ADOPTIONS)
    for _ in range(2):
        traffic.offer(source, dest, port, tclass, 2048)
    dequeued_early = await rtl_a.read(regs.dequeued_address(voq))
    await env.cycles(DISABLE_HOLD - 600)
    dequeued_late = await rtl_a.read(regs.dequeued_address(voq))
    queued = traffic.units[(source, dest, port, tclass)]
    env.log.info(f"while disabled: DEQUEUED {dequeued_early} then {dequeued_late}, E "
                 f"{queued} from the model")
    problems = []
    if dequeued_late != dequeued_early:
        problems.append(f"A's VOQ {voq} sent {count_diff(dequeued_late, dequeued_early)} units "
                        f"while its flow was disabled")
    if not count_diff(queued, dequeued_late) > 0:
        problems.append("the target VOQ drained while its flow was disabled")

    # Enable it again, so the next status is adopted and the backlog drains
    adoptions = await rtl_b.read(regs.ESCHED_ADOPTIONS)
    if adoptions != adoptions_disabled:
        problems.append(f"ADOPTIONS moved from {adoptions_disabled} to {adoptions} while the "
                        f"statuses of the disabled flow should be ignored")
    await rtl_b.write(word, valid_word)
    checker.enable(flow)
    enabled_at = env.now

    # Check that the port's other flows took every credit it earned, less the two it can bank
    held = [(grant.now, grant.classes) for grant in checker.grants
            if grant.port == port and disabled_at + WRITE_GRACE <= grant.now <= enabled_at]
    earned = (enabled_at - disabled_at - WRITE_GRACE) * DISABLE_RATE / PHASE
    env.log.info(f"port {port} took {len(held)} credits while the flow was disabled, it earned "
                 f"{earned:.1f}")
    driven = {tclass for _, _, flow_port, tclass in DISABLE_OTHERS if flow_port == port}
    short = [(now, sorted(driven - waiting)) for now, waiting in held if waiting != driven]
    if short:
        problems.append(f"classes of port {port} ran out of backlog while the flow was "
                        f"disabled, (cycle, classes) {short[:4]}")
    elif len(held) < earned - 2:
        problems.append(f"port {port} took {len(held)} credits while the flow was disabled, "
                        f"{earned:.1f} earned")
    env.log.info(f"flow {flow} enabled again at cycle {enabled_at}, ADOPTIONS {adoptions}")
    await env.cycles(2000)
    traffic.running = False
    await settle(env, [checker])
    await env.finish()
    after = await rtl_b.read(regs.ESCHED_ADOPTIONS)
    granted_after = [grant.now for grant in checker.grants
                     if grant.flow == flow and grant.now > enabled_at]
    env.log.info(f"flow {flow}: {len(granted_after)} credits after enable, first at "
                 f"{granted_after[:1]}, ADOPTIONS {adoptions} then {after}")
    if after - adoptions < 1:
        problems.append("no adoption after the FLOW entry was written again")
    if not granted_after:
        problems.append(f"flow {flow} got no credit after it was enabled again")
    problems += await check_counts(env, [checker], intakes, traffic)
    report(env, [checker])
    finish_checks(env, [checker], problems)


# A port shaped at its line rate

LINE_TARGET = 0.99
LINE_PORT = 1
LINE_WARMUP = 4000
LINE_PROGRESS = 5000
IDLE_POLL = 400

SMALL_CLASS = 2
SMALL_SOURCES = (A, PEER, FAR_PEER)

MIXED_SIZE = 8
LOW_SOURCES = (A, PEER, FAR_PEER, 4, 5)
LOW_CLASSES = (1, 3, 4, 7)
LOW_SHARE = 0.3

# Keep the heavy packets whole 64-byte units, so only the low-rate flows lose bytes to rounding
HEAVY = ((A, 0, 1024), (PEER, 5, 2048))

PROBES = 4
PROBE_TRIES = 16
PROBE_SETTLE = 2000

# Cycles from a grant decision to the last cell it pays for on the paths of the top-level tests,
# and the buffers a unit can take with packets of any size (the T and b of the sizing rule)
GRANT_TO_LAST_CELL = 300
BUFFERS_PER_UNIT = 1
IDLE_BUFFERS_PER_UNIT = 2 / 5


def small_packet_streams(line):
    return [Stream(source, SMALL_CLASS, 200, line / len(SMALL_SOURCES))
            for source in SMALL_SOURCES]


def mixed_streams(line):
    low = [(source, tclass) for source in LOW_SOURCES for tclass in LOW_CLASSES]
    streams = [Stream(source, tclass, 200, LOW_SHARE * line / len(low)) for source, tclass in low]
    streams += [Stream(source, tclass, length, (1 - LOW_SHARE) * line / len(HEAVY))
                for source, tclass, length in HEAVY]
    return streams


Edge = collections.namedtuple("Edge", "now offered sent delivered by_stream")


class ShapedEnv(FeatureEnv):
    """Pair environment with one port of B shaped at a rate of its own."""

    def __init__(self, dut, name, port, rate, idle_budget=None, **args):
        super().__init__(dut, name, **args)
        self.shaped = (port, rate)
        self.idle_budget = idle_budget

    async def configure(self, rtl):
        await super().configure(rtl)
        if rtl.adapter_id == B:
            await rtl.write(regs.shaper_address(self.shaped[0]), self.shaped[1])
            if self.idle_budget is not None:
                await rtl.write(regs.ESCHED_IDLE_BUDGET, self.idle_budget)


class PortMeter:
    """Counts the bytes of one port of B as they enter the fabric and as they leave B."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.rtl = env.rtl_of(B)
        self.bus = self.rtl.sink.bus
        self.sent = 0
        self.delivered = 0
        self.by_stream = collections.Counter()
        env.fabric.ingress_hook = self.on_cell
        env.cycle_hooks.append(self.on_cycle)

    def on_cell(self, adapter, link, cell, now):
        if cell.cell_type == CELL_UNICAST and cell.dest == B and cell.port == self.port:
            self.sent += cell.length

    def on_cycle(self, now):
        if not (self.rtl.m_tvalid.value and self.rtl.m_tready.value):
            return
        tuser = self.bus.tuser.value.to_unsigned()
        if tuser >> 1 & 0x1F != self.port:
            return
        count = self.bus.tkeep.value.to_unsigned().bit_count()
        self.delivered += count
        self.by_stream[(tuser >> 6 & 0xFF, tuser >> 14 & 7)] += count

    def mark(self, load):
        return Edge(self.env.now, load.bytes, self.sent, self.delivered, dict(self.by_stream))


class PacedLoad:
    """Offers every stream at its own steady rate toward one port of B, with named seeds. A
    held stream skips its packets."""

    def __init__(self, env, port, streams, seed):
        self.env = env
        self.port = port
        self.streams = list(streams)
        self.seed = seed
        self.paces = [paced(stream.packets_per_cycle) for stream in self.streams]
        self.count = collections.Counter()
        self.units = collections.Counter()
        self.bytes = 0
        self.held = set()
        self.running = True

    def offer(self, stream):
        key = (stream.source, stream.tclass)
        seed = f"{self.seed}-{stream.source}-{stream.tclass}-{self.count[key]}"
        packet = Packet(data=random.Random(seed).randbytes(stream.length), dest=B, port=self.port,
                        tclass=stream.tclass, source=stream.source)
        self.count[key] += 1
        self.units[key] += packet_units(packet)
        self.bytes += stream.length
        self.env.offer(packet)
        return packet

    async def run(self):
        while self.running:
            for stream, pace in zip(self.streams, self.paces):
                count = next(pace)
                if (stream.source, stream.tclass) not in self.held:
                    for _ in range(count):
                        self.offer(stream)
            await self.env.cycles(1)


async def shaped_port(dut, name, streams, seed, system_size=4, cycles=0, idle_budget=None):
    """Bring up the pair with B's port shaped at its line rate and start the load."""
    line = line_bytes()
    model = PortModel(line, streams(line))
    window = model.window(1 - LINE_TARGET)
    env = ShapedEnv(dut, name, LINE_PORT, model.rate, idle_budget=idle_budget,
                    system_size=system_size, max_cycles=cycles or LINE_WARMUP + 2 * window + 30000)
    await env.bring_up()

    # Give the peers the reset depth limit of the RTL ingress
    depth = await env.rtl_of(A).read(regs.IBUF_DEPTH_LIMIT)
    for peer in env.peers.values():
        peer.depth_limit = depth
    env.log.info(f"port {LINE_PORT} of B: line rate {line:.2f} bytes a cycle, SHAPER_RATE "
                 f"{model.rate}, {len(model.streams)} streams offering {model.offered:.2f}, edge "
                 f"allowance {model.edge_allowance():,.0f} bytes, window {window:,} cycles")
    meter = PortMeter(env, LINE_PORT)
    load = PacedLoad(env, LINE_PORT, model.streams, seed)
    cocotb.start_soon(load.run())
    return env, model, window, meter, load


async def idle_watch(env, samples, load):
    rtl_b = env.rtl_of(B)
    while load.running:
        samples.append(await rtl_b.read(regs.ESCHED_IDLE_TOTAL))
        await env.cycles(IDLE_POLL)


async def grant_counts(env):
    rtl_b = env.rtl_of(B)
    return {"credits": await rtl_b.read(regs.ESCHED_CREDITS_SENT),
            "cuts": await rtl_b.read(regs.ESCHED_BUDGET_CUTS)}


async def measure_window(env, model, window, meter, load):
    """Run the warm-up and the window, and return the problems found with the port's rate."""
    await env.cycles(LINE_WARMUP)
    start = meter.mark(load)
    granted = await grant_counts(env)
    while env.now < start.now + window:
        await env.cycles(min(LINE_PROGRESS, start.now + window - env.now))
        env.log.info(f"cycle {env.now}: {meter.delivered - start.delivered:,} bytes out of port "
                     f"{LINE_PORT} since cycle {start.now}, {env.scoreboard.delivered} of "
                     f"{env.scoreboard.offered} packets delivered")
    end = meter.mark(load)
    load.running = False
    granted = {name: count - granted[name] for name, count in (await grant_counts(env)).items()}
    env.log.info(f"B granted {granted['credits']} credits in the window, {granted['cuts']} cut "
                 f"at the idle budget")

    # Count the bytes in the fabric and in B alike at both edges, up to one largest packet per
    # source, because a packet that left its source may still be in transit
    cycles = end.now - start.now
    offered = end.offered - start.offered
    delivered = end.delivered - start.delivered
    transit = (end.sent - end.delivered) - (start.sent - start.delivered)
    sources = {stream.source for stream in model.streams}
    largest = max(stream.length for stream in model.streams)
    counted = delivered + min(transit, len(sources) * largest)
    expected = model.expected_bytes(cycles)
    ratio = counted / expected
    env.log.info(f"cycles {start.now:,} to {end.now:,}: offered {offered:,} bytes, delivered "
                 f"{delivered:,} ({delivered / offered:.4f}), transit grew by {transit:,}, "
                 f"{ratio:.4f} of the {expected:,.0f} bytes the model expects "
                 f"({expected / cycles:.2f} a cycle)")
    for key, share in sorted(model.shares().items()):
        moved = end.by_stream.get(key, 0) - start.by_stream.get(key, 0)
        env.log.info(f"source {key[0]} class {key[1]}: {moved / cycles:.3f} bytes a cycle, model "
                     f"{share:.3f}")
    problems = []
    if ratio < LINE_TARGET:
        problems.append(f"port {LINE_PORT} of B carried {ratio:.3f} of its shaped line rate "
                        f"({counted / cycles:.2f} of {expected / cycles:.2f} bytes a cycle) over "
                        f"{cycles:,} cycles, {LINE_TARGET} required")

    # Check that the load offered what the model asks for, within one packet per stream
    slack = sum(stream.length for stream in model.streams)
    if abs(offered - model.offered * cycles) > slack:
        problems.append(f"{offered:,} bytes offered in the window, the model asks for "
                        f"{model.offered * cycles:,.0f}")
    return problems


async def drain_and_check(env, problems):
    """Wait for every packet, then check delivery byte for byte and that nothing was dropped."""
    if problems:
        for rtl in env.rtl:
            shown = {name: value for name, value in (await env.counters(rtl)).items() if value}
            env.log.info(f"adapter {rtl.adapter_id} counters: {shown}")
        for text in problems:
            env.log.error(text)
        raise AssertionError(problems[0])
    assert await env.wait_idle(20000), \
        f"{env.scoreboard.outstanding()} packets still owed 20,000 cycles after the load ended"
    counts = await env.finish()
    for adapter, values in counts.items():
        raised = {name: values[name] for name in regs.PACKET_DROPS + regs.LOSS_EVENTS
                  if values[name]}
        if raised:
            problems.append(f"adapter {adapter} counted {raised}")
    for adapter, peer in env.peers.items():
        raised = {name: peer.counters[name] for name in (
            "drop_depth", "drop_reserve", "gap_timeouts", "open_timeouts", "dropped_cells")
            if peer.counters[name]}
        if raised:
            problems.append(f"peer {adapter} counted {raised}")
    for text in problems:
        env.log.error(text)
    assert not problems, problems[0]


@cocotb.test()
async def credit_small_packet_line_rate(dut):
    """200-byte packets from three sources fill a port shaped at its line rate, and the port
    carries 0.99 of that rate with every packet delivered whole and nothing dropped."""
    env, model, window, meter, load = await shaped_port(
        dut, "credit_small_packet_line_rate", small_packet_streams, "line-small-kite")
    problems = await measure_window(env, model, window, meter, load)
    await drain_and_check(env, problems)


@cocotb.test()
async def credit_low_flows_beside_heavy(dut):
    """Twenty low-rate flows of 200-byte packets beside two heavy flows fill a port shaped at
    its line rate: 0.99 of the rate, and idle credit never above IDLE_BUDGET."""
    env, model, window, meter, load = await shaped_port(
        dut, "credit_low_flows_beside_heavy", mixed_streams, "low-flows-wren",
        system_size=MIXED_SIZE)
    rtl_b = env.rtl_of(B)
    budget = await rtl_b.read(regs.ESCHED_IDLE_BUDGET)
    samples = []
    watch = cocotb.start_soon(idle_watch(env, samples, load))
    problems = await measure_window(env, model, window, meter, load)
    await watch
    peak = await rtl_b.read(regs.ESCHED_IDLE_PEAK)
    env.log.info(f"IDLE_TOTAL at most {max(samples)} in {len(samples)} reads, IDLE_PEAK {peak}, "
                 f"IDLE_BUDGET {budget}")
    if max(samples) > budget or peak > budget:
        problems.append(f"idle credit above the budget: IDLE_TOTAL up to {max(samples)}, "
                        f"IDLE_PEAK {peak}, IDLE_BUDGET {budget}")
    await drain_and_check(env, problems)

    # Check the peak again once the sources have drained
    peak = await rtl_b.read(regs.ESCHED_IDLE_PEAK)
    env.log.info(f"IDLE_PEAK {peak} after the drain")
    assert peak <= budget, f"IDLE_PEAK {peak} after the drain, IDLE_BUDGET {budget}"


async def probe_start(env, load, stream):
    """Hold one stream of A until its VOQ is empty, and time its next packet from the first
    accepted beat to its header on a link when the VOQ still holds credit."""
    rtl_a = env.rtl_of(A)
    key = (stream.source, stream.tclass)
    voq = env.config.voq_base(B, LINE_PORT) + stream.tclass
    load.held.add(key)
    try:
        start = env.now
        while True:
            dequeued = await rtl_a.read(regs.dequeued_address(voq))
            if dequeued == load.units[key] & COUNT_MASK:
                break
            if env.now - start > PROBE_SETTLE:
                return None, None
            await env.cycles(32)
        credit = await rtl_a.read(regs.credit_address(voq))
        if await rtl_a.read(regs.dequeued_address(voq)) != dequeued:
            return None, 0
        held = count_diff(credit, dequeued)
        if held <= 0:
            return None, held

        # Take the first beat of this class toward the port, since the stream is held
        wanted = s_tuser(adapter=B, port=LINE_PORT, tclass=stream.tclass)
        tuser = env.dut.a_s_axis_tuser
        accepted = []

        def watch(now):
            if not accepted and rtl_a.s_tvalid.value and rtl_a.s_tready.value \
                    and tuser.value.to_unsigned() == wanted:
                accepted.append(now)

        env.cycle_hooks.append(watch)
        packet = load.offer(stream)
        header_key = (A, B, stream.tclass, packet.data[:16])
        start = env.now
        while header_key not in env.first_header:
            assert env.now - start < PROBE_SETTLE, f"probe packet of VOQ {voq} never started"
            await env.cycles(8)
        env.cycle_hooks.remove(watch)
        assert accepted, f"first beat of the probe packet of VOQ {voq} not seen"
        return env.first_header[header_key] - accepted[0], held
    finally:
        load.held.discard(key)


async def sizing_problems(env):
    """Check B's FULL_LEVEL against the sizing rule of the egress guide for the ports that have
    flows, at the b of packets of any size."""
    rtl_b = env.rtl_of(B)
    reserve = await rtl_b.read(regs.EBUF_RESERVE)
    full_level = await rtl_b.read(regs.EBUF_FULL_LEVEL)
    budget = await rtl_b.read(regs.ESCHED_IDLE_BUDGET)
    ports = range(env.config.ports_used)
    rates = [await rtl_b.read(regs.shaper_address(port)) for port in ports]
    shaped = sum(rates) * CREDIT_UNITS / PHASE
    need = (BUFFERS_PER_UNIT * (shaped * GRANT_TO_LAST_CELL + 64 * len(ports))
            + IDLE_BUFFERS_PER_UNIT * budget)
    env.log.info(f"sizing rule at B: FULL_LEVEL - RESERVE = {full_level - reserve}, b x (S x T "
                 f"+ 64 x P) + 2/5 x IDLE_BUDGET = {BUFFERS_PER_UNIT} x ({shaped:.3f} x "
                 f"{GRANT_TO_LAST_CELL} + 64 x {len(ports)}) + 2/5 x {budget} = {need:.0f}")
    if full_level - reserve < need:
        return [f"FULL_LEVEL {full_level} less RESERVE {reserve} is {full_level - reserve} "
                f"buffers, the sizing rule asks for {need:.0f} at IDLE_BUDGET {budget}"]
    return []


@cocotb.test()
async def credit_idle_start_under_load(dut):
    """Under the load of credit_low_flows_beside_heavy, an empty VOQ of A that holds credit
    starts its next packet within the ingress latency target. B's IDLE_BUDGET is raised within
    the sizing rule, because the reduced reset value lets at most seven of the 22 flows hold idle
    credit at once."""
    env, model, window, meter, load = await shaped_port(
        dut, "credit_idle_start_under_load", mixed_streams, "idle-start-heron",
        system_size=MIXED_SIZE, cycles=LINE_WARMUP + 60000, idle_budget=IDLE_BUDGET)
    await env.cycles(LINE_WARMUP)
    start = meter.mark(load)
    probes = [stream for stream in model.streams
              if stream.source == A and stream.tclass in LOW_CLASSES]
    latencies = []
    empty = []
    for attempt in range(PROBE_TRIES):
        stream = probes[attempt % len(probes)]
        latency, held = await probe_start(env, load, stream)
        if latency is None:
            empty.append((env.now, stream.tclass, "not empty" if held is None else held))
            continue
        env.log.info(f"cycle {env.now}: class {stream.tclass} VOQ held {held} units, started "
                     f"in {latency} cycles")
        latencies.append(latency)
        if len(latencies) == PROBES:
            break
        await env.cycles(200)
    load.running = False
    end = meter.mark(load)
    env.log.info(f"port {LINE_PORT} of B carried "
                 f"{(end.delivered - start.delivered) / (end.now - start.now):.2f} bytes a cycle "
                 f"while the probes ran, latencies {latencies}, tries without credit (cycle, "
                 f"class, units) {empty}")
    problems = await sizing_problems(env)
    if len(latencies) < PROBES:
        problems.append(f"only {len(latencies)} of {PROBE_TRIES} tries found an empty VOQ of A "
                        f"holding credit, first without at {empty[:1]}")
    late = [latency for latency in latencies if latency > INGRESS_TARGET]
    if late:
        problems.append(f"empty VOQs holding credit started in {late} cycles, target "
                        f"{INGRESS_TARGET}")
    await drain_and_check(env, problems)


# Destination core reset under load, with the admission by flow credit checking every flow

RESET_SOURCES = (B, PEER, FAR_PEER)
RESET_GAP = 24
RESET_LOAD_BEFORE = 2000
RESET_LOAD_AFTER = 6000


async def offer_to_a(env, stop, counts):
    index = 0
    while not stop[0]:
        source = RESET_SOURCES[index % len(RESET_SOURCES)]
        env.offer(env.packet(source, A, 200 + (index * 397) % 2800,
                             port=index % env.config.ports_used, tclass=index % 8,
                             seed=f"dest-reset-{index}"))
        counts[source] = counts.get(source, 0) + 1
        index += 1
        await env.cycles(RESET_GAP)


@cocotb.test()
async def destination_reset_under_load(dut):
    """A's core resets while B and peers 2 and 3 keep sending it packets within their credit.
    Every flow at A is unchecked until it adopts a status of its source and is checked from
    then on. The check must refuse no packet (POLICE_DROPS 0), and no packet offered after A
    runs again may be lost."""
    env = FeatureEnv(dut, "destination_reset_under_load", max_cycles=90000)
    await env.bring_up()
    rtl = env.rtl_of(A)
    stop = [False]
    offered = {}
    load = cocotb.start_soon(offer_to_a(env, stop, offered))
    await env.cycles(RESET_LOAD_BEFORE)

    env.log.info(f"resetting the core of A at cycle {env.now} under load")
    env.assert_core_reset(rtl)
    await env.cycles(24)
    await env.release_core_reset(rtl)
    await env.configure(rtl)
    await env.enable(rtl)
    await env.wait_running(rtl)
    running_at = env.now
    env.log.info(f"A runs again at cycle {running_at}")
    await env.cycles(RESET_LOAD_AFTER)
    stop[0] = True
    await load
    await env.wait_idle(30000, quiet=4000)

    refused = await rtl.read(regs.EBUF_POLICE_DROPS)
    adoptions = await rtl.read(regs.ESCHED_ADOPTIONS)
    admit_drops = await rtl.read(regs.EBUF_ADMIT_DROPS)
    env.log.info(f"offered by source {offered}; at A after its reset: {adoptions} adoptions, "
                 f"POLICE_DROPS {refused}, ADMIT_DROPS {admit_drops}")
    problems = []
    if refused:
        problems.append(f"A refused {refused} packets of sources that keep to their credit")
    if adoptions == 0:
        problems.append("no flow of A adopted a status after the reset, so nothing was checked")
    late = [(key, packet) for key, packet in env.scoreboard.lost() if packet.time >= running_at]
    if late:
        key, packet = late[0]
        problems.append(f"{len(late)} packets offered after A ran again were lost, first "
                        f"{packet.ident} from {key[1]} offered at cycle {packet.time}")
    try:
        await env.finish(allow_loss=True, uncounted_loss=True)
    except AssertionError as error:
        problems.append(str(error))
    for text in problems:
        env.log.error(text)
    assert not problems, problems[0]

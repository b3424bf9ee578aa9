"""Shaper balance scoreboard of the egress credit scheduler"""

import collections

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

COUNT_MOD = 1 << 24
HALF = 1 << 23
CREDIT_UNITS = 32
CREDIT_STEPS = 65536
UNIT_STEPS = 2048
BYTE_STEPS = 32
BALANCE_CAP = 2 * CREDIT_STEPS
BALANCE_FLOOR = -1024 * CREDIT_STEPS
TOKENS_PER_CREDIT = 4
TOKEN_CAP = 8
PORTS = 4
SHAPER_RATE_RESET = 7530
SMALL_PACKET_BYTES = 192

# Register words the scoreboard follows
FLOW = 0x1000
SHAPER_RATE = 0x2000
FLOW_WORDS = 0x800

# A grant leaves in a credit cell some cycles after its pick (the grant pipeline, the open cell's
# two-cycle hold and the cells queued ahead of it), and a status charge reaches the balance some
# cycles after the status is taken. Both checks allow that many cycles of earnings and charges.
GRANT_LAG = 24


def count_diff(a, b):
    """Signed serial difference a - b of two 24-bit counts."""
    return (a - b + HALF) % COUNT_MOD - HALF


class Flow:
    def __init__(self, word):
        self.valid = bool(word & 1)
        self.source = word >> 1 & 0xFF
        self.voq = word >> 9 & 0x7FF
        self.port = word >> 20 & 0x1F
        self.tclass = word >> 25 & 0x7
        self.synced = False
        self.session = None
        self.requested = 0
        self.granted = 0

    def charged_point(self):
        """The older of R and G, up to which the port has paid."""
        if count_diff(self.requested, self.granted) < 0:
            return self.requested
        return self.granted


class Port:
    def __init__(self):
        self.rate = SHAPER_RATE_RESET
        self.balance = 0
        self.tokens = 0
        self.token_steps = 0
        self.earned_since_start = 0
        self.surplus = None
        self.charged_units = 0
        self.returned_bytes = 0
        self.grants = 0
        self.cut_grants = 0
        self.dropped_steps = 0
        self.recent_statuses = collections.deque()


class ShaperScoreboard:
    """Rebuilds every port's shaper balance and cut tokens each cycle from the credit rule and
    checks each grant that leaves in a credit cell against them.

    * A grant needs one credit of balance and a cut grant a cut token, within GRANT_LAG.
    * A port whose listed flows all ask for a whole credit must grant what it earns, within two
      credits, one token wait and GRANT_LAG.
    """

    def __init__(self, env, log):
        self.env = env
        self.dut = env.dut
        self.log = log
        self.flows = {}
        self.ports = [Port() for _ in range(PORTS)]
        self.running = False
        self.packet_bytes = 0
        self.packet_beats = 0
        self.unreachable_seen = False
        self.errors = []
        self.task = cocotb.start_soon(self.watch())

    # Model state
    def reset(self):
        self.flows.clear()
        self.ports = [Port() for _ in range(PORTS)]
        self.running = False

    def flow_of(self, source, voq):
        for flow in self.flows.values():
            if flow.valid and flow.source == source and flow.voq == voq:
                return flow
        return None

    def fail(self, text):
        self.errors.append(f"cycle {self.env.cycle}: {text}")
        raise AssertionError(f"shaper scoreboard, cycle {self.env.cycle}: {text}")

    def charge(self, port_index, units):
        port = self.ports[port_index]
        port.charged_units += units
        if not self.running:
            return
        steps = units * UNIT_STEPS
        if port.surplus is not None:
            port.surplus -= steps
        if port.balance - steps < BALANCE_FLOOR:
            port.dropped_steps += steps - (port.balance - BALANCE_FLOOR)
            port.balance = BALANCE_FLOOR
        else:
            port.balance -= steps

    # Events
    def on_register_write(self, addr, value):
        if FLOW <= addr < FLOW + FLOW_WORDS:
            self.flows[addr - FLOW] = Flow(value)
        elif SHAPER_RATE <= addr < SHAPER_RATE + PORTS:
            self.ports[addr - SHAPER_RATE].rate = value & 0xFFFF

    def on_status(self, source, payload):
        first = payload & 0x7FF
        session = payload >> 22 & 0xFF
        for index in range(8):
            flow = self.flows.get(first + index)
            if flow is None or not flow.valid or flow.source != source:
                continue
            base = 32 + 48 * index
            enqueued = payload >> base & (COUNT_MOD - 1)
            credit = payload >> (base + 24) & (COUNT_MOD - 1)

            # Adopt without a charge, otherwise move R and charge the advance of the older count
            if (not flow.synced or session != flow.session
                    or count_diff(credit, flow.granted) > 0):
                flow.synced = True
                flow.session = session
                flow.requested = enqueued
                flow.granted = credit
                continue
            if count_diff(enqueued, flow.requested) > 0:
                before = flow.charged_point()
                flow.requested = enqueued
                advance = count_diff(flow.charged_point(), before)
                if advance > 0:
                    self.charge(flow.port, advance)
                    recent = self.ports[flow.port].recent_statuses
                    recent.append((self.env.cycle, advance * UNIT_STEPS))

    def on_credit(self, source, entries):
        for voq, granted in entries:
            flow = self.flow_of(source, voq)
            if flow is None or not flow.synced:
                continue
            step = count_diff(granted, flow.granted)
            if step <= 0:
                continue
            port = self.ports[flow.port]
            cut = step % CREDIT_UNITS != 0
            before = flow.charged_point()
            flow.granted = granted
            advance = max(0, count_diff(flow.charged_point(), before))
            port.grants += 1

            # A grant seen before the port could pick again since its start was decided before
            # the stop, and the balance held at 0 has already absorbed it
            if not self.running or port.earned_since_start < CREDIT_STEPS:
                continue
            while port.recent_statuses and \
                    port.recent_statuses[0][0] < self.env.cycle - GRANT_LAG:
                port.recent_statuses.popleft()
            allowance = port.rate * GRANT_LAG
            charged_since = sum(steps for _, steps in port.recent_statuses)
            if port.balance + charged_since < CREDIT_STEPS - allowance:
                self.fail(f"port {flow.port} granted VOQ {voq} G {granted} with a balance of "
                          f"{port.balance / CREDIT_STEPS:.3f} credits, below one credit less "
                          f"{allowance / CREDIT_STEPS:.3f} for the grant's lag")
            if cut:
                port.cut_grants += 1
                port.tokens -= 1
                if port.tokens < -(allowance * TOKENS_PER_CREDIT // CREDIT_STEPS + 1):
                    self.fail(f"port {flow.port} cut grant to VOQ {voq} G {granted} with no cut "
                              f"token")
            if advance:
                self.charge(flow.port, advance)

    def on_packet_end(self, user, port_full):
        port_index = user >> 1 & 0x1F
        mcast = user >> 17 & 1
        length = self.packet_bytes
        beats = self.packet_beats
        self.packet_bytes = 0
        self.packet_beats = 0
        if mcast or (length <= SMALL_PACKET_BYTES and beats == 1) or port_index >= PORTS:
            return
        if port_full >> port_index & 1 or not self.running:
            return
        port = self.ports[port_index]
        returned = -length % 64
        port.returned_bytes += returned
        before = port.balance
        port.balance = min(BALANCE_CAP, port.balance + returned * BYTE_STEPS)
        if port.surplus is not None:
            port.surplus += port.balance - before

    def waiting_ports(self, port_full, reachable):
        """Ports whose listed flows all ask for a whole credit or more, and which one pick a cycle
        and one pick of a list every three cycles can serve at their rates."""
        waiting = set()
        for index, port in enumerate(self.ports):
            if port_full >> index & 1:
                continue
            requests = [(count_diff(flow.requested, flow.granted), flow.tclass)
                        for flow in self.flows.values()
                        if flow.valid and flow.synced and flow.port == index
                        and reachable >> flow.source & 1]
            classes = {tclass for request, tclass in requests if request >= CREDIT_UNITS}
            if classes and not any(0 < request < CREDIT_UNITS for request, _ in requests) \
                    and 3 * port.rate < len(classes) * CREDIT_STEPS:
                waiting.add(index)
        if sum(self.ports[index].rate for index in waiting) >= CREDIT_STEPS:
            return set()
        return waiting

    def earn(self, port_full, reachable, ready):
        waiting = set()
        if self.running and ready and not self.unreachable_seen:
            waiting = self.waiting_ports(port_full, reachable)
        for index, port in enumerate(self.ports):
            if not self.running:
                port.balance = 0
                port.earned_since_start = 0
                port.surplus = None
                continue
            if port_full >> index & 1:
                continue
            port.balance = min(BALANCE_CAP, port.balance + port.rate)
            port.earned_since_start += port.rate
            port.token_steps += port.rate * TOKENS_PER_CREDIT
            while port.token_steps >= CREDIT_STEPS:
                port.token_steps -= CREDIT_STEPS
                port.tokens = min(TOKEN_CAP, port.tokens + 1)

            # Follow the balance without its cap while the port must grant as fast as it earns.
            # A cycle without credit_ready ends the count, because a full cell queue stops picks.
            if index not in waiting:
                port.surplus = None
            elif port.surplus is None:
                port.surplus = port.balance
            else:
                port.surplus += port.rate
                limit = BALANCE_CAP + CREDIT_STEPS + 2 * GRANT_LAG * port.rate
                if port.surplus > limit:
                    self.fail(f"port {index} earned {port.surplus / CREDIT_STEPS:.2f} credits "
                              f"that it did not grant while a flow asked for a whole credit, "
                              f"{limit / CREDIT_STEPS:.2f} allowed")

    # Monitor
    async def watch(self):
        dut = self.dut
        all_reachable = (1 << 256) - 1
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.reset()
                continue
            reachable = int(dut.reachable.value)
            if reachable != all_reachable:
                self.unreachable_seen = True
            port_full = int(dut.port_full.value)

            # Register writes and statuses taken in this cycle
            if int(dut.reg_req.value) and int(dut.reg_write.value) and int(dut.reg_ack.value):
                self.on_register_write(int(dut.reg_addr.value), int(dut.reg_wdata.value))
            if int(dut.status_valid.value) and int(dut.status_ready.value):
                header = int(dut.status_header.value)
                self.on_status(header >> 117 & 0xFF, int(dut.status_payload.value))

            # Grants leaving in a credit cell
            if int(dut.credit_valid.value) and int(dut.credit_ready.value):
                header = int(dut.credit_header.value)
                payload = int(dut.credit_payload.value)
                valid = payload >> 8 & 0xFF
                entries = [(payload >> (32 + 40 * index) & 0x7FF,
                            payload >> (48 + 40 * index) & (COUNT_MOD - 1))
                           for index in range(8) if valid >> index & 1]
                self.on_credit(header >> 104 & 0x1FFF, entries)

            # Rounding returned by packets leaving on the output
            if int(dut.out_beat.value):
                self.packet_bytes += int(dut.out_keep.value).bit_count()
                self.packet_beats += 1
                if int(dut.out_last.value):
                    self.on_packet_end(int(dut.out_user.value), port_full)

            self.running = bool(int(dut.running.value))
            self.earn(port_full, reachable, int(dut.credit_ready.value))

    def summary(self):
        return [(index, port.grants, port.cut_grants, port.charged_units, port.returned_bytes,
                 port.dropped_steps // CREDIT_STEPS)
                for index, port in enumerate(self.ports)]

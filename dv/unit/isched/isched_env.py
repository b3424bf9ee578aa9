"""Stand-in ingress buffer, credit source and link choice around the scheduler wrapper."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from isched_model import DEQ_FLUSH, DEQ_FREE, DEQ_SEND, Packet, SchedulerModel, cell_units

VOQS = 128
GROUPS = VOQS // 8
ADAPTERS = 16
SESSION = 0x5A
HEAD_DELAY = 3
DEQUEUE_HEAD_DELAY = 6
# A unicast packet within this many packets of the head is told by its enqueue event, a deeper
# one is announced when it comes within reach; multicast packets are announced at the head
HEAD_LOOKAHEAD = 16
PACKET_COUNT_MASK = (1 << 16) - 1
WALK_DELAY = 2
TX_SLOTS = 4
BUFFERS = 1 << 14
WATCHDOG_CYCLES = 60_000

# WIN_ISCHED word offsets
CLASS_WEIGHT = 0x000
MC_WEIGHT = 0x001
CELLS_SENT = 0x010
CREDITS_ACCEPTED = 0x011
CREDITS_IGNORED = 0x012
FLUSHES = 0x013
ABANDONED_CELLS = 0x014
CREDIT_TABLE = 0x1000
DEQUEUED_TABLE = 0x2000


def mc_bucket(group, tclass):
    """Flow-hash bucket of a multicast (group, class) flow."""
    return (group & 0x3F) ^ ((group >> 6) & 0x3F) ^ ((((group >> 12) & 1) << 5) | (tclass << 2))


def credit_payload(session, entries):
    """Pack up to eight (voq, G) entries into a credit cell payload."""
    value = session
    valid = 0
    for i, (voq, granted) in enumerate(entries):
        valid |= 1 << i
        value |= ((granted << 16) | voq) << (32 + 40 * i)
    return value | (valid << 8)


class LinkModel:
    """Transmit slots and serial cell transmission of every link, with XOFF per link."""

    def __init__(self, count):
        self.count = count
        self.slots = [0] * count
        self.queued = [deque() for _ in range(count)]
        self.busy_until = [0] * count
        self.transmitting = [False] * count
        self.xoff = set()
        self.down = set()
        self.cycle = 0
        self.reserved = 0
        self.cells_sent = [0] * count
        self.ok = (1 << count) - 1

    def reserve(self, link):
        self.reserved |= 1 << link

    def transmit(self, link, units):
        self.queued[link].append(1 + 4 * units)

    def step(self):
        """Advance a cycle and return link_ok for the next, keeping a spare slot as afa_spray does."""
        self.cycle += 1
        ok = 0
        for link in range(self.count):
            if (self.reserved >> link) & 1:
                self.slots[link] += 1
                assert self.slots[link] <= TX_SLOTS, f"link {link} reserved past its slots"
            # A slot is held until its cell has left the link
            if self.transmitting[link] and self.cycle >= self.busy_until[link]:
                self.transmitting[link] = False
                self.cells_sent[link] += 1
                self.slots[link] -= 1
            if not self.transmitting[link] and self.queued[link] and link not in self.xoff:
                self.busy_until[link] = self.cycle + self.queued[link].popleft()
                self.transmitting[link] = True
            if self.slots[link] <= TX_SLOTS - 2 and link not in self.down:
                ok |= 1 << link
        self.reserved = 0
        self.ok = ok
        return ok


class IschedEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.model = SchedulerModel(VOQS, SESSION, self.log)
        self.cycle = 0
        self.group_dest = [g % ADAPTERS for g in range(GROUPS)]
        self.reachable = (1 << ADAPTERS) - 1
        self.dest_ok = (1 << 256) - 1
        self.link_ok = (1 << 24) - 1
        self.bucket_link = [b % 8 for b in range(64)]
        self.ready_probability = 1.0
        self.arrival_probability = 1.0
        self.ingress = deque()
        self.queues = {}
        self.packet_lists = {}
        self.completed = {}
        self.done = {}
        self.announcements = []
        self.announce_due = {}
        self.flush_delay = 1
        self.flush_hold = 0
        self.flush_hold_left = 0
        self.flush_presented = None
        self.pending_flushes = []
        self.flush_windows = []
        self.credit_cells = deque()
        self.picks = deque()
        self.deq_log = []
        self.cevt_log = []
        self.pick_log = []
        self.enqueue_log = []
        self.packet_count = 0
        self.reg_request = None
        self.reg_result = None
        self.prev = {"deq": None, "credit": None, "dest_ok": self.dest_ok, "link_ok": self.link_ok}
        self.mc_groups = {}
        self.in_reset = False
        # Multicast walk ahead: buffers handed out by walks and cells sent per flow
        self.next_buffer = 0
        self.walk_reports = deque()
        self.walked = {}
        self.walk_log = []
        self.mc_sent = {}
        self.mc_freed = []
        self.links = None
        self.skew_hold = 0

    # Set-up

    async def start(self, age_out=42500, running=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.session.value = SESSION
        dut.age_out_cycles.value = age_out
        dut.running.value = int(running)
        dut.mesh_mode.value = 0
        dut.adapter_id.value = 0
        dut.skew_hold_cycles.value = self.skew_hold
        for name in ("qevt_valid", "qevt_ahead", "head_valid", "credit_valid", "reg_req",
                     "deq_ready", "deq_flushed", "deq_walked",
                     "forfeit_valid"):
            getattr(dut, name).value = 0
        self.drive_static()
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.group_dest = dict(enumerate(self.group_dest))
        cocotb.start_soon(self.loop())
        await self.wait_cycles(4)

    def drive_static(self):
        dut = self.dut
        dut.group_valid.value = (1 << GROUPS) - 1
        dest = 0
        for g, d in enumerate(self.group_dest):
            dest |= d << (8 * g)
        dut.group_dest.value = dest
        dut.reachable.value = self.reachable
        dut.dest_ok.value = self.dest_ok
        dut.link_ok.value = self.link_ok
        links = 0
        for b, link in enumerate(self.bucket_link):
            links |= link << (5 * b)
        dut.mc_bucket_link.value = links

    def drive_buckets(self):
        links = 0
        for b, link in enumerate(self.bucket_link):
            links |= link << (5 * b)
        if links != self.prev.get("buckets"):
            self.dut.mc_bucket_link.value = links
            self.prev["buckets"] = links

    def set_group_dest(self, group, dest):
        self.group_dest[group] = dest
        self.model.group_dest[group] = dest

    async def wait_cycles(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def wait_until(self, condition, timeout, what):
        for _ in range(timeout):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    # Stimulus

    def add_packet(self, voq, units, mcast=False, group=0):
        """Queue a packet's cells at the ingress, returned for later inspection."""
        self.packet_count += 1
        packet = Packet(voq, self.packet_count, units)
        packet.mcast = mcast
        packet.group = group
        for index in range(packet.cells):
            self.ingress.append((packet, index))
        return packet

    def send_credit(self, entries, session=SESSION):
        self.credit_cells.append((session, list(entries)))

    def grant(self, voq, amount):
        """Send a credit raising the model's G of a VOQ by amount."""
        granted = (self.model.voq[voq].C + amount) % (1 << 24)
        self.send_credit([(voq, granted)])
        return granted

    async def reg_access(self, addr, write=False, data=0):
        self.reg_request = (addr, write, data)
        self.reg_result = None
        await self.wait_until(lambda: self.reg_result is not None, 200, f"register {addr:#x}")
        return self.reg_result

    async def read(self, addr):
        return await self.reg_access(addr)

    async def write(self, addr, data):
        await self.reg_access(addr, True, data)

    # Cycle loop

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError("watchdog: test ran past its cycle limit")
            if self.in_reset:
                self.check_quiet()
                continue
            self.resolve_handshakes()
            self.observe()
            self.drive()

    def resolve_handshakes(self):
        deq = self.prev["deq"]
        if deq is not None:
            if deq[1]:
                self.take_multicast(*deq)
            else:
                self.take_dequeue(*deq[:4])
        credit = self.prev["credit"]
        if credit is not None:
            self.credit_cells.popleft()
            self.model.credit_cell(*credit)

    def observe(self):
        dut = self.dut
        if int(dut.pick_valid.value):
            mcast = int(dut.pick_mcast.value)
            dest = int(dut.pick_dest.value)
            mc_link = int(dut.pick_mc_link.value)
            link = int(dut.pick_link.value)
            if mcast:
                if not (self.prev["link_ok"] >> mc_link) & 1:
                    self.model.error(f"multicast pick on link {mc_link} without link_ok")
            elif not (self.prev["dest_ok"] >> dest) & 1:
                self.model.error(f"pick for destination {dest} without dest_ok in the cycle before")
            self.picks.append((mcast, dest, link))
            self.pick_log.append((self.cycle, mcast, dest, link))
            if self.links is not None:
                self.links.reserve(link)
        if int(dut.cevt_valid.value):
            entry = (int(dut.cevt_voq.value), int(dut.cevt_credit.value), int(dut.cevt_flushed.value))
            self.cevt_log.append((self.cycle,) + entry)
            self.model.credit_event(*entry)
        if self.reg_request is not None and int(dut.reg_ack.value):
            self.reg_result = int(dut.reg_rdata.value)
            self.reg_request = None
            dut.reg_req.value = 0

    def take_dequeue(self, op, mcast, voq, link):
        self.deq_log.append((self.cycle, op, mcast, voq, link))
        if op == DEQ_SEND:
            if not self.picks:
                self.model.error(f"DEQ_SEND of VOQ {voq} without a pick")
            else:
                pick_mcast, dest, pick_link = self.picks.popleft()
                if pick_mcast != mcast or link != pick_link:
                    self.model.error(f"DEQ_SEND link {link} does not match its pick {pick_link}")
                if not mcast and dest != self.group_dest[voq // 8]:
                    self.model.error(f"pick destination {dest} is not that of VOQ {voq}")
        key = ("m" if mcast else "u", voq)
        if op == DEQ_FLUSH:
            # The stand-in buffer runs a flush flush_delay cycles after taking it
            self.pending_flushes.append((self.cycle + self.flush_delay, voq,
                                         self.prev.get("presented")))
            return
        self.model.dequeue(op, voq, mcast)
        queue = self.queues.setdefault(key, deque())
        if not queue:
            self.model.error(f"dequeue from empty queue {key}")
            return
        packet, index = queue.popleft()
        packet.ibuf_sent = getattr(packet, "ibuf_sent", 0) + 1
        if index == packet.cells - 1:
            self.packet_lists[key].remove(packet)
            self.done[key] += 1
            self.announce_ready(key, DEQUEUE_HEAD_DELAY)

    def run_flushes(self):
        """Free every cell whose enqueue event came before this cycle and report it."""
        self.dut.deq_flushed.value = 0
        due = [f for f in self.pending_flushes if f[0] <= self.cycle]
        if not due:
            return
        entry = due[0]
        self.pending_flushes.remove(entry)
        voq = entry[1]
        self.flush_windows.append((voq, entry[2], self.cycle))
        key = ("u", voq)
        self.model.dequeue(DEQ_FLUSH, voq, False)
        self.queues.setdefault(key, deque()).clear()
        packets = self.packet_lists.setdefault(key, [])
        packets[:] = [p for p in packets if p.arrived < p.cells]
        self.done[key] = self.completed.get(key, 0)
        self.dut.deq_flushed.value = 1

    def announce_ready(self, key, delay):
        """Announce every complete packet within the lookahead of the head, in order."""
        lookahead = 1 if key[0] == "m" else HEAD_LOOKAHEAD
        for packet in self.packet_lists.get(key, []):
            if packet.arrived < packet.cells or packet.number - self.done[key] >= lookahead:
                break
            if not getattr(packet, "head_sent", False):
                packet.head_sent = True
                # Keep each queue's announcements in order, as the buffer's announcement FIFO does,
                # because a walk can reach the next packet before a slower announcement is due
                due = max(self.cycle + delay, self.announce_due.get(key, 0))
                self.announce_due[key] = due
                self.announcements.append((due, packet))

    def arrives_ahead(self, key, packet):
        """A unicast packet completing within the lookahead is told by its enqueue event."""
        if key[0] == "m" or packet.number - self.done[key] >= HEAD_LOOKAHEAD:
            return False
        packet.head_sent = True
        packet.ahead = True
        return True

    def take_multicast(self, op, mcast, voq, link, walk, by_buffer, buffer):
        """Stand-in for the ingress buffer's multicast walk and sends by buffer."""
        if not walk and not by_buffer:
            self.model.error(f"multicast command on class {voq} neither walks nor names a buffer")
        if walk:
            queue = self.queues.setdefault(("m", voq), deque())
            if not queue:
                self.model.error(f"walk of empty multicast queue {voq}")
            else:
                packet, index = queue.popleft()
                number = self.next_buffer
                self.next_buffer = (self.next_buffer + 1) % BUFFERS
                self.walked[number] = (packet, index)
                self.walk_reports.append((self.cycle + WALK_DELAY, number, index == packet.cells - 1))
                self.walk_log.append((self.cycle, voq, packet.id, index))
                if index == packet.cells - 1:
                    self.packet_lists[("m", voq)].remove(packet)
                    self.done[("m", voq)] += 1
                    self.announce_ready(("m", voq), DEQUEUE_HEAD_DELAY)
        if not by_buffer:
            return
        if buffer not in self.walked:
            self.model.error(f"multicast {('send', 'free')[op == DEQ_FREE]} of buffer {buffer} "
                             "that no walk handed out")
            return
        packet, index = self.walked.pop(buffer)
        self.deq_log.append((self.cycle, op, 1, packet.voq, link))
        if op == DEQ_FREE:
            self.mc_freed.append((self.cycle, packet.id, index))
            packet.sent += 1
            return
        if not self.picks:
            self.model.error(f"multicast send of buffer {buffer} without a pick")
            return
        pick_mcast, _, pick_link = self.picks.popleft()
        if not pick_mcast or link != pick_link:
            self.model.error(f"multicast send on link {link} does not match its pick {pick_link}")
        pinned = self.bucket_link[mc_bucket(packet.group, packet.voq)]
        if link != pinned:
            self.model.error(f"flow ({packet.group:#x}, {packet.voq}) sent on link {link}, pinned to {pinned}")
        flow = (packet.group, packet.voq)
        sent = self.mc_sent.setdefault(flow, [])
        if sent and sent[-1][1:3] >= (packet.id, index):
            self.model.error(f"flow {flow}: cell {index} of packet {packet.id} sent after "
                             f"cell {sent[-1][2]} of packet {sent[-1][1]}")
        sent.append((self.cycle, packet.id, index, link))
        packet.sent += 1
        if self.links is not None:
            self.links.transmit(link, cell_units(packet.units, index))

    def drive(self):
        dut = self.dut
        # Dequeue handshake of the next edge
        deq_valid = int(dut.deq_valid.value)
        ready = self.rng.random() < self.ready_probability
        # Hold each flush at the handshake for flush_hold cycles
        if deq_valid and int(dut.deq_op.value) == DEQ_FLUSH:
            if self.flush_presented is None:
                self.flush_presented = self.cycle
                self.flush_hold_left = self.flush_hold
            if self.flush_hold_left:
                self.flush_hold_left -= 1
                ready = False
        dut.deq_ready.value = int(ready)
        self.prev["deq"] = None
        if deq_valid and ready:
            self.prev["deq"] = (int(dut.deq_op.value), int(dut.deq_mcast.value),
                                int(dut.deq_voq.value), int(dut.deq_link.value),
                                int(dut.deq_walk.value), int(dut.deq_by_buffer.value),
                                int(dut.deq_buffer.value))
            if self.prev["deq"][0] == DEQ_FLUSH:
                self.prev["presented"] = self.flush_presented
                self.flush_presented = None

        self.run_flushes()

        # Buffers of walked cells, reported in order
        dut.deq_walked.value = 0
        if self.walk_reports and self.walk_reports[0][0] <= self.cycle:
            _, number, eop = self.walk_reports.popleft()
            dut.deq_walked.value = 1
            dut.deq_walked_buffer.value = number
            dut.deq_walked_eop.value = int(eop)

        # Credit cells
        self.prev["credit"] = None
        if self.credit_cells:
            session, entries = self.credit_cells[0]
            dut.credit_valid.value = 1
            dut.credit_payload.value = credit_payload(session, entries)
            if int(dut.credit_ready.value):
                self.prev["credit"] = (session, entries)
        else:
            dut.credit_valid.value = 0

        # One cell enqueued a cycle
        dut.qevt_valid.value = 0
        if self.ingress and self.rng.random() < self.arrival_probability:
            packet, index = self.ingress.popleft()
            self.enqueue(packet, index)

        # One head announcement a cycle
        dut.head_valid.value = 0
        due = [a for a in self.announcements if a[0] <= self.cycle]
        if due:
            entry = min(due, key=lambda a: a[0])
            self.announcements.remove(entry)
            packet = entry[1]
            dut.head_valid.value = 1
            dut.head_mcast.value = int(packet.mcast)
            dut.head_voq.value = packet.voq
            dut.head_pkt_units.value = packet.units
            dut.head_mc_group.value = packet.group
            dut.head_number.value = packet.number & PACKET_COUNT_MASK
            if not packet.mcast:
                self.model.announce(packet)

        # Registers
        if self.reg_request is not None:
            addr, write, data = self.reg_request
            dut.reg_req.value = 1
            dut.reg_write.value = int(write)
            dut.reg_addr.value = addr
            dut.reg_wdata.value = data

        # Reachability, link eligibility and the bucket table for the next cycle
        if self.links is not None:
            self.link_ok = self.links.step()
        self.drive_buckets()
        self.prev["dest_ok"] = self.dest_ok
        self.prev["link_ok"] = self.link_ok
        dut.reachable.value = self.reachable
        dut.dest_ok.value = self.dest_ok
        dut.link_ok.value = self.link_ok

    def enqueue(self, packet, index):
        dut = self.dut
        key = ("m" if packet.mcast else "u", packet.voq)
        queue = self.queues.setdefault(key, deque())
        packets = self.packet_lists.setdefault(key, [])
        self.done.setdefault(key, 0)
        if index == 0:
            packets.append(packet)
        if packet.mcast:
            packet.arrived += 1
        else:
            self.model.enqueue(packet.voq, packet)
        queue.append((packet, index))
        self.enqueue_log.append((self.cycle, packet.voq))
        eop = index == packet.cells - 1
        dut.qevt_valid.value = 1
        dut.qevt_mcast.value = int(packet.mcast)
        dut.qevt_voq.value = packet.voq
        dut.qevt_sop.value = int(index == 0)
        dut.qevt_eop.value = int(eop)
        dut.qevt_cell_units.value = cell_units(packet.units, index)
        dut.qevt_pkt_units.value = packet.units if eop else 0
        dut.qevt_enqueued.value = 0 if packet.mcast else self.model.voq[packet.voq].E
        dut.qevt_ahead.value = 0
        if eop:
            packet.number = self.completed.get(key, 0)
            self.completed[key] = packet.number + 1
            dut.qevt_ahead.value = int(self.arrives_ahead(key, packet))
            self.announce_ready(key, HEAD_DELAY)

    # Core reset in mid-traffic

    def check_quiet(self):
        dut = self.dut
        for name in ("deq_valid", "pick_valid", "cevt_valid", "credit_ready"):
            if int(getattr(dut, name).value):
                self.model.error(f"{name} high during reset")
        for name in ("qevt_valid", "head_valid", "credit_valid", "reg_req", "deq_flushed",
                     "deq_walked"):
            getattr(dut, name).value = 0

    async def core_reset(self, cycles=4):
        """Reset the core and start every stand-in and the model afresh."""
        errors = self.model.errors
        self.dut.rst_n.value = 0
        self.dut.reg_req.value = 0
        self.reg_request = None
        await FallingEdge(self.dut.clk)
        self.in_reset = True
        await self.wait_cycles(cycles)
        self.model = SchedulerModel(VOQS, SESSION, self.log)
        self.model.errors = errors
        self.model.group_dest = dict(enumerate(self.group_dest))
        self.ingress.clear()
        self.queues.clear()
        self.packet_lists.clear()
        self.completed.clear()
        self.done.clear()
        self.pending_flushes.clear()
        self.flush_presented = None
        self.announcements.clear()
        self.announce_due.clear()
        self.credit_cells.clear()
        self.picks.clear()
        self.deq_log.clear()
        self.pick_log.clear()
        self.cevt_log.clear()
        self.enqueue_log.clear()
        self.prev["deq"] = None
        self.prev["credit"] = None
        self.walk_reports.clear()
        self.walked.clear()
        self.mc_sent.clear()
        self.mc_freed.clear()
        self.walk_log.clear()
        self.dut.rst_n.value = 1
        self.in_reset = False

    # Checks at the end of a test

    def idle(self):
        return (not self.ingress and not self.announcements and not self.credit_cells
                and not self.pending_flushes and not self.walk_reports and not self.walked)

    async def drain(self, timeout=5000):
        await self.wait_until(lambda: self.idle() and all(
            not q for q in self.queues.values()), timeout, "every queue to drain")
        await self.wait_cycles(20)

    def check(self):
        assert not self.model.errors, f"{len(self.model.errors)} errors, first: {self.model.errors[0]}"
        pending = self.model.pending_cevts()
        assert pending == 0, f"{pending} expected credit events never seen"


# Checks shared by the test modules

async def check_counters(env):
    sent = sum(1 for _, op, *_ in env.deq_log if op == DEQ_SEND)
    assert await env.read(CELLS_SENT) == sent, "CELLS_SENT differs from the dequeues seen"
    assert await env.read(CREDITS_ACCEPTED) == env.model.accepted
    assert await env.read(CREDITS_IGNORED) == env.model.ignored


def groups_by_link(env, tclass, count):
    """Multicast groups of a class sorted by the link their bucket is pinned to."""
    table = {}
    for group in range(count):
        table.setdefault(env.bucket_link[mc_bucket(group, tclass)], []).append(group)
    return table


def check_multicast_delivered(env, packets):
    """Every cell of every packet sent once, in order within each flow."""
    for packet in packets:
        assert packet.sent == packet.cells, f"multicast packet {packet.id} sent {packet.sent} of {packet.cells}"
    sent = sum(len(cells) for cells in env.mc_sent.values())
    assert sent == sum(p.cells for p in packets), f"{sent} multicast cells sent"
    for flow, cells in env.mc_sent.items():
        order = [(number, index) for _, number, index, _ in cells]
        assert order == sorted(order), f"flow {flow} out of order"


def check_packets_apart(env, packets):
    """The cells of one class on one link come packet by packet, since the receiver numbers
    multicast packets per (class, link). A packet whose rest was freed simply ends early."""
    by_id = {packet.id: packet for packet in packets}
    lanes = {}
    for cells in env.mc_sent.values():
        for cycle, number, index, link in cells:
            lanes.setdefault((by_id[number].voq, link), []).append((cycle, number, index))
    for (tclass, link), cells in sorted(lanes.items()):
        cells.sort()
        finished = set()
        current = None
        for cycle, number, index in cells:
            if number != current:
                assert number not in finished, \
                    (f"class {tclass} on link {link}: cell {index} of packet {number} at cycle "
                     f"{cycle} resumes it after packet {current} came between its cells")
                if current is not None:
                    finished.add(current)
                current = number


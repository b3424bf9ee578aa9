"""Credit model counterexamples replayed on the ingress scheduler."""

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from isched_env import (CELLS_SENT, CREDIT_TABLE, CREDITS_ACCEPTED, CREDITS_IGNORED,
                        DEQUEUED_TABLE, credit_payload)
from isched_model import DEQ_SEND

GROUPS = 16
ADAPTERS = 16
RUN_CYCLES = 40
CREDIT_UNITS = 32
WATCHDOG_CYCLES = 20_000

# WIN_ISCHED forfeit counters
FORFEITS = 0x015
FORFEITS_CANCELLED = 0x016
FORFEITED_UNITS = 0x017


class Cell:
    def __init__(self, packet, index, units, sop, eop):
        self.packet = packet
        self.index = index
        self.units = units
        self.sop = sop
        self.eop = eop


class CaseBench:
    """Drives the wrapper on an exact cycle schedule and records what the scheduler does."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.cycle = 0
        self.group_dest = [group % ADAPTERS for group in range(GROUPS)]
        self.qevts = {}
        self.heads = {}
        self.forfeits = {}
        self.credits = deque()
        self.credit_shown = False
        self.queues = {}
        self.enqueued = {}
        self.packet_cells = {}
        self.packet_queued = {}
        self.deqs = []
        self.picks = []
        self.cevts = []
        self.credits_taken = []
        self.errors = []
        self.in_reset = False

    # Start the bench

    async def start(self, session):
        dut = self.dut
        dut.rst_n.value = 0
        dut.session.value = session
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.age_out_cycles.value = 42500
        dut.running.value = 1
        dut.mesh_mode.value = 0
        dut.adapter_id.value = 0
        dut.deq_ready.value = 1
        dut.group_valid.value = (1 << GROUPS) - 1
        dut.reachable.value = (1 << ADAPTERS) - 1
        dut.dest_ok.value = (1 << 256) - 1
        dut.link_ok.value = (1 << 24) - 1
        dut.mc_bucket_link.value = 0
        for name in ("qevt_valid", "head_valid", "credit_valid", "reg_req", "forfeit_valid"):
            getattr(dut, name).value = 0
        self.drive_groups()
        await self.reset(session)
        cocotb.start_soon(self.drive())
        cocotb.start_soon(self.monitor())
        await self.wait_cycles(4)

    def drive_groups(self):
        dest = 0
        for group, adapter in enumerate(self.group_dest):
            dest |= adapter << (8 * group)
        self.dut.group_dest.value = dest

    async def reset(self, session, cycles=4):
        """Core reset with a new session, the stand-in ingress buffer restarts empty."""
        dut = self.dut
        self.in_reset = True
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.session.value = session
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.queues.clear()
        self.enqueued.clear()
        self.qevts.clear()
        self.heads.clear()
        self.forfeits.clear()
        dut.rst_n.value = 1
        self.in_reset = False
        self.log.info("core reset done, session %d", session)

    async def wait_cycles(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    def now(self):
        """First cycle that can still be scheduled."""
        return self.cycle + 1

    # Schedule stimulus by cycle

    def enqueue(self, cycle, voq, packet, index, units, sop, eop, pkt_units=0):
        assert cycle not in self.qevts, f"two enqueues in cycle {cycle}"
        self.enqueued[voq] = (self.enqueued.get(voq, 0) + units) % (1 << 24)
        self.qevts[cycle] = (voq, packet, index, units, sop, eop, pkt_units, self.enqueued[voq])
        self.packet_cells[packet] = index + 1 if eop else None

    def announce(self, cycle, voq, pkt_units):
        while cycle in self.heads:
            cycle += 1
        self.heads[cycle] = (voq, pkt_units)

    def credit(self, cycle, session, entries):
        self.credits.append((cycle, session, list(entries)))

    def forfeit(self, cycle, voq, enqueued):
        assert cycle not in self.forfeits, f"two forfeit requests in cycle {cycle}"
        self.forfeits[cycle] = (voq, enqueued)

    async def drive(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError("watchdog: test ran past its cycle limit")
            if self.in_reset:
                continue

            # Drive the enqueue event
            event = self.qevts.pop(self.cycle, None)
            dut.qevt_valid.value = int(event is not None)
            if event is not None:
                voq, packet, index, units, sop, eop, pkt_units, enqueued = event
                dut.qevt_mcast.value = 0
                dut.qevt_voq.value = voq
                dut.qevt_sop.value = int(sop)
                dut.qevt_eop.value = int(eop)
                dut.qevt_cell_units.value = units
                dut.qevt_pkt_units.value = pkt_units
                dut.qevt_enqueued.value = enqueued
                self.log.info("cycle %d: enqueue VOQ %d packet %s cell %d, E %d", self.cycle, voq,
                              packet, index, enqueued)
                self.queues.setdefault(voq, deque()).append(Cell(packet, index, units, sop, eop))
                self.packet_queued[packet] = self.packet_queued.get(packet, 0) + 1

            # Drive the head announcement
            head = self.heads.pop(self.cycle, None)
            dut.head_valid.value = int(head is not None)
            if head is not None:
                self.log.info("cycle %d: head VOQ %d, %d units", self.cycle, head[0], head[1])
                dut.head_mcast.value = 0
                dut.head_voq.value = head[0]
                dut.head_pkt_units.value = head[1]
                dut.head_mc_group.value = 0

            # Drive the forfeit request as afa_req does, for one cycle
            request = self.forfeits.pop(self.cycle, None)
            dut.forfeit_valid.value = int(request is not None)
            if request is not None:
                self.log.info("cycle %d: forfeit VOQ %d beyond E %d", self.cycle, *request)
                dut.forfeit_voq.value = request[0]
                dut.forfeit_enqueued.value = request[1]

            # Hold a credit cell until it is taken
            if self.credits and self.credits[0][0] <= self.cycle:
                _, session, entries = self.credits[0]
                dut.credit_valid.value = 1
                dut.credit_payload.value = credit_payload(session, entries)
                self.credit_shown = True
            else:
                dut.credit_valid.value = 0
                self.credit_shown = False

    async def monitor(self):
        # Sample in the second half of the cycle, when the driven inputs and the outputs are what
        # the next rising edge will see
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if self.in_reset:
                continue
            if int(dut.deq_valid.value) and int(dut.deq_ready.value):
                self.take_dequeue(int(dut.deq_op.value), int(dut.deq_mcast.value),
                                  int(dut.deq_voq.value))
            if int(dut.pick_valid.value):
                self.picks.append((self.cycle, int(dut.pick_dest.value)))
            if int(dut.cevt_valid.value):
                self.cevts.append((self.cycle, int(dut.cevt_voq.value),
                                   int(dut.cevt_credit.value), int(dut.cevt_forfeited.value)))
            if self.credit_shown and int(dut.credit_ready.value):
                _, session, entries = self.credits.popleft()
                self.log.info("cycle %d: credit cell session %d %s", self.cycle, session, entries)
                self.credits_taken.append((self.cycle, session, entries))
                self.credit_shown = False

    def take_dequeue(self, op, mcast, voq):
        if mcast:
            self.error(f"cycle {self.cycle}: multicast dequeue of {voq}")
            return
        queue = self.queues.get(voq)
        if not queue:
            self.error(f"cycle {self.cycle}: dequeue of VOQ {voq} with no cell queued")
            self.deqs.append((self.cycle, op, voq, None, None))
            return
        cell = queue.popleft()
        self.deqs.append((self.cycle, op, voq, cell.packet, cell.index))
        self.log.info("cycle %d: dequeue op %d VOQ %d packet %s cell %d", self.cycle, op, voq,
                      cell.packet, cell.index)

        # Announce the next packet once the previous one has left and it is complete
        if cell.eop and queue:
            following = queue[0].packet
            cells = self.packet_cells.get(following)
            if cells is not None and self.packet_queued.get(following) == cells:
                units = sum(c.units for c in queue if c.packet == following)
                self.announce(self.cycle + 1, voq, units)

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    # Access registers

    async def read(self, addr):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.reg_req.value = 1
        dut.reg_write.value = 0
        dut.reg_addr.value = addr
        dut.reg_wdata.value = 0
        for _ in range(200):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.reg_ack.value):
                value = int(dut.reg_rdata.value)
                await FallingEdge(dut.clk)
                dut.reg_req.value = 0
                return value
        raise AssertionError(f"register {addr:#x} never acknowledged")

    # Collect results

    def sends(self, voq=None):
        return [d for d in self.deqs if d[1] == DEQ_SEND and (voq is None or d[2] == voq)]

    def cevts_of(self, voq):
        return [(cycle, credit) for cycle, v, credit, _ in self.cevts if v == voq]

    def counts_of(self, voq):
        return [(credit, forfeited) for _, v, credit, forfeited in self.cevts if v == voq]

    def check(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        assert len(self.picks) == len(self.sends()), \
            f"{len(self.picks)} picks for {len(self.sends())} DEQ_SEND commands"

    async def expect_register(self, addr, name, want):
        value = await self.read(addr)
        self.log.info("%s reads %d", name, value)
        assert value == want, f"{name} reads {value}, expected {want}"


@cocotb.test()
async def credit_pipe_back_to_back(dut):
    """A pick right after a pick of the same VOQ sees the first pick's Q."""
    bench = CaseBench(dut)
    await bench.start(session=5)

    # Schedule one single-cell packet and one credit of 32 units
    base = bench.now()
    bench.enqueue(base, 0, "p1", 0, 1, sop=True, eop=True, pkt_units=1)
    bench.announce(base + 1, 0, 1)
    bench.credit(base + 2, 5, [(0, 32)])
    await bench.wait_cycles(3 + RUN_CYCLES)

    # Check one pick and one dequeue although C - Q stays 31
    sends = bench.sends(0)
    dut._log.info("dequeues of VOQ 0: %s", sends)
    bench.check()
    assert len(sends) == 1, f"{len(sends)} dequeues of VOQ 0, expected exactly 1"
    assert len(bench.picks) == 1, f"{len(bench.picks)} picks, expected 1"
    await bench.expect_register(DEQUEUED_TABLE + 0, "DEQUEUED[0]", 1)
    await bench.expect_register(CELLS_SENT, "CELLS_SENT", 1)


@cocotb.test()
async def credit_pipe_pick_gap(dut):
    """A pick two cycles after a pick of the same VOQ sees the first pick's Q."""
    bench = CaseBench(dut)
    await bench.start(session=5)

    # Schedule a two-cell packet and a single-cell packet behind it. The first cell is full, as
    # the packet cutter makes every cell but the last, so the first packet is 5 units.
    base = bench.now()
    bench.enqueue(base, 0, "p1", 0, 4, sop=True, eop=False)
    bench.enqueue(base + 1, 0, "p1", 1, 1, sop=False, eop=True, pkt_units=5)
    bench.enqueue(base + 2, 0, "p2", 0, 1, sop=True, eop=True, pkt_units=1)
    bench.announce(base + 2, 0, 5)
    bench.credit(base + 3, 5, [(0, 32)])
    await bench.wait_cycles(4 + RUN_CYCLES)

    # Check the dequeue order and that no cell is taken twice
    order = [(packet, index) for _, _, _, packet, index in bench.sends(0)]
    dut._log.info("dequeue order of VOQ 0: %s", order)
    bench.check()
    assert order == [("p1", 0), ("p1", 1), ("p2", 0)], f"dequeue order {order}"
    assert len(bench.deqs) == 3, f"{len(bench.deqs)} dequeue commands, expected 3"
    await bench.expect_register(DEQUEUED_TABLE + 0, "DEQUEUED[0]", 6)


@cocotb.test()
async def credit_pipe_credit_reorder(dut):
    """An older credit arriving one or two cycles after a newer one never lowers C."""
    bench = CaseBench(dut)
    await bench.start(session=5)

    # Queue one complete 3-unit packet with no credit
    base = bench.now()
    bench.enqueue(base, 0, "p1", 0, 3, sop=True, eop=True, pkt_units=3)
    bench.announce(base + 1, 0, 3)
    await bench.wait_cycles(10)

    # Send G 64 then G 32 one cycle apart, then G 64 and G 32 two cycles apart. The intake takes
    # a cell every two cycles at most and one entry a cycle, so the first pair shares a cell.
    base = bench.now()
    bench.credit(base, 5, [(0, 64), (0, 32)])
    bench.credit(base + 10, 5, [(0, 64)])
    bench.credit(base + 12, 5, [(0, 32)])
    await bench.wait_cycles(13 + RUN_CYCLES)

    # Check the cells were taken on the cycles the case needs
    taken = [cycle - base for cycle, _, _ in bench.credits_taken]
    dut._log.info("credit cells taken at cycles %s", taken)
    assert taken == [0, 10, 12], f"credit cells taken at {taken}, the case needs 0, 10 and 12"

    # Check C never moved back
    events = bench.cevts_of(0)
    dut._log.info("cevt events of VOQ 0: %s", events)
    bench.check()
    assert [credit for _, credit in events] == [64], f"cevt events {events}, expected one with 64"
    await bench.expect_register(CREDIT_TABLE + 0, "CREDIT[0]", 64)
    await bench.expect_register(CREDITS_ACCEPTED, "CREDITS_ACCEPTED", 1)
    await bench.expect_register(CREDITS_IGNORED, "CREDITS_IGNORED", 3)


@cocotb.test()
async def credit_pipe_stream_lock(dut):
    """Two VOQs of one stream starting a few cycles apart do not interleave their packets."""
    bench = CaseBench(dut)

    # Give VOQ 8 the destination of VOQ 0, so both are class 0 of one stream
    first, second = 0, 8
    bench.group_dest[second // 8] = bench.group_dest[first // 8]
    await bench.start(session=5)

    # Start two 2-cell packets of 5 units as idle starts and complete them after the credit
    base = bench.now()
    bench.enqueue(base, second, "b", 0, 4, sop=True, eop=False)
    bench.enqueue(base + 1, first, "a", 0, 4, sop=True, eop=False)
    bench.credit(base + 2, 5, [(first, 32), (second, 32)])
    bench.enqueue(base + 4, first, "a", 1, 1, sop=False, eop=True, pkt_units=5)
    bench.enqueue(base + 5, second, "b", 1, 1, sop=False, eop=True, pkt_units=5)

    # Announce each packet as the ingress buffer does when its last cell arrives at the head
    bench.announce(base + 5, first, 5)
    bench.announce(base + 6, second, 5)
    await bench.wait_cycles(6 + RUN_CYCLES)

    # Check one packet's cells both leave before the other's
    order = [packet for _, _, _, packet, _ in bench.sends()]
    dut._log.info("stream order: %s", order)
    bench.check()
    assert len(order) == 4, f"{len(order)} dequeues, expected 4"
    assert order in (["a", "a", "b", "b"], ["b", "b", "a", "a"]), f"packets interleave: {order}"
    await bench.expect_register(DEQUEUED_TABLE + first, f"DEQUEUED[{first}]", 5)
    await bench.expect_register(DEQUEUED_TABLE + second, f"DEQUEUED[{second}]", 5)


@cocotb.test()
async def credit_stale_after_source_reset(dut):
    """A credit of the previous session is ignored by a VOQ emptied by a source reset."""
    bench = CaseBench(dut)
    await bench.start(session=5)

    # Fill VOQ 0 to E 200 with no credit
    base = bench.now()
    for index in range(50):
        bench.enqueue(base + index, 0, f"old{index}", 0, 4, sop=True, eop=True, pkt_units=4)
    await bench.wait_cycles(60)
    assert not bench.sends(0), "VOQ 0 sent without credit"

    # Reset the source into session 6 and queue one 64-byte packet
    await bench.reset(session=6)
    await bench.wait_cycles(4)
    base = bench.now()
    bench.enqueue(base, 0, "new", 0, 1, sop=True, eop=True, pkt_units=1)
    bench.announce(base + 1, 0, 1)
    await bench.wait_cycles(4)

    # Deliver the session 5 credit held in the fabric
    bench.credit(bench.now(), 5, [(0, 96)])
    await bench.wait_cycles(100)
    assert len(bench.credits_taken) == 1, "session 5 credit not taken"
    assert not bench.sends(0), "VOQ 0 dequeued on a credit of the previous session"
    assert not bench.cevts_of(0), f"cevt events {bench.cevts_of(0)} for an ignored credit"
    await bench.expect_register(CREDITS_IGNORED, "CREDITS_IGNORED", 1)
    await bench.expect_register(CREDIT_TABLE + 0, "CREDIT[0]", 0)

    # Deliver the session 6 credit after the destination adopts
    bench.credit(bench.now(), 6, [(0, 32)])
    await bench.wait_cycles(RUN_CYCLES)
    bench.check()
    assert len(bench.sends(0)) == 1, f"{len(bench.sends(0))} dequeues of VOQ 0, expected 1"
    assert [credit for _, credit in bench.cevts_of(0)] == [32], f"cevt {bench.cevts_of(0)}"
    await bench.expect_register(DEQUEUED_TABLE + 0, "DEQUEUED[0]", 1)
    await bench.expect_register(CREDIT_TABLE + 0, "CREDIT[0]", 32)
    await bench.expect_register(CREDITS_ACCEPTED, "CREDITS_ACCEPTED", 1)


async def single_cell_sent(bench, voq, packet, credit):
    """Queue a 1-unit packet on voq with a credit of G, and wait until it has left."""
    base = bench.now()
    bench.enqueue(base, voq, packet, 0, 1, sop=True, eop=True, pkt_units=1)
    bench.announce(base + 1, voq, 1)
    bench.credit(base + 2, 5, [(voq, credit)])
    await bench.wait_cycles(3 + RUN_CYCLES)


@cocotb.test()
async def forfeit_surplus_returned(dut):
    """A forfeit gives back C - E, so an empty VOQ loses its idle start until its next credit."""
    bench = CaseBench(dut)
    await bench.start(session=5)

    # Send one 1-unit packet on VOQ 0 and VOQ 1, each against a 32-unit credit
    await single_cell_sent(bench, 0, "a1", 32)
    await single_cell_sent(bench, 1, "b1", 32)
    assert len(bench.sends(0)) == 1 and len(bench.sends(1)) == 1, "first packets not sent"

    # Forfeit the 31 units left on VOQ 0 only
    bench.forfeit(bench.now(), 0, 1)
    await bench.wait_cycles(8)
    assert bench.counts_of(0)[-1] == (32, 31), f"cevt of VOQ 0 {bench.counts_of(0)}"
    await bench.expect_register(CREDIT_TABLE + 0, "CREDIT[0]", 1)
    await bench.expect_register(CREDIT_TABLE + 1, "CREDIT[1]", 32)

    # Queue a second packet on both, only the VOQ that kept its credit starts it
    base = bench.now()
    bench.enqueue(base, 0, "a2", 0, 1, sop=True, eop=True, pkt_units=1)
    bench.enqueue(base + 1, 1, "b2", 0, 1, sop=True, eop=True, pkt_units=1)
    bench.announce(base + 1, 0, 1)
    bench.announce(base + 2, 1, 1)
    await bench.wait_cycles(2 + RUN_CYCLES)
    assert len(bench.sends(1)) == 2, "VOQ 1 lost its idle start without a forfeit"
    assert len(bench.sends(0)) == 1, "VOQ 0 started on forfeited credit"

    # Grant the next credit, which counts from the same C as before the forfeit
    bench.credit(bench.now(), 5, [(0, 64)])
    await bench.wait_cycles(RUN_CYCLES)
    bench.check()
    assert len(bench.sends(0)) == 2, "VOQ 0 not sent after its next credit"
    assert bench.counts_of(0)[-1] == (64, 31), f"cevt of VOQ 0 {bench.counts_of(0)}"
    await bench.expect_register(CREDIT_TABLE + 0, "CREDIT[0]", 33)
    await bench.expect_register(DEQUEUED_TABLE + 0, "DEQUEUED[0]", 2)
    await bench.expect_register(FORFEITS, "FORFEITS", 1)
    await bench.expect_register(FORFEITED_UNITS, "FORFEITED_UNITS", 31)


@cocotb.test()
async def forfeit_enqueue_race(dut):
    """An enqueue from one cycle before to one cycle after the request cancels the forfeit."""
    bench = CaseBench(dut)
    await bench.start(session=5)
    offsets = [-2, -1, 0, 1, 2]

    # Leave 31 units of idle credit on VOQs 0 to 4
    for voq in range(len(offsets)):
        await single_cell_sent(bench, voq, f"first{voq}", 32)

    # Meet each forfeit request with an enqueue at its own offset
    base = bench.now() + 4
    for voq, offset in enumerate(offsets):
        request = base + 20 * voq
        bench.forfeit(request, voq, 1)
        bench.enqueue(request + offset, voq, f"second{voq}", 0, 1, sop=True, eop=True,
                      pkt_units=1)
        bench.announce(request + offset + 1, voq, 1)
    await bench.wait_cycles(20 * len(offsets) + RUN_CYCLES)

    # Check the cancelled forfeits left the credit for the new packet
    bench.check()
    for voq, offset in enumerate(offsets):
        sent = len(bench.sends(voq))
        counts = bench.counts_of(voq)
        dut._log.info("offset %+d: VOQ %d sent %d packets, cevt %s", offset, voq, sent, counts)
        if -1 <= offset <= 1:
            assert sent == 2, f"offset {offset}: the enqueue did not cancel the forfeit"
            assert counts[-1] == (32, 0), f"offset {offset}: cevt {counts}"
        else:
            assert sent == 1, f"offset {offset}: packet started on forfeited credit"
            assert counts[-1] == (32, 31), f"offset {offset}: cevt {counts}"
    await bench.expect_register(FORFEITS, "FORFEITS", 2)
    await bench.expect_register(FORFEITS_CANCELLED, "FORFEITS_CANCELLED", 3)


@cocotb.test()
async def forfeit_then_credit_in_flight(dut):
    """A credit that arrives after a forfeit is accepted, and the next forfeit returns it."""
    bench = CaseBench(dut)
    await bench.start(session=5)
    await single_cell_sent(bench, 0, "p1", 32)

    # Forfeit, then deliver the credit that was in flight meanwhile
    bench.forfeit(bench.now(), 0, 1)
    await bench.wait_cycles(8)
    bench.credit(bench.now(), 5, [(0, 64)])
    await bench.wait_cycles(RUN_CYCLES)
    assert bench.counts_of(0) == [(32, 0), (32, 31), (64, 31)], f"cevt {bench.counts_of(0)}"
    await bench.expect_register(CREDIT_TABLE + 0, "CREDIT[0]", 33)
    await bench.expect_register(CREDITS_ACCEPTED, "CREDITS_ACCEPTED", 2)

    # The returned surplus allows an idle start again
    base = bench.now()
    bench.enqueue(base, 0, "p2", 0, 1, sop=True, eop=True, pkt_units=1)
    bench.announce(base + 1, 0, 1)
    await bench.wait_cycles(2 + RUN_CYCLES)
    assert len(bench.sends(0)) == 2, "idle start refused with a credit accepted after the forfeit"

    # Forfeit again beyond E 2, and a request beyond a newer E than C does nothing
    bench.forfeit(bench.now(), 0, 2)
    await bench.wait_cycles(8)
    bench.forfeit(bench.now(), 0, 2)
    await bench.wait_cycles(8)
    bench.check()
    assert bench.counts_of(0)[-1] == (64, 62), f"cevt {bench.counts_of(0)}"
    assert len(bench.counts_of(0)) == 4, f"cevt {bench.counts_of(0)}"
    await bench.expect_register(CREDIT_TABLE + 0, "CREDIT[0]", 2)
    await bench.expect_register(FORFEITS, "FORFEITS", 2)
    await bench.expect_register(FORFEITS_CANCELLED, "FORFEITS_CANCELLED", 0)
    await bench.expect_register(FORFEITED_UNITS, "FORFEITED_UNITS", 62)


async def single_cell_queued(bench, voq, packet):
    """Queue a 1-unit packet on voq and wait long enough for it to start."""
    base = bench.now()
    bench.enqueue(base, voq, packet, 0, 1, sop=True, eop=True, pkt_units=1)
    bench.announce(base + 1, voq, 1)
    await bench.wait_cycles(2 + RUN_CYCLES)


@cocotb.test()
async def credit_idle_part_spent(dut):
    """A credit given for a 1-unit request carries 31 more units and not one unit more.

    The destination charges its shaper 1 unit for the grant and each later unit as a status
    shows it spent, so the source must send exactly the 32 units of the credit on it.
    """
    bench = CaseBench(dut)
    await bench.start(session=5)
    await single_cell_sent(bench, 2, "q0", 32)
    assert len(bench.sends(2)) == 1, "the requested packet was not sent"

    # Spend the idle part one unit at a time, each packet starting without a new credit
    for index in range(1, CREDIT_UNITS):
        await single_cell_queued(bench, 2, f"q{index}")
    bench.log.info(f"{len(bench.sends(2))} packets sent on one credit")
    assert len(bench.sends(2)) == CREDIT_UNITS, \
        f"{len(bench.sends(2))} packets sent on a credit of {CREDIT_UNITS} units"

    # One unit more waits for the next credit
    await single_cell_queued(bench, 2, "q-over")
    assert len(bench.sends(2)) == CREDIT_UNITS, "a packet started past the credit"
    bench.credit(bench.now(), 5, [(2, 2 * CREDIT_UNITS)])
    await bench.wait_cycles(RUN_CYCLES)
    bench.check()
    assert len(bench.sends(2)) == CREDIT_UNITS + 1, "the packet past the credit was not sent"
    await bench.expect_register(DEQUEUED_TABLE + 2, "DEQUEUED[2]", CREDIT_UNITS + 1)
    await bench.expect_register(CREDIT_TABLE + 2, "CREDIT[2]", 2 * CREDIT_UNITS)

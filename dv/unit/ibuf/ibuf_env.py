"""Drivers, monitors and checks around the ingress buffer testbench wrapper."""

import random
import zlib
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from ibuf_model import (DEQ_FLUSH, DEQ_FREE, DEQ_SEND, Cell, IbufModel, pack_meta, queue_of,
                        unpack_meta)

# WIN_IBUF word offsets
FREE_BUFFERS = 0x000
RESERVE = 0x001
DEPTH_LIMIT = 0x002
ECC_CORRECTED = 0x010
ECC_UNCORRECTABLE = 0x011
POINTER_REPAIRED = 0x012

INJECT_IBUF_DATA = 1
INJECT_IBUF_PTR_A = 2
INJECT_IBUF_PTR_B = 3

WATCHDOG_CYCLES = 100_000


class IbufEnv:
    """One cycle loop samples every output after the clock edge and drives inputs for the next."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = IbufModel()
        self.cycle = 0
        self.enq_source = deque()
        self.deq_source = deque()
        self.driven = {}
        self.seen = {}
        self.consumed = {}
        self.seen_heads = {}
        self.events_seen = [0, 0, 0, 0]
        self.deq_stall_cycles = 0
        self.enq_stall_cycles = 0
        self.icell_cycles = []
        self.head_log = []
        self.qevt_log = []
        self.flushed_cycles = []
        self.command_log = []
        self.walk_reports = []
        self.errors = []
        self.reg_request = None
        self.reg_result = None
        self.adm_answers = deque()
        self.adm_queries = deque()
        self.level_log = []             # (cycle, free_low, free_spare)
        self.enq_cycles = []            # cycles in which a cell was driven on enq
        self.inject_request = None
        self.enq_generator = None
        self.deq_generator = None

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(text)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("enq_valid", "deq_valid", "adm_query_valid", "regs_req", "inject_arm",
                     "enq_data", "enq_meta", "deq_op", "deq_mcast", "deq_voq", "deq_link",
                     "deq_walk", "deq_by_buffer", "deq_buffer",
                     "adm_query_mcast", "adm_query_voq", "regs_write", "regs_addr",
                     "regs_wdata", "inject_target", "inject_double"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run_cycles())
        while not int(dut.enq_ready.value):
            await RisingEdge(dut.clk)
        dut._log.info("queue tables cleared after %d cycles", self.cycle)

    # Per-cycle loop
    async def run_cycles(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError("watchdog: test ran past its cycle limit")
            sample = self.sample()
            self.check_outputs(sample)
            await FallingEdge(dut.clk)
            self.drive(sample)

    def sample(self):
        dut = self.dut
        names = ("enq_ready", "deq_ready", "icell_valid", "qevt_valid", "head_valid",
                 "adm_answer_valid", "regs_ack", "events", "deq_flushed", "deq_walked")
        sample = {name: int(getattr(dut, name).value) for name in names}
        if sample["icell_valid"]:
            sample["icell"] = (int(dut.icell_data.value), unpack_meta(int(dut.icell_meta.value)),
                               int(dut.icell_link.value))
        if sample["qevt_valid"]:
            sample["qevt"] = {
                "mcast": int(dut.qevt_mcast.value), "voq": int(dut.qevt_voq.value),
                "sop": int(dut.qevt_sop.value), "eop": int(dut.qevt_eop.value),
                "cell_units": int(dut.qevt_cell_units.value),
                "pkt_units": int(dut.qevt_pkt_units.value),
                "enqueued": int(dut.qevt_enqueued.value), "ahead": int(dut.qevt_ahead.value),
            }
        if sample["deq_walked"]:
            sample["walked_buffer"] = int(dut.deq_walked_buffer.value)
            sample["walked_eop"] = int(dut.deq_walked_eop.value)
        if sample["head_valid"]:
            sample["head"] = (int(dut.head_mcast.value), int(dut.head_voq.value),
                              int(dut.head_pkt_units.value), int(dut.head_mc_group.value),
                              int(dut.head_number.value))
        if sample["adm_answer_valid"]:
            sample["adm"] = (int(dut.adm_answer_over_limit.value), int(dut.adm_free_low.value))
        sample["free_low"] = int(dut.adm_free_low.value)
        sample["free_spare"] = int(dut.adm_free_spare.value)
        if sample["regs_ack"]:
            sample["rdata"] = int(dut.regs_rdata.value)
        return sample

    # Check a cell poisoned for an uncorrectable word
    def check_poisoned(self, data, meta, cell):
        words = max(4, (meta["length"] + 15) // 16)
        sent = data.to_bytes(256, "little")[:16 * words]
        if not meta["poison"]:
            self.fail("cell with an uncorrectable word sent without poison")
        if meta["crc32"] != zlib.crc32(sent):
            self.fail(f"poisoned cell crc32 {meta['crc32']:#010x}, the payload sent has "
                      f"{zlib.crc32(sent):#010x}")
        if data != 0:
            self.fail("poisoned cell payload is not zero")
        kept = {name: value for name, value in meta.items() if name not in ("poison", "crc32")}
        if any(kept[name] != cell.meta[name] for name in kept):
            self.fail(f"poisoned cell descriptor differs: {meta} != {cell.meta}")
        self.dut._log.info(f"poisoned cell of {meta['length']} bytes, crc32 {meta['crc32']:#010x}")

    # Compare outputs against the model
    def check_outputs(self, sample):
        if "icell" in sample:
            self.icell_cycles.append(self.cycle)
            data, meta, link = sample["icell"]
            if not self.model.expected_cells:
                self.fail("cell sent with none expected")
            else:
                cell, expected_link = self.model.expected_cells.popleft()
                if link != expected_link:
                    self.fail(f"cell sent on link {link}, expected {expected_link}")
                if cell.poison_expected:
                    self.check_poisoned(data, meta, cell)
                else:
                    if data != cell.data:
                        self.fail(f"cell data differs for VOQ {cell.meta['voq']}")
                    if meta != cell.meta:
                        self.fail(f"cell descriptor differs: {meta} != {cell.meta}")
        if "walked_buffer" in sample:
            self.walk_reports.append(sample["walked_buffer"])
            error = self.model.walk_reported(sample["walked_buffer"], sample["walked_eop"])
            if error:
                self.fail(error)
        if "qevt" in sample:
            event = sample["qevt"]
            if not self.model.expected_events:
                self.fail("enqueue event with no enqueue")
            else:
                expected = self.model.expected_events.popleft()
                for name, value in expected.items():
                    if value is not None and event[name] != value:
                        self.fail(f"enqueue event {name} = {event[name]}, expected {value}")
                key = queue_of(event["mcast"], event["voq"])
                self.seen[key] = self.seen.get(key, 0) + 1
                self.qevt_log.append((self.cycle, key, event["enqueued"], event["ahead"]))
        if sample["deq_flushed"]:
            self.flushed_cycles.append(self.cycle)
        if "head" in sample:
            mcast, voq, units, group, number = sample["head"]
            key = queue_of(mcast, voq)
            expected = self.model.expected_heads.get(key)
            if not expected:
                self.fail(f"head announcement for {key} with none expected")
            else:
                want_units, want_group, want_number = expected.popleft()
                if units != want_units or (mcast and group != want_group) or number != want_number:
                    self.fail(f"head of {key}: units {units} group {group} number {number}, "
                              f"expected {want_units} {want_group} {want_number}")
            self.seen_heads[key] = self.seen_heads.get(key, 0) + 1
            self.head_log.append((self.cycle, key, number))
        if "adm" in sample:
            self.adm_answers.append(sample["adm"])
        self.level_log.append((self.cycle, sample["free_low"], sample["free_spare"]))
        for bit in range(4):
            if sample["events"] >> bit & 1:
                self.events_seen[bit] += 1
        if "rdata" in sample and self.reg_request is not None:
            self.reg_result = sample["rdata"]
            self.reg_request = None

    # Drive inputs for the next clock edge
    def drive(self, sample):
        dut = self.dut
        self.model.cycle = self.cycle
        dut.enq_valid.value = 0
        dut.deq_valid.value = 0
        dut.adm_query_valid.value = 0
        dut.inject_arm.value = 0
        if self.inject_request is not None:
            target, double = self.inject_request
            dut.inject_arm.value = 1
            dut.inject_target.value = target
            dut.inject_double.value = int(double)
            self.inject_request = None
        # The dequeue goes first, so a flush leaves a cell enqueued in the same cycle
        if self.deq_generator is not None and not self.deq_source:
            self.deq_generator(self)
        if self.deq_source:
            if sample["deq_ready"]:
                command = self.deq_source[0]
                if command is None:
                    self.deq_source.popleft()
                elif self.can_issue(command):
                    self.deq_source.popleft()
                    op, mcast, voq, link, *walk_fields = command
                    walk, by_buffer, buffer = walk_fields or (0, 0, 0)
                    dut.deq_valid.value = 1
                    dut.deq_op.value = op
                    dut.deq_mcast.value = mcast
                    dut.deq_voq.value = voq
                    dut.deq_link.value = link
                    dut.deq_walk.value = walk
                    dut.deq_by_buffer.value = by_buffer
                    dut.deq_buffer.value = buffer
                    key = queue_of(mcast, voq)
                    self.command_log.append((self.cycle, op, key, self.model.queue(key).enqueued))
                    if op == DEQ_FLUSH:
                        self.consumed[key] = self.driven.get(key, 0)
                    elif walk or not by_buffer:
                        self.consumed[key] = self.consumed.get(key, 0) + 1
                    self.model.dequeue(op, mcast, voq, link, walk, by_buffer, buffer)
            else:
                self.deq_stall_cycles += 1
        if self.enq_generator is not None and not self.enq_source:
            self.enq_generator(self)
        if self.enq_source:
            if sample["enq_ready"]:
                cell = self.enq_source.popleft()
                if cell is not None:
                    dut.enq_valid.value = 1
                    dut.enq_data.value = cell.data
                    dut.enq_meta.value = pack_meta(cell.meta)
                    self.enq_cycles.append(self.cycle)
                    self.model.enqueue(cell)
                    key = queue_of(cell.meta["mcast"], cell.meta["voq"])
                    self.driven[key] = self.driven.get(key, 0) + 1
            else:
                self.enq_stall_cycles += 1
        if self.adm_queries:
            mcast, voq = self.adm_queries.popleft()
            dut.adm_query_valid.value = 1
            dut.adm_query_mcast.value = mcast
            dut.adm_query_voq.value = voq
        if self.reg_request is not None:
            write, addr, value = self.reg_request
            dut.regs_req.value = 0 if sample["regs_ack"] else 1
            dut.regs_write.value = write
            dut.regs_addr.value = addr
            dut.regs_wdata.value = value
        else:
            dut.regs_req.value = 0

    def can_issue(self, command):
        """A send or free is issued only for a cell whose enqueue event was seen."""
        op, mcast, voq, _, *walk_fields = command
        if op == DEQ_FLUSH or (walk_fields and walk_fields[1] and not walk_fields[0]):
            return True
        return self.available(queue_of(mcast, voq)) > 0

    def available(self, key):
        """Cells of a queue whose enqueue event was seen and that no command took yet."""
        return self.seen.get(key, 0) - self.consumed.get(key, 0)

    async def reset(self):
        """Pulse rst_n in the middle of whatever runs and start the model afresh."""
        dut = self.dut
        self.enq_generator = None
        self.deq_generator = None
        self.enq_source.clear()
        self.deq_source.clear()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await self.wait_cycles(3)
        self.model = IbufModel()
        self.driven.clear()
        self.seen.clear()
        self.consumed.clear()
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # Helpers for tests
    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def register(self, addr, value=None):
        self.reg_result = None
        self.reg_request = (0 if value is None else 1, addr, value or 0)
        while self.reg_request is not None:
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        return self.reg_result

    async def drain(self, limit=20_000):
        """Wait until every queued stimulus went out and the model expects nothing more."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (not self.enq_source and not self.deq_source and not self.model.expected_cells
                    and not self.model.expected_events
                    and all(not heads for heads in self.model.expected_heads.values())):
                break
        await self.wait_cycles(40)

    def make_cell(self, mcast, voq, sop, eop, length, pkt_units=0, mc_group=0, tclass=0):
        data = self.rng.getrandbits(2048) & ((1 << (8 * length)) - 1)
        meta = {
            "mcast": mcast, "voq": voq, "dest": self.rng.getrandbits(8),
            "mc_group": mc_group if mcast else 0, "port": self.rng.getrandbits(5),
            "tclass": tclass, "sop": sop, "eop": eop, "poison": 0, "length": length,
            "offset2": 0, "offset3": 0, "crc32": self.rng.getrandbits(32),
            "pkt_units": pkt_units if eop else 0,
        }
        return Cell(data=data, meta=meta)

    def make_packet(self, mcast, voq, cells, mc_group=0):
        """Cells of one packet, full 256-byte cells and a random last cell."""
        lengths = [256] * (cells - 1) + [self.rng.randint(1, 256)]
        units = sum((length + 63) // 64 for length in lengths)
        tclass = voq & 7 if mcast else 0
        return [self.make_cell(mcast, voq, int(i == 0), int(i == cells - 1), length,
                               pkt_units=units, mc_group=mc_group, tclass=tclass)
                for i, length in enumerate(lengths)]

    def check_clean(self):
        leftover = {key: len(heads) for key, heads in self.model.expected_heads.items() if heads}
        if self.model.expected_cells:
            self.fail(f"{len(self.model.expected_cells)} cells never sent")
        if self.model.expected_events:
            self.fail(f"{len(self.model.expected_events)} enqueue events missing")
        if leftover:
            self.fail(f"head announcements missing: {leftover}")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    @staticmethod
    def send(mcast, voq, link=0):
        return (DEQ_SEND, mcast, voq, link)

    @staticmethod
    def walk(tclass, buffer=None, link=0, free=False):
        """Walk a multicast queue, and send or free an earlier walked buffer with it."""
        op = DEQ_FREE if free else DEQ_SEND
        return (op, 1, tclass, link, 1, int(buffer is not None), buffer or 0)

    @staticmethod
    def by_buffer(tclass, buffer, link=0, free=False):
        """Send or free a walked buffer, leaving the queue alone."""
        return (DEQ_FREE if free else DEQ_SEND, 1, tclass, link, 0, 1, buffer)

    @staticmethod
    def free(mcast, voq):
        return (DEQ_FREE, mcast, voq, 0)

    @staticmethod
    def flush(mcast, voq):
        return (DEQ_FLUSH, mcast, voq, 0)

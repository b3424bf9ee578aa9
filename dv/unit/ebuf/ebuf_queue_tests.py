"""Egress output queue tests: every queue pops in the order it was filled."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLASSES = 8
MAX_CELLS = 36


class QueueEnv:
    """Drive the queue, keep one FIFO per (port, class) and check each pop against it."""

    def __init__(self, dut, name):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(name)
        self.full = int(dut.FULL_SIZE.value) == 1
        self.ports = 32 if self.full else 4
        self.buffers = 6144 if self.full else 2048
        self.free = deque(self.rng.sample(range(self.buffers), self.buffers))
        self.returning = []
        self.fifos = {}
        self.cycle = 0
        self.enqueued = 0
        self.popped = 0
        self.fired = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.enqueue_valid.value = 0
        dut.pop_enable.value = 0
        dut.class_weight.value = self.rng.getrandbits(32)
        dut.port_threshold.value = (1 << 13) - 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def offer(self, queues, enqueue_rate):
        """Drive one enqueue into one of queues at the given rate, if a buffer is free."""
        dut = self.dut
        dut.enqueue_valid.value = 0
        if not self.free or self.rng.random() >= enqueue_rate:
            return
        port, tclass = self.rng.choice(queues)
        head = self.free.popleft()
        cells = self.rng.randint(1, MAX_CELLS)
        source = self.rng.getrandbits(8)
        dut.enqueue_valid.value = 1
        dut.enqueue_head.value = head
        dut.enqueue_cells.value = cells
        dut.enqueue_source.value = source
        dut.enqueue_tclass.value = tclass
        dut.enqueue_port.value = port
        self.fifos.setdefault((port, tclass), deque()).append((head, cells, source))
        self.enqueued += 1

    def check_pop(self):
        """Compare a popped descriptor with the oldest packet of its queue."""
        dut = self.dut
        port = int(dut.popped_port.value)
        tclass = int(dut.popped_tclass.value)
        got = (int(dut.popped_head.value), int(dut.popped_cells.value),
               int(dut.popped_source.value))
        fifo = self.fifos.get((port, tclass))
        assert fifo, f"cycle {self.cycle}: pop from empty queue port {port} class {tclass}"
        want = fifo.popleft()
        assert got == want, (f"cycle {self.cycle}: queue port {port} class {tclass} popped "
                             f"(head, cells, source) {got}, expected {want}")
        self.popped += 1
        self.returning.append((self.cycle + self.rng.randint(1, 24), got[0]))

    async def step(self, queues, enqueue_rate, pop_rate):
        """Run one cycle: drive at the falling edge, check at the rising edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.offer(queues, enqueue_rate)
        dut.pop_enable.value = int(self.rng.random() < pop_rate)
        await ReadOnly()
        self.fired += int(dut.pick_fire.value)
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.cycle += 1
        if int(dut.popped_valid.value):
            self.check_pop()
        ready = [head for when, head in self.returning if when <= self.cycle]
        self.returning = [(when, head) for when, head in self.returning if when > self.cycle]
        self.free.extend(ready)

    async def phase(self, label, queues, cycles, enqueue_rate, pop_rate):
        start_in, start_out = self.enqueued, self.popped
        for _ in range(cycles):
            await self.step(queues, enqueue_rate, pop_rate)
        held = sum(len(fifo) for fifo in self.fifos.values())
        self.log.info("%s: %d enqueued, %d popped, %d held", label, self.enqueued - start_in,
                      self.popped - start_out, held)

    async def drain(self):
        """Pop everything that is left and check that nothing stays queued."""
        for _ in range(self.buffers + 16):
            await self.step([], 0.0, 1.0)
            if self.popped == self.enqueued:
                break
        for _ in range(4):
            await self.step([], 0.0, 1.0)
        held = sum(len(fifo) for fifo in self.fifos.values())
        assert held == 0, f"{held} packets never left their queues"
        assert self.fired == self.popped, f"{self.fired} picks but {self.popped} pops"
        self.log.info("drained: %d packets in and out", self.popped)

    def all_queues(self):
        return [(port, tclass) for port in range(self.ports) for tclass in range(CLASSES)]


@cocotb.test()
async def one_queue_back_to_back(dut):
    """One queue fed and popped every cycle, so each pop meets the enqueue before it."""
    env = QueueEnv(dut, "one-queue-back-to-back")
    await env.start()
    await env.phase("full rate", [(1, 3)], 2000, 1.0, 1.0)
    await env.phase("pop gaps", [(1, 3)], 2000, 1.0, 0.7)
    await env.phase("enqueue gaps", [(1, 3)], 2000, 0.6, 1.0)
    await env.drain()


@cocotb.test()
async def shallow_queues_on_one_port(dut):
    """Two or three classes of one port, kept one to three packets deep."""
    env = QueueEnv(dut, "shallow-queues-on-one-port")
    await env.start()
    await env.phase("two classes", [(0, 0), (0, 5)], 3000, 0.5, 0.9)
    await env.phase("three classes", [(2, 1), (2, 2), (2, 7)], 3000, 0.7, 0.8)
    await env.drain()


@cocotb.test()
async def fill_and_drain(dut):
    """Deep queues built with the output stopped, then drained while more arrive."""
    env = QueueEnv(dut, "fill-and-drain")
    await env.start()
    queues = env.all_queues()
    few = env.rng.sample(queues, 3)
    for round_index in range(3):
        await env.phase(f"fill {round_index}", few, 400, 1.0, 0.0)
        await env.phase(f"drain {round_index}", few, 600, 0.3, 1.0)
    await env.phase("uniform", queues, 4000, 0.8, 0.8)
    await env.drain()

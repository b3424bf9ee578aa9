"""Backlogged flow list tests: each list gives up its flows in the order they were appended."""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

BANKS = 8
CLASSES = 8
FLOW_W = 11
LIST_FIELD_W = 8
WATCHDOG_CYCLES = 200_000

# A picked list is not picked again in the next two cycles, while its new head is read
REPICK_GAP = 2


class ListEnv:
    """Drive appends and credit, keep one FIFO per list and check every pick against it."""

    def __init__(self, dut, name):
        self.dut = dut
        self.log = dut._log
        self.name = name
        self.rng = random.Random(name)
        self.full = int(dut.FULL_SIZE.value) == 1
        self.ports = 32 if self.full else 4
        self.lists = self.ports * CLASSES
        self.flows = 2048 if self.full else 128
        self.fifos = [deque() for _ in range(self.lists)]
        self.free = deque(self.rng.sample(range(self.flows), self.flows))
        self.returning = []
        self.recent = deque(maxlen=REPICK_GAP)
        self.history = deque([None] * (REPICK_GAP + 1), maxlen=REPICK_GAP + 1)
        self.fired_port = None
        self.fired_from = set()
        self.exact = True
        self.cycle = 0
        self.picks = 0
        self.events = Counter()
        self.pick = None
        self.appended = set()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.lane_push.value = 0
        dut.lane_flow.value = 0
        dut.lane_list.value = 0
        dut.reappend.value = 0
        dut.reappend_flow.value = 0
        dut.reappend_list.value = 0
        dut.credit.value = 0
        dut.class_weight.value = self.rng.getrandbits(32)
        dut.fire_enable.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.observe()

    def backlog(self, number):
        return len(self.fifos[number])

    def take_flow(self):
        assert self.free, "no free flow left"
        return self.free.popleft()

    def observe(self):
        """Check the pick shown in this cycle against the oldest flow of its list."""
        dut = self.dut
        self.pick = None
        for flow in self.returning:
            self.free.append(flow)
        self.returning = []
        if not int(dut.pick_valid.value):
            assert self.fired_port is None, (
                f"{self.name} cycle {self.cycle}: fired last cycle but no pick shown")
            self.recent.append(None)
            self.history.append(None)
            return
        number = int(dut.pick_list.value)
        flow = int(dut.pick_flow.value)
        assert self.fired_port is not None, (
            f"{self.name} cycle {self.cycle}: pick of list {number} without a fire")
        assert number // CLASSES == self.fired_port, (
            f"{self.name} cycle {self.cycle}: list {number} picked for port {self.fired_port}")
        assert number in self.fired_from, (
            f"{self.name} cycle {self.cycle}: list {number} was not eligible when it fired")
        fifo = self.fifos[number]
        assert fifo, f"{self.name} cycle {self.cycle}: pick from empty list {number}"
        want = fifo.popleft()
        assert flow == want, (
            f"{self.name} cycle {self.cycle}: list {number} gave flow {flow}, expected {want}")
        if number in self.appended:
            self.events["append in the fire cycle"] += 1
        if self.history[0] == number:
            self.events["repick at the minimum gap"] += 1
        if not fifo:
            self.events["popped to empty"] += 1
        self.recent.append(number)
        self.history.append(number)
        self.returning.append(flow)
        self.picks += 1
        self.pick = (number, flow, len(fifo))

    def eligible(self, credit):
        """Lists that may fire in this cycle: backlogged, not recently picked, with port credit."""
        return {number for number in range(self.lists)
                if self.fifos[number] and number not in self.recent
                and credit >> (number // CLASSES) & 1}

    async def step(self, appends=(), lanes=(), credit=None, fire_enable=1):
        """Drive one cycle of appends and credit, check the fire and move to the next cycle.

        appends holds at most one (list, flow) for the reappend input, lanes up to one
        (list, flow) per bank. Lane entries join their list in the model at once, ahead of the
        design, so once lanes are used a fire is only checked to come from an eligible list.
        """
        dut = self.dut
        if credit is None:
            credit = (1 << self.ports) - 1
        eligible = self.eligible(credit)
        dut.credit.value = credit
        dut.fire_enable.value = fire_enable
        dut.reappend.value = 0
        assert len(appends) <= 1, "one reappend a cycle"
        self.appended = {number for number, _ in appends}
        for number, flow in appends:
            if not self.fifos[number] and self.pick and self.pick[0] == number:
                self.events["append at pop to empty"] += 1
            if not self.fifos[number]:
                self.events["append to empty"] += 1
            dut.reappend.value = 1
            dut.reappend_flow.value = flow
            dut.reappend_list.value = number
            self.fifos[number].append(flow)
        push = 0
        lane_flow = 0
        lane_list = 0
        for number, flow in lanes:
            bank = number % BANKS
            assert not push >> bank & 1, "two lane entries in one bank"
            push |= 1 << bank
            lane_flow |= flow << (FLOW_W * bank)
            lane_list |= number << (LIST_FIELD_W * bank)
            self.fifos[number].append(flow)
            self.exact = False
        dut.lane_push.value = push
        dut.lane_flow.value = lane_flow
        dut.lane_list.value = lane_list

        await ReadOnly()
        consume = int(dut.consume.value)
        if self.exact:
            expect = bool(fire_enable and eligible)
            assert consume == expect, (
                f"{self.name} cycle {self.cycle}: fire {consume}, expected {int(expect)} with "
                f"eligible lists {sorted(eligible)}")
        else:
            assert not consume or (fire_enable and eligible), (
                f"{self.name} cycle {self.cycle}: fire with no eligible list")
        self.fired_port = int(dut.consume_port.value) if consume else None
        self.fired_from = eligible
        if consume:
            assert credit >> self.fired_port & 1, (
                f"{self.name} cycle {self.cycle}: fire on port {self.fired_port} without credit")
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "watchdog: test hung"
        self.observe()
        return consume

    async def drain(self):
        """Grant until every list is empty, then check that no pick follows."""
        while any(self.fifos):
            await self.step()
        for _ in range(8):
            consume = await self.step()
            assert not consume, f"{self.name} cycle {self.cycle}: fire with every list empty"
        self.log.info("%s: %d picks in %d cycles, events %s", self.name, self.picks, self.cycle,
                      dict(self.events))


async def setup(dut, name):
    env = ListEnv(dut, name)
    await env.start()
    dut._log.info("%s: %d ports, %d lists, %d flows", name, env.ports, env.lists, env.flows)
    return env


@cocotb.test()
async def same_list_back_to_back(dut):
    """One list granted as often as it may be, while it is appended to every cycle."""
    env = await setup(dut, "same-list")
    number = 3
    credit = 1
    fire_cycles = []
    for _ in range(40):
        if await env.step(appends=[(number, env.take_flow())], credit=credit):
            fire_cycles.append(env.cycle)
    while env.backlog(number):
        if await env.step(credit=credit):
            fire_cycles.append(env.cycle)
    await env.drain()
    gaps = Counter(later - earlier for earlier, later in zip(fire_cycles, fire_cycles[1:]))
    dut._log.info("same-list: %d fires, gaps in cycles %s", len(fire_cycles), dict(gaps))
    assert len(fire_cycles) == 40, "same-list: not every flow was granted"
    assert gaps == Counter({REPICK_GAP + 1: 39}), "same-list: list not granted at every chance"


@cocotb.test()
async def append_at_pop_to_empty(dut):
    """A flow appended to a list in the cycle its last flow pops becomes its only flow."""
    env = await setup(dut, "pop-to-empty")
    number = 13
    port_credit = 1 << (number // CLASSES)
    for round_index in range(24):
        await env.step(appends=[(number, env.take_flow())], credit=0)
        # Wait for the pick of the last flow and append in the cycle it shows
        while not (env.pick and env.pick[0] == number and env.pick[2] == 0):
            await env.step(credit=port_credit)
        await env.step(appends=[(number, env.take_flow())], credit=port_credit)
        # Let the appended flow be picked too, sometimes with another append at once
        while env.backlog(number):
            extra = [(number, env.take_flow())] if env.rng.random() < 0.3 else []
            await env.step(appends=extra, credit=port_credit)
        dut._log.info("pop-to-empty: round %d at cycle %d", round_index, env.cycle)
    await env.drain()
    assert env.events["append at pop to empty"] >= 24, "no append at a pop to empty"


@cocotb.test()
async def append_to_empty_and_pick(dut):
    """A flow appended to an empty list with credit fires in the next cycle."""
    env = await setup(dut, "append-to-empty")
    for round_index in range(64):
        number = env.rng.randrange(env.lists)
        credit = 1 << (number // CLASSES)
        await env.step(appends=[(number, env.take_flow())], credit=credit)
        fired = await env.step(credit=credit)
        assert fired, f"append-to-empty: list {number} did not fire at once"
        assert env.pick and env.pick[0] == number, "append-to-empty: wrong list picked"
        await env.step(credit=credit)
        if round_index % 16 == 15:
            dut._log.info("append-to-empty: %d rounds", round_index + 1)
    await env.drain()


@cocotb.test()
async def append_in_fire_cycle(dut):
    """A flow appended to a one-flow list in the cycle that list fires links behind the head."""
    env = await setup(dut, "append-in-fire")
    for round_index in range(48):
        number = env.rng.randrange(env.lists)
        credit = 1 << (number // CLASSES)
        await env.step(appends=[(number, env.take_flow())], credit=0)
        for _ in range(REPICK_GAP + env.rng.randrange(3)):
            await env.step(credit=0)
        # The list is the only one with credit, so it fires in this cycle
        assert env.eligible(credit) == {number}
        fired = await env.step(appends=[(number, env.take_flow())], credit=credit)
        assert fired, f"append-in-fire: list {number} did not fire"
        while env.backlog(number):
            await env.step(credit=credit)
        if round_index % 16 == 15:
            dut._log.info("append-in-fire: %d rounds", round_index + 1)
    await env.drain()


@cocotb.test()
async def random_appends_and_credit(dut):
    """Random appends crowded on a few lists under random credit and fire enable."""
    env = await setup(dut, "random-crowded")
    cycles = 6000 if env.full else 12000
    hot = env.rng.sample(range(env.lists), 6)
    for cycle in range(cycles):
        appends = []
        if env.free and env.rng.random() < 0.7:
            if env.rng.random() < 0.8:
                number = env.rng.choice(hot)
            else:
                number = env.rng.randrange(env.lists)
            appends = [(number, env.take_flow())]
        credit = env.rng.getrandbits(env.ports) | env.rng.getrandbits(env.ports)
        await env.step(appends=appends, credit=credit, fire_enable=int(env.rng.random() < 0.9))
        if cycle % 2000 == 1999:
            dut._log.info("random-crowded: cycle %d of %d, %d picks", cycle + 1, cycles,
                          env.picks)
    await env.drain()
    for event in ("repick at the minimum gap", "popped to empty", "append at pop to empty",
                  "append to empty", "append in the fire cycle"):
        assert env.events[event] > 0, f"random-crowded: no {event}"


@cocotb.test()
async def lanes_in_order(dut):
    """Flows from the lane FIFOs, each list fed by one bank, leave in the order pushed."""
    env = await setup(dut, "lanes")
    cycles = 4000
    for cycle in range(cycles):
        lanes = []
        if int(dut.lane_room.value) and env.rng.random() < 0.5:
            for bank in env.rng.sample(range(BANKS), env.rng.randint(1, BANKS)):
                if not env.free:
                    break
                number = bank + BANKS * env.rng.randrange(env.lists // BANKS)
                lanes.append((number, env.take_flow()))
        # Hold credit back so the lists grow several flows deep
        credit = (env.rng.getrandbits(env.ports) & env.rng.getrandbits(env.ports)
                  & env.rng.getrandbits(env.ports))
        await env.step(lanes=lanes, credit=credit)
        if cycle % 1000 == 999:
            dut._log.info("lanes: cycle %d of %d, %d picks", cycle + 1, cycles, env.picks)
    await env.drain()

"""Spray unit tests: link choice, slot reservation, link loss and cell numbering."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from spray_model import (ADAPTERS, LINKS, LOOPBACK_LINK, SprayModel, pack_meta, unpack_header)

ADAPTER_ID = 3
SESSION = 0x35
DROPPED_LINK_DOWN = 0x002
DATA_CELLS = 0x000
MC_BUCKET = 0x1000
BUCKETS = 64


class SprayBench:
    def __init__(self, dut, rng, mesh=False):
        self.dut = dut
        self.rng = rng
        self.model = SprayModel(ADAPTER_ID, mesh)
        self.mesh = mesh
        self.cycle = 0
        self.pick_rate = 0.8
        self.release_rate = 1.0
        self.dests = list(range(ADAPTERS))
        self.link_queue = [0] * LINKS
        self.pending_cells = {}
        self.in_b = None
        self.expect_out = None
        self.expect_dest_ok = 0
        self.expect_link_ok = 0
        self.seen_dest_ok = 0
        self.choices = {}
        self.drops = 0
        self.sent = 0
        self.loop_cells = deque()
        self.loop_seen = []
        self.pending = {}
        self.status_rate = 0.0
        self.status_cell = None
        self.status_dests = list(range(ADAPTERS))
        self.ctrl_busy = [0] * LINKS
        self.ctrl_last = [-1] * ADAPTERS
        self.ctrl_choices = {}
        self.expect_ctrl = None
        self.ctrl_sent = 0
        self.ctrl_dropped = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.adapter_id.value = ADAPTER_ID
        dut.mesh_mode.value = int(self.mesh)
        dut.active_links.value = (1 << 24) - 1
        dut.session.value = SESSION
        for name in ("pick_valid", "pick_mcast", "pick_dest", "pick_mc_link", "icell_valid",
                     "icell_data", "icell_meta", "icell_link", "status_valid", "status_header",
                     "status_payload", "slot_release", "link_up", "link_mask", "reg_req",
                     "reg_write", "reg_addr", "reg_wdata"):
            getattr(dut, name).value = 0
        dut.ctrl_ready.value = (1 << 24) - 1
        dut.loop_ready.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def set_masks(self, masks):
        self.model.mask = list(masks) + [0] * (256 - len(masks))
        value = 0
        for dest, mask in enumerate(masks):
            value |= mask << (24 * dest)
        self.dut.link_mask.value = value

    def replace_masks(self, masks):
        """Replace every row at the start of the next cycle, as a reachability cell does."""
        self.pending["link_mask"] = list(masks)

    def set_up(self, up):
        self.pending["link_up"] = up

    def set_active(self, active):
        self.pending["active_links"] = active

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def step(self):
        dut = self.dut
        model = self.model
        await FallingEdge(dut.clk)

        # Apply link state changes from this cycle on
        for name, value in self.pending.items():
            if name == "link_mask":
                self.set_masks(value)
                continue
            getattr(dut, name).value = value
            if name == "link_up":
                model.up = value
            else:
                model.active = value & ((1 << LINKS) - 1)
        self.pending = {}

        # Check registered outputs against the end of the last cycle
        dest_ok = int(dut.dest_ok.value)
        link_ok = int(dut.link_ok.value)
        if not self.mesh:
            assert dest_ok == self.expect_dest_ok, (
                f"cycle {self.cycle}: dest_ok {dest_ok:x} expected {self.expect_dest_ok:x}")
        assert link_ok == self.expect_link_ok, (
            f"cycle {self.cycle}: link_ok {link_ok:x} expected {self.expect_link_ok:x}")
        data_valid = int(dut.data_valid.value)
        if self.expect_out is None:
            assert data_valid == 0, f"cycle {self.cycle}: unexpected cell on {data_valid:x}"
        else:
            link, fields = self.expect_out
            assert data_valid == 1 << link, f"cycle {self.cycle}: cell on {data_valid:x}, not {link}"
            header = unpack_header(int(dut.data_header.value))
            for name, value in fields.items():
                assert header[name] == value, f"cycle {self.cycle}: {name} {header[name]} != {value}"
            self.link_queue[link] += 1
            self.sent += 1
        # A link keeps ctrl_ready high in the cycle it is handed a control cell
        ctrl_valid = int(dut.ctrl_valid.value)
        ctrl_ready = sum(1 << l for l in range(LINKS) if not self.ctrl_busy[l])
        dut.ctrl_ready.value = ctrl_ready | (((1 << 24) - 1) ^ ((1 << LINKS) - 1))
        for link in range(LINKS):
            if self.ctrl_busy[link]:
                self.ctrl_busy[link] -= 1
        if self.expect_ctrl is None:
            assert ctrl_valid == 0, f"cycle {self.cycle}: unexpected control cell on {ctrl_valid:x}"
        else:
            link, header = self.expect_ctrl
            assert ctrl_valid == 1 << link, (
                f"cycle {self.cycle}: control cell on {ctrl_valid:x}, model link {link}")
            assert int(dut.ctrl_header.value) == header
            self.ctrl_busy[link] = 6
            self.ctrl_sent += 1
        if self.status_cell is None and self.rng.random() < self.status_rate:
            dest = self.rng.choice(self.status_dests)
            self.status_cell = (dest, (3 << 125) | (ADAPTER_ID << 117) | (dest << 104)
                                | self.rng.getrandbits(64))
        dut.status_valid.value = int(self.status_cell is not None)
        if self.status_cell:
            dut.status_header.value = self.status_cell[1]
        if int(dut.loop_valid.value) and int(dut.loop_ready.value):
            self.loop_seen.append(unpack_header(int(dut.loop_header.value)))

        # Release slots of cells the links hold, draining at once on a down link
        release = 0
        for link in range(LINKS):
            if self.link_queue[link] and (not (model.up >> link) & 1
                                          or self.rng.random() < self.release_rate):
                release |= 1 << link
                self.link_queue[link] -= 1
                if not (model.up >> link) & 1:
                    self.drops += 1
        dut.slot_release.value = release

        # Pick toward a destination seen eligible one cycle ago
        pick_dest = None
        candidates = [d for d in self.dests if (self.seen_dest_ok >> d) & 1]
        if self.mesh and ADAPTER_ID in self.dests and model.count and self.rng.random() < 0.3:
            candidates.append(ADAPTER_ID)
        if candidates and self.rng.random() < self.pick_rate:
            pick_dest = self.rng.choice(candidates)
        self.seen_dest_ok = dest_ok
        dut.pick_valid.value = int(pick_dest is not None)
        dut.pick_dest.value = pick_dest or 0

        # Deliver the cell picked two cycles ago
        cell = self.pending_cells.pop(self.cycle, None)
        if cell:
            dest, tclass, link = cell
            dut.icell_valid.value = 1
            dut.icell_link.value = link
            dut.icell_meta.value = pack_meta(dest=dest, tclass=tclass, sop=1, eop=1, length=64,
                                             port=dest % 32, crc32=dest * 977 + tclass)
            dut.icell_data.value = self.rng.getrandbits(512)
        else:
            dut.icell_valid.value = 0

        await ReadOnly()

        # Compare the same-cycle answer with the model before counting the reservation
        counts = list(model.count)
        if pick_dest is not None:
            want = model.choose(pick_dest)
            got = int(dut.pick_link.value)
            assert got == want, f"cycle {self.cycle}: pick to {pick_dest} got {got}, model {want}"
            if got != LOOPBACK_LINK:
                assert counts[got] < 4, f"cycle {self.cycle}: link {got} had no free slot"
                counts[got] += 1
            self.choices[(pick_dest, got)] = self.choices.get((pick_dest, got), 0) + 1
            self.pending_cells[self.cycle + 2] = (pick_dest, self.rng.randrange(8), got)

        # The cell in stage B is handed over or dropped on its link's state now
        self.expect_out = None
        if self.in_b:
            dest, tclass, link = self.in_b
            fields = {"cell_type": 1, "source": ADAPTER_ID, "dest": dest, "tclass": tclass,
                      "seq": model.next_seq(dest, tclass), "epoch": SESSION & 1, "length": 64,
                      "port": dest % 32}
            if link == LOOPBACK_LINK:
                self.loop_cells.append(fields)
            elif (model.up >> link) & 1:
                self.expect_out = (link, fields)
            else:
                counts[link] -= 1
                self.drops += 1
        self.in_b = cell

        # The control cell goes to the least occupied eligible link other than the data lane's,
        # rotating among equals from the last link of its destination
        self.expect_ctrl = None
        if self.status_cell:
            dest, header = self.status_cell
            routable = model.mask[dest] & model.link_set()
            eligible = routable & ctrl_ready & ~ctrl_valid
            if self.expect_out:
                eligible &= ~(1 << self.expect_out[0])
            ready = int(dut.status_ready.value)
            if eligible:
                links = [l for l in range(LINKS) if (eligible >> l) & 1]
                level = min(model.count[l] for l in links)
                least = [l for l in links if model.count[l] == level]
                above = [l for l in least if l > self.ctrl_last[dest]]
                link = (above or least)[0]
                self.ctrl_last[dest] = link
                self.ctrl_choices[(dest, link)] = self.ctrl_choices.get((dest, link), 0) + 1
                self.expect_ctrl = (link, header)
                assert ready, f"cycle {self.cycle}: status cell not taken"
                self.status_cell = None
            elif not routable:
                assert ready, f"cycle {self.cycle}: unroutable status cell not dropped"
                self.ctrl_dropped += 1
                self.status_cell = None
            else:
                assert not ready, f"cycle {self.cycle}: status cell taken with no free link"

        for link in range(LINKS):
            if (release >> link) & 1:
                counts[link] -= 1
        model.count = counts
        self.expect_dest_ok, self.expect_link_ok = model.dest_ok(counts)
        self.cycle += 1

    async def register_access(self, address, write, value=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.pick_valid.value = 0
        dut.icell_valid.value = 0
        dut.reg_req.value = 1
        dut.reg_write.value = int(write)
        dut.reg_addr.value = address
        if write:
            dut.reg_wdata.value = value
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.reg_ack.value):
                data = None if write else int(dut.reg_rdata.value)
                break
        await FallingEdge(dut.clk)
        dut.reg_req.value = 0
        dut.reg_write.value = 0
        return data

    async def read_register(self, address):
        return await self.register_access(address, False)

    async def write_register(self, address, value):
        await self.register_access(address, True, value)


@cocotb.test()
async def test_round_robin_balance(dut):
    """With free slots every destination spreads its cells evenly over its links."""
    bench = SprayBench(dut, random.Random("spray-balance"))
    await bench.start()
    bench.set_masks([(1 << LINKS) - 1] * ADAPTERS)
    bench.set_up((1 << LINKS) - 1)
    bench.status_rate = 0.5
    await bench.run(3000)
    for dest in range(ADAPTERS):
        per_link = [bench.choices.get((dest, link), 0) for link in range(LINKS)]
        dut._log.info("destination %2d: cells per link %s", dest, per_link)
        assert max(per_link) - min(per_link) <= 1, f"destination {dest} unbalanced {per_link}"
    dut._log.info("%d cells handed to links", bench.sent)


def capacity_rows(planes, own, theirs):
    """Rows of the specification's plane-capacity rule: destination d is named on
    min(own, d's links) of this adapter's working links in each plane."""
    masks = []
    for dest in range(ADAPTERS):
        mask = 0
        for plane in range(planes):
            mine = [link for link in range(plane, LINKS, planes) if (own >> link) & 1]
            count = sum(1 for link in range(plane, LINKS, planes) if (theirs[dest] >> link) & 1)
            for rank in range(min(count, len(mine))):
                mask |= 1 << mine[(rank + dest) % len(mine)]
        masks.append(mask)
    return masks


@cocotb.test()
async def test_plane_capacity_shares(dut):
    """Rows thinned by plane capacity: each destination's cells go only to its named links,
    evenly, so each plane takes its share of the named links, and a replaced row takes
    effect from the next pick."""
    planes = 2
    bench = SprayBench(dut, random.Random("spray-plane-capacity"))
    await bench.start()
    every = (1 << LINKS) - 1
    theirs = [every] * ADAPTERS
    theirs[5] = every & ~0b00000101       # two of four plane-0 links left
    theirs[9] = every & ~0b00101010       # one of four plane-1 links left
    theirs[12] = every & ~0b10101010      # no plane-1 link left
    for phase, own in enumerate((every, every & ~(1 << 4))):
        masks = capacity_rows(planes, own, theirs)
        bench.set_up(own)
        bench.replace_masks(masks)
        bench.choices = {}
        await bench.run(2000)
        for dest in range(ADAPTERS):
            per_link = [bench.choices.get((dest, link), 0) for link in range(LINKS)]
            named = [link for link in range(LINKS) if (masks[dest] >> link) & 1]
            dut._log.info("phase %d destination %2d: named %s, cells per link %s", phase, dest,
                          named, per_link)
            stray = [link for link in range(LINKS) if per_link[link] and link not in named]
            assert not stray, f"destination {dest} sent on links {stray} that do not name it"
            # Allow one skip of a link whose slots were all reserved, which the model matched
            shares = [per_link[link] for link in named]
            assert max(shares) - min(shares) <= 2, f"destination {dest} unbalanced {per_link}"
            for plane in range(planes):
                in_plane = sum(per_link[link] for link in named if link % planes == plane)
                want = sum(per_link) * sum(1 for l in named if l % planes == plane) / len(named)
                assert abs(in_plane - want) <= planes, \
                    f"destination {dest} plane {plane}: {in_plane} cells, {want:.1f} expected"
    dut._log.info("%d cells handed to links", bench.sent)


@cocotb.test()
async def test_control_plane_shares(dut):
    """Status cells for a destination left out of the top links spread evenly over the links
    that name it, so no plane takes more of them than its named links, while cells for the
    other destinations use every link."""
    planes = 4
    short_dest = 6
    bench = SprayBench(dut, random.Random("spray-control-planes"))
    await bench.start()
    every = (1 << LINKS) - 1
    named = list(range(LINKS - 2))
    masks = [every] * ADAPTERS
    masks[short_dest] = sum(1 << link for link in named)
    bench.set_masks(masks)
    bench.set_up(every)
    bench.pick_rate = 0.0
    bench.status_rate = 0.3
    bench.status_dests = [short_dest] * 5 + [d for d in range(ADAPTERS) if d != short_dest]
    await bench.run(10000)

    # Compare each plane's share with its share of the named links
    per_link = [bench.ctrl_choices.get((short_dest, link), 0) for link in range(LINKS)]
    total = sum(per_link)
    dut._log.info("status cells for destination %d by link: %s", short_dest, per_link)
    assert total > 500, f"only {total} status cells for destination {short_dest}"
    stray = [link for link in range(LINKS) if per_link[link] and link not in named]
    assert not stray, f"status cells on links {stray} that do not name the destination"
    mean = total / len(named)
    for link in named:
        assert abs(per_link[link] - mean) <= 0.1 * mean, \
            f"link {link} took {per_link[link]} status cells, {mean:.1f} expected"
    for plane in range(planes):
        in_plane = sum(per_link[link] for link in named if link % planes == plane)
        want = total * sum(1 for link in named if link % planes == plane) / len(named)
        dut._log.info("plane %d: %d status cells, %.1f expected", plane, in_plane, want)
        assert abs(in_plane - want) <= 0.05 * total, \
            f"plane {plane} took {in_plane} status cells, {want:.1f} expected"


@cocotb.test()
async def test_slots_and_link_loss(dut):
    """Slots fill and drain, links go down and return, and every pick matches the model."""
    rng = random.Random("spray-slots-and-loss")
    bench = SprayBench(dut, rng)
    await bench.start()
    masks = [rng.randrange(1, 1 << LINKS) for _ in range(ADAPTERS)]
    bench.set_masks(masks)
    up = (1 << LINKS) - 1
    bench.set_up(up)
    bench.release_rate = 0.12
    bench.status_rate = 0.4
    for round_index in range(12):
        await bench.run(rng.randrange(80, 200))
        link = rng.randrange(LINKS)
        up &= ~(1 << link)
        bench.set_up(up)
        await bench.run(2)
        dut._log.info("round %d: link %d down, link_ok %02x", round_index, link,
                      int(dut.link_ok.value))
        assert not (int(dut.link_ok.value) >> link) & 1
        await bench.run(rng.randrange(20, 80))
        if round_index % 3 == 2:
            bench.set_active(rng.randrange(1 << LINKS) | 1)
            await bench.run(50)
            bench.set_active((1 << 24) - 1)
        up = (1 << LINKS) - 1
        bench.set_up(up)
    bench.pick_rate = 0
    bench.release_rate = 1.0
    await bench.run(20)
    dropped = await bench.read_register(DROPPED_LINK_DOWN)
    sent = await bench.read_register(DATA_CELLS)
    dut._log.info("%d cells sent, %d dropped for link loss, %d control cells sent",
                  sent, dropped, bench.ctrl_sent)
    ctrl_count = await bench.read_register(0x001)
    assert ctrl_count == bench.ctrl_sent
    assert dropped == bench.drops
    assert sent == bench.sent
    assert bench.drops > 0, "no cell met a lost link"


@cocotb.test()
async def test_mesh_loopback(dut):
    """In mesh mode cells for the adapter itself take the loopback lane in sequence."""
    rng = random.Random("spray-mesh-loopback")
    bench = SprayBench(dut, rng, mesh=True)
    await bench.start()
    bench.set_masks([0 if d == ADAPTER_ID else (1 << LINKS) - 1 for d in range(ADAPTERS)])
    bench.set_up((1 << LINKS) - 1)
    await bench.run(1500)
    bench.pick_rate = 0
    await bench.run(20)
    assert bench.loop_cells, "no cell took the loopback lane"
    assert len(bench.loop_seen) == len(bench.loop_cells)
    for want, got in zip(bench.loop_cells, bench.loop_seen):
        for name, value in want.items():
            assert got[name] == value, f"loopback {name} {got[name]} != {value}"
    dut._log.info("%d loopback cells in sequence", len(bench.loop_seen))


@cocotb.test()
async def test_loopback_control_under_backpressure(dut):
    """Status cells for the adapter itself leave the stalled loopback lane whole and in order."""
    rng = random.Random("spray-loopback-control")
    bench = SprayBench(dut, rng, mesh=True)
    await bench.start()
    bench.set_masks([0 if d == ADAPTER_ID else (1 << LINKS) - 1 for d in range(ADAPTERS)])
    dut.link_up.value = (1 << LINKS) - 1
    control_mask = (1 << 512) - 1

    taken = deque()
    seen = 0
    offered = None
    stall = 0
    for cycle in range(1200):
        await FallingEdge(dut.clk)

        # Offer status cells to the adapter itself back to back
        if offered is None and cycle < 1150:
            header = ((3 << 125) | (ADAPTER_ID << 117) | (ADAPTER_ID << 104)
                      | rng.getrandbits(64))
            offered = (header, rng.getrandbits(512))
        dut.status_valid.value = int(offered is not None)
        if offered:
            dut.status_header.value = offered[0]
            dut.status_payload.value = offered[1]

        # Stall the loopback lane in runs of up to eight cycles
        if stall:
            stall -= 1
        elif cycle < 1150 and rng.random() < 0.4:
            stall = rng.randrange(1, 9)
        dut.loop_ready.value = int(stall == 0)

        await ReadOnly()

        # Every cell on the lane must be the oldest one taken, payload included
        if int(dut.loop_valid.value) and not stall:
            assert taken, f"cycle {cycle}: loopback cell with no status cell taken"
            header, payload = taken.popleft()
            assert int(dut.loop_header.value) == header, f"cycle {cycle}: loopback header differs"
            got = int(dut.loop_payload.value) & control_mask
            assert got == payload, f"cycle {cycle}: loopback payload differs"
            seen += 1
        if offered and int(dut.status_ready.value):
            taken.append(offered)
            offered = None

    dut._log.info("%d status cells looped back under a stalled lane", seen)
    assert not taken, f"{len(taken)} status cells never left the loopback lane"
    assert seen > 150


@cocotb.test()
async def test_multicast_numbering(dut):
    """Multicast packets of one class interleaved over links are numbered per (class, link)."""
    rng = random.Random("spray-multicast-numbering")
    bench = SprayBench(dut, rng)
    await bench.start()
    dut.link_up.value = (1 << LINKS) - 1

    # Packets of two classes, each class with one packet open on every link it uses
    open_packets = {}
    for tclass in (2, 6):
        for link in range(LINKS):
            open_packets[(tclass, link)] = deque(rng.randint(1, 5) for _ in range(6))
    count = {key: 0 for key in open_packets}
    index = {key: 0 for key in open_packets}
    expected = {link: deque() for link in range(LINKS)}
    seen = 0
    sent = 0
    while any(open_packets.values()):
        key = rng.choice([k for k, packets in open_packets.items() if packets])
        tclass, link = key
        cells = open_packets[key][0]
        sop, eop = index[key] == 0, index[key] == cells - 1
        await FallingEdge(dut.clk)
        dut.icell_valid.value = 1
        dut.icell_link.value = link
        dut.icell_meta.value = pack_meta(mcast=1, mc_group=0x155, tclass=tclass, sop=int(sop),
                                         eop=int(eop), length=256)
        dut.icell_data.value = rng.getrandbits(512)
        expected[link].append((tclass, (link << 11) | (count[key] << 6) | index[key], sop, eop))
        sent += 1
        index[key] += 1
        if eop:
            open_packets[key].popleft()
            count[key] = (count[key] + 1) % 32
            index[key] = 0
        seen += await take_multicast_headers(dut, expected)
    await FallingEdge(dut.clk)
    dut.icell_valid.value = 0
    for _ in range(4):
        seen += await take_multicast_headers(dut, expected)
        await FallingEdge(dut.clk)
    dut._log.info("%d multicast cells numbered over %d links", seen, LINKS)
    assert seen == sent and all(not cells for cells in expected.values())


async def take_multicast_headers(dut, expected):
    """Check the multicast header handed to a link in this cycle against the expected numbering."""
    await ReadOnly()
    data_valid = int(dut.data_valid.value)
    if not data_valid:
        return 0
    link = data_valid.bit_length() - 1
    assert data_valid == 1 << link, f"cells on several links at once: {data_valid:x}"
    header = unpack_header(int(dut.data_header.value))
    assert expected[link], f"multicast cell on link {link} with none expected"
    tclass, seq, sop, eop = expected[link].popleft()
    assert header["cell_type"] == 2 and header["dest"] == 0x155
    assert (header["tclass"], header["seq"], header["sop"], header["eop"]) == (tclass, seq, sop, eop), (
        f"link {link}: class {header['tclass']} seq {header['seq']:#06x}, expected {tclass} {seq:#06x}")
    return 1


@cocotb.test()
async def test_multicast_bucket_registers(dut):
    """MC_BUCKET reads bucket mod links after reset, keeps a written link and moves off a lost one."""
    bench = SprayBench(dut, random.Random("spray-bucket-registers"))
    await bench.start()
    every_link = (1 << LINKS) - 1
    dut.link_up.value = every_link

    # Read the reset assignment
    links = {}
    for bucket in range(BUCKETS):
        links[bucket] = await bench.read_register(MC_BUCKET + bucket)
        assert links[bucket] == bucket % LINKS, f"bucket {bucket} on link {links[bucket]} after reset"
    dut._log.info("%d buckets on bucket mod %d after reset", BUCKETS, LINKS)

    # Write a link to every fifth bucket and read it back
    for bucket in range(0, BUCKETS, 5):
        links[bucket] = (3 * bucket + 1) % LINKS
        await bench.write_register(MC_BUCKET + bucket, links[bucket])
    for bucket in range(BUCKETS):
        value = await bench.read_register(MC_BUCKET + bucket)
        assert value == links[bucket], f"bucket {bucket} reads {value}, written {links[bucket]}"
    dut._log.info("written links read back")

    # Take one link out of the set and let its buckets move
    lost = links[0]
    await FallingEdge(dut.clk)
    dut.link_up.value = every_link & ~(1 << lost)
    for _ in range(BUCKETS + 8):
        await RisingEdge(dut.clk)
    moved = 0
    for bucket in range(BUCKETS):
        value = await bench.read_register(MC_BUCKET + bucket)
        if links[bucket] == lost:
            assert value != lost and value < LINKS, f"bucket {bucket} left on link {value}"
            moved += 1
        else:
            assert value == links[bucket], f"bucket {bucket} moved from {links[bucket]} to {value}"
    dut._log.info("%d buckets moved off link %d", moved, lost)
    assert moved > 0


def spread_buckets(links, link_set, last):
    """Move every bucket outside a non-empty link set, lowest bucket first, each to the next link
    of the set after the one that took the bucket before. Return the moves and the last link."""
    moves = []
    members = [link for link in range(LINKS) if (link_set >> link) & 1]
    if not members:
        return moves, last
    for bucket in range(BUCKETS):
        if links[bucket] not in members:
            last = next((link for link in members if link > last), members[0])
            links[bucket] = last
            moves.append((bucket, last))
    return moves, last


class BucketWatch:
    """Record every change of the bucket map, at most one bucket a cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.links = self.sample()
        self.changes = []
        self.cycle = 0
        cocotb.start_soon(self.watch())

    def sample(self):
        value = int(self.dut.mc_bucket_link.value)
        return [(value >> (5 * bucket)) & 0x1F for bucket in range(BUCKETS)]

    async def watch(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.cycle += 1
            links = self.sample()
            changed = [(bucket, links[bucket]) for bucket in range(BUCKETS)
                       if links[bucket] != self.links[bucket]]
            assert len(changed) <= 1, f"cycle {self.cycle}: several buckets changed {changed}"
            self.changes += changed
            self.links = links

    def take(self):
        changes, self.changes = self.changes, []
        return changes


async def settle_buckets(bench, watch, expected, link_set, label):
    """Wait for the expected moves, then check the map and its register reads."""
    for _ in range(len(expected) + 4):
        await RisingEdge(bench.dut.clk)
    moves = watch.take()
    bench.dut._log.info("%s: %d bucket changes", label, len(moves))
    assert moves == expected, f"{label}: moves {moves}, expected {expected}"
    for bucket in range(BUCKETS):
        value = await bench.read_register(MC_BUCKET + bucket)
        assert value == watch.links[bucket], (
            f"{label}: bucket {bucket} reads {value}, output {watch.links[bucket]}")
        assert (link_set >> value) & 1, f"{label}: bucket {bucket} left on link {value}"


@cocotb.test()
async def test_multicast_buckets_leave_absent_link(dut):
    """A link that never comes up keeps none of its buckets once the other links are up."""
    bench = SprayBench(dut, random.Random("spray-bucket-absent-link"))
    await bench.start()
    watch = BucketWatch(dut)
    links = [bucket % LINKS for bucket in range(BUCKETS)]

    # Nothing moves while no link is up
    await ClockCycles(dut.clk, 40)
    assert not watch.take(), "a bucket moved with no link up"
    assert watch.links == links, "bucket map left bucket mod links with no link up"
    dut._log.info("bucket map kept with no link up")

    # Bring up every link but one
    absent = 1
    link_set = ((1 << LINKS) - 1) & ~(1 << absent)
    await FallingEdge(dut.clk)
    dut.link_up.value = link_set
    expected, _ = spread_buckets(links, link_set, 0)
    await settle_buckets(bench, watch, expected, link_set, f"link {absent} never up")


@cocotb.test()
async def test_multicast_buckets_leave_inactive_links(dut):
    """Buckets of links left out of ACTIVE_LINKS before the links come up move to the active ones."""
    bench = SprayBench(dut, random.Random("spray-bucket-inactive-links"))
    await bench.start()
    watch = BucketWatch(dut)
    links = [bucket % LINKS for bucket in range(BUCKETS)]

    # Narrow the active links while every link is down
    active = (1 << 2) | (1 << 6)
    await FallingEdge(dut.clk)
    dut.active_links.value = active
    await ClockCycles(dut.clk, 20)
    assert not watch.take(), "a bucket moved with no link up"

    # Bring up every link
    await FallingEdge(dut.clk)
    dut.link_up.value = (1 << LINKS) - 1
    expected, last = spread_buckets(links, active, 0)
    await settle_buckets(bench, watch, expected, active, "links 2 and 6 active")

    # Add a link to the set, which takes no bucket
    active |= 1 << 4
    await FallingEdge(dut.clk)
    dut.active_links.value = active
    await ClockCycles(dut.clk, 20)
    assert not watch.take(), "a bucket moved when a link joined the set"

    # Lose link 6, whose buckets spread over links 2 and 4
    active &= ~(1 << 6)
    await FallingEdge(dut.clk)
    dut.active_links.value = active
    expected, _ = spread_buckets(links, active, last)
    await settle_buckets(bench, watch, expected, active, "link 6 inactive")


@cocotb.test()
async def test_multicast_written_bucket_outside_set(dut):
    """A bucket written with a link outside the set moves like one whose link was lost."""
    bench = SprayBench(dut, random.Random("spray-bucket-written-outside"))
    await bench.start()
    every_link = (1 << LINKS) - 1
    dut.link_up.value = every_link
    watch = BucketWatch(dut)
    links = [bucket % LINKS for bucket in range(BUCKETS)]
    last = 0

    # Write links inside the set, which stay
    for bucket, link in ((3, 7), (12, 0)):
        await bench.write_register(MC_BUCKET + bucket, link)
        links[bucket] = link
    await ClockCycles(dut.clk, 10)
    assert watch.take() == [(3, 7), (12, 0)], "a written link inside the set did not stay"

    # Write links past the present links and an inactive link
    link_set = every_link & ~(1 << 5)
    await FallingEdge(dut.clk)
    dut.active_links.value = link_set
    expected, last = spread_buckets(links, link_set, last)
    await settle_buckets(bench, watch, expected, link_set, "link 5 inactive")
    for bucket, link in ((7, LINKS + 4), (9, 31), (40, 5)):
        await bench.write_register(MC_BUCKET + bucket, link)
        links[bucket] = link
        moves, last = spread_buckets(links, link_set, last)
        await settle_buckets(bench, watch, [(bucket, link)] + moves, link_set,
                             f"bucket {bucket} written with link {link}")

    # A write while no link is up stays until a link comes up
    await FallingEdge(dut.clk)
    dut.link_up.value = 0
    await bench.write_register(MC_BUCKET + 20, 6)
    links[20] = 6
    await ClockCycles(dut.clk, 20)
    assert watch.take() == [(20, 6)], "a bucket moved with no link up"
    await FallingEdge(dut.clk)
    dut.link_up.value = 1 << 3
    expected, last = spread_buckets(links, 1 << 3, last)
    await settle_buckets(bench, watch, expected, 1 << 3, "link 3 alone up")

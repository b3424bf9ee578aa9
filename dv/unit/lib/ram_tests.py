"""RAM wrapper tests against the reference model."""

import collections
import json
import os
import pathlib
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ram_model import RamModel

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "ram_points.json"
HOT_ADDRESSES = 24
MISMATCHES_SHOWN = 4

# Tile depths of the four macros, so every row boundary is a candidate address
TILE_DEPTHS = (128, 256, 2048)


def load():
    cases = json.loads(CASES.read_text())
    points = json.loads(pathlib.Path(os.environ["AFA_RAM_POINTS"]).read_text())
    return cases, points


def label(point):
    macro, rows, columns = point["mapping"]
    return (f"{point['kind']} {point['depth']}x{point['width']} {point['collision']} "
            f"({macro} {rows}x{columns}, {'/'.join(point['origin'])})")


class Stimulus:
    """Random accesses that favour row boundaries, collisions and back-to-back pairs."""

    def __init__(self, point, rng):
        self.rng = rng
        self.depth = point["depth"]
        self.width = point["width"]
        edges = {0, 1, self.depth - 2, self.depth - 1}
        for tile in TILE_DEPTHS:
            for boundary in range(tile, self.depth, tile):
                edges.update({boundary - 1, boundary})
        edges = sorted(address for address in edges if 0 <= address < self.depth)
        hot = set(rng.sample(edges, min(len(edges), HOT_ADDRESSES // 2)))
        while len(hot) < min(self.depth, HOT_ADDRESSES):
            hot.add(rng.randrange(self.depth))
        self.hot = sorted(hot)

    def address(self):
        if self.rng.random() < 0.85:
            return self.rng.choice(self.hot)
        return self.rng.randrange(self.depth)

    def data(self):
        return self.rng.getrandbits(self.width)


class Tally:
    def __init__(self):
        self.compared = 0
        self.collisions = 0
        self.after_write = 0
        self.held = 0
        self.mismatches = []


def drive_idle(dut):
    dut.read.value = 0
    dut.write.value = 0
    dut.enable.value = 0


async def run_point(dut, index, point, cycles, rng, check_hold):
    """Drive one wrapper for a number of cycles and compare rdata after every edge."""
    model = RamModel(point["kind"], point["depth"], point["width"], point["collision"])
    stimulus = Stimulus(point, rng)
    tally = Tally()
    dut.point.value = index
    drive_idle(dut)
    previous_write = None
    note = ""

    for cycle in range(cycles + 1):
        await FallingEdge(dut.clk)
        seen = int(dut.rdata.value)

        # Check the edge just taken
        expected = model.expected()
        if expected is not None:
            tally.compared += 1
            if note == "collision":
                tally.collisions += 1
            elif note == "after write":
                tally.after_write += 1
            if seen != expected:
                tally.mismatches.append(
                    f"cycle {cycle} read {note or 'plain'}: expected {expected:#x}, seen {seen:#x}")
        elif check_hold and model.held is not None:
            tally.held += 1
            if seen != model.held:
                tally.mismatches.append(
                    f"cycle {cycle} no read: held {model.held:#x}, seen {seen:#x}")
        if cycle == cycles:
            break
        note = ""

        # Pick the next access
        if point["kind"] == "1r1w":
            write = stimulus.rng.random() < 0.6
            waddr = stimulus.address()
            wdata = stimulus.data()
            read = stimulus.rng.random() < 0.6
            raddr = stimulus.address()
            choice = stimulus.rng.random()
            if read and write and choice < 0.3 and model.known(waddr):
                raddr = waddr
                note = "collision"
            elif read and previous_write is not None and choice < 0.6:
                raddr = previous_write
                note = "after write"

            # Keep collisions away from a wrapper whose rule forbids them, its checker would stop
            if point["collision"] == "NONE" and read and write and raddr == waddr:
                read = False
                note = ""
            dut.read.value = int(read)
            dut.raddr.value = raddr
            dut.write.value = int(write)
            dut.waddr.value = waddr
            dut.wdata.value = wdata
            model.step_1r1w(read, raddr, write, waddr, wdata)
            previous_write = waddr if write else None
        else:
            choice = stimulus.rng.random()
            enable = choice < 0.9
            write = choice < 0.45
            addr = stimulus.address()
            wdata = stimulus.data()
            if enable and not write and previous_write is not None \
                    and stimulus.rng.random() < 0.4:
                addr = previous_write
                note = "after write"
            dut.enable.value = int(enable)
            dut.write.value = int(write)
            dut.addr.value = addr
            dut.wdata.value = wdata
            model.step_1rw(enable, write, addr, wdata)
            previous_write = addr if enable and write else None

    drive_idle(dut)
    return tally


async def run_all(dut, test_name, check_hold):
    cases, points = load()
    seed = cases["seeds"][test_name]
    cycles = cases["cycles"][test_name]
    cocotb.start_soon(Clock(dut.clk, 2352, unit="ps").start())
    drive_idle(dut)
    dut.point.value = 0
    failed = []
    dut._log.info(f"{test_name}: {len(points)} points, {cycles} cycles each, seed {seed}")

    for index, point in enumerate(points):
        rng = random.Random(f"{seed}/{point['kind']}-{point['depth']}x{point['width']}")
        tally = await run_point(dut, index, point, cycles, rng, check_hold)
        summary = (f"point {index} {label(point)}: {tally.compared} reads compared, "
                   f"{tally.collisions} collisions, {tally.after_write} reads after a write")
        if check_hold:
            summary += f", {tally.held} held cycles"
        dut._log.info(summary)

        # A point that compared too little cannot fail, so it fails instead
        assert tally.compared >= cycles // 10, f"point {index} compared only {tally.compared} reads"
        if point["kind"] == "1r1w" and point["collision"] == "WRITE_FIRST":
            assert tally.collisions >= 5, f"point {index} met only {tally.collisions} collisions"
        assert tally.after_write >= 5, f"point {index} read after a write only {tally.after_write}"
        if check_hold:
            assert tally.held >= cycles // 20, f"point {index} checked only {tally.held} holds"

        if tally.mismatches:
            failed.append(index)
            dut._log.error(f"point {index} {label(point)}: {len(tally.mismatches)} mismatches")
            for line in tally.mismatches[:MISMATCHES_SHOWN]:
                dut._log.error(f"  {line}")

    assert not failed, f"{len(failed)} of {len(points)} points mismatched: " + ", ".join(
        label(points[index]) for index in failed)


@cocotb.test()
async def random_access(dut):
    """Every read against the model, collisions and back-to-back pairs included."""
    await run_all(dut, "random_access", check_hold=False)


@cocotb.test()
async def read_data_held(dut):
    """Read data keeps the last word read until the next read, as the behavioural form does."""
    await run_all(dut, "read_data_held", check_hold=True)


@cocotb.test()
async def held_across_write(dut):
    """A single-port write right after a read leaves the word read on rdata."""
    cases, points = load()
    seed = cases["seeds"]["held_across_write"]
    cocotb.start_soon(Clock(dut.clk, 2352, unit="ps").start())
    drive_idle(dut)
    failed = []
    checked = 0

    for index, point in enumerate(points):
        if point["kind"] != "1rw" or point["depth"] < 2:
            continue
        rng = random.Random(f"{seed}/{point['depth']}x{point['width']}")
        model = RamModel("1rw", point["depth"], point["width"])
        dut.point.value = index
        mismatches = []

        # Keep both addresses in one macro row, so every cycle enables the row that was read
        for _ in range(8):
            first = rng.randrange(min(point["depth"], 128) - 1)
            second = first + 1
            steps = [(True, first), (True, second), (False, first), (True, second)]
            for step, (write, address) in enumerate(steps):
                await FallingEdge(dut.clk)
                if step == 3:
                    word = model.expected()
                    seen = int(dut.rdata.value)
                    if seen != word:
                        mismatches.append(f"word {word:#x} read, seen {seen:#x} after the read")
                    overwritten = model.words[second]
                wdata = rng.getrandbits(point["width"])
                dut.enable.value = 1
                dut.write.value = int(write)
                dut.addr.value = address
                dut.wdata.value = wdata
                model.step_1rw(True, write, address, wdata)
            await FallingEdge(dut.clk)
            drive_idle(dut)
            checked += 1
            seen = int(dut.rdata.value)
            if seen != model.held:
                mismatches.append(f"read {first} gave {model.held:#x}, after a write to {second} "
                                  f"(old word {overwritten:#x}) rdata is {seen:#x}")

        dut._log.info(f"point {index} {label(point)}: {len(mismatches)} of 8 sequences differ")
        if mismatches:
            failed.append(index)
            for line in mismatches[:MISMATCHES_SHOWN]:
                dut._log.error(f"  {line}")

    assert checked > 0, "no single-port point was checked"
    assert not failed, f"{len(failed)} single-port points changed rdata on a write: " + ", ".join(
        label(points[index]) for index in failed)


COLLISIONS_PER_POINT = 6


def flagged(dut, index):
    """Return the number of failures that the checker of a point has counted."""
    return int(getattr(dut, f"u_point_{index}").u_ram_check.failures.value)


@cocotb.test()
async def collision_flagged(dut):
    """Same-row reads and writes on every two-port point, and near misses beside them.

    The checker of each wrapper counts its failures. A same-row pair must raise the count of its
    point by exactly one under rule NONE and leave it alone under the other rules, and a read of
    the neighbouring row beside the write must leave it alone as well."""
    cases, points = load()
    seed = cases["seeds"]["collision_flagged"]
    cocotb.start_soon(Clock(dut.clk, 2352, unit="ps").start())
    drive_idle(dut)
    driven = collections.Counter()
    flagged_pairs = collections.Counter()
    near_misses = 0
    flagged_on = set()
    wrong = []

    for index, point in enumerate(points):
        if point["kind"] != "1r1w":
            continue
        rng = random.Random(f"{seed}/{point['depth']}x{point['width']}-{point['collision']}")
        stimulus = Stimulus(point, rng)
        rule = point["collision"]
        dut.point.value = index

        # Let the checker see one edge of this point before the first pair
        await FallingEdge(dut.clk)
        start = flagged(dut, index)
        for _ in range(COLLISIONS_PER_POINT):
            row = stimulus.address()
            before = flagged(dut, index)
            await drive_pair(dut, row, row, stimulus.data())
            raised = flagged(dut, index) - before
            driven[rule] += 1
            flagged_pairs[rule] += raised
            if raised:
                flagged_on.add(point["mapping"][0])
            if raised != (1 if rule == "NONE" else 0):
                wrong.append(f"point {index} row {row} rule {rule} flagged {raised} times")

            # Read the neighbouring row beside the same write
            other = row ^ 1 if point["depth"] > 1 and (row ^ 1) < point["depth"] else None
            if other is not None:
                before = flagged(dut, index)
                await drive_pair(dut, other, row, stimulus.data())
                raised = flagged(dut, index) - before
                near_misses += 1
                if raised:
                    wrong.append(f"point {index} rows {other} and {row} flagged {raised} times")
        drive_idle(dut)
        dut._log.info(f"point {index} {label(point)}: {COLLISIONS_PER_POINT} same-row pairs, "
                      f"{flagged(dut, index) - start} flagged")

    dut._log.info(f"collision_flagged: same-row pairs driven {dict(driven)}, flagged "
                  f"{dict(flagged_pairs)}, {near_misses} near misses, flagged on {sorted(flagged_on)}")
    assert driven["NONE"] > 0 and driven["WRITE_FIRST"] > 0 and driven["DISCARD"] > 0, \
        f"not every collision rule was driven: {dict(driven)}"
    if os.environ["AFA_RAM_FORM"] == "synth":
        assert flagged_on - {"flops"}, "no collision was flagged on a macro"
    assert not wrong, f"{len(wrong)} pairs flagged wrongly: " + "; ".join(wrong[:8])


async def drive_pair(dut, raddr, waddr, wdata):
    """Drive one read and one write in the same cycle, then one idle cycle."""
    dut.read.value = 1
    dut.raddr.value = raddr
    dut.write.value = 1
    dut.waddr.value = waddr
    dut.wdata.value = wdata
    await FallingEdge(dut.clk)
    drive_idle(dut)
    await FallingEdge(dut.clk)

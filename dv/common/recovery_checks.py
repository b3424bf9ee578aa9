"""Core reset and poisoned cell checks"""

import zlib

from cocotb.triggers import ClockCycles

import afa_regs as regs
from cell_codec import join_payload

# Core reset length of the first-access rounds, in core cycles
RESET_CYCLES = 16

# MC_PORT values: one written ahead of the reset, one as the first access after it
MC_PORT_BEFORE = 0x25
MC_PORT_AFTER = 0x21


async def first_access_rounds(env, probe, reset, settle, periods):
    """At each pclk period, take a core reset of RESET_CYCLES with a read of MC_PORT(0) as the
    first access, then another with a write of MC_PORT(1) as the first access and a read back.
    Return one row per access: (access, pclk ps, PSLVERR, value read, value expected, core
    cycles)."""
    rows = []
    clk = env.dut.clk
    for period in periods:
        await env.set_pclk(period)

        # Program MC_PORT(0) well after the last reset, so that the read shows the table cleared
        await ClockCycles(clk, settle)
        written = await probe.write(regs.mc_port_address(0), MC_PORT_BEFORE)
        error, value, _ = await probe.read(regs.mc_port_address(0))
        assert not written[0] and not error and value == MC_PORT_BEFORE, (
            f"MC_PORT(0) not programmed {settle} cycles after a reset at pclk {period} ps "
            f"(PSLVERR {written[0]} and {error}, read {value:#x})")

        # Read as the first access
        await reset(RESET_CYCLES)
        start = env.now
        error, value, _ = await probe.read(regs.mc_port_address(0))
        rows.append(("read MC_PORT(0)", period, error, value, 0, env.now - start))

        # Write as the first access, then read back
        await reset(RESET_CYCLES)
        start = env.now
        error, _, _ = await probe.write(regs.mc_port_address(1), MC_PORT_AFTER)
        rows.append(("write MC_PORT(1)", period, error, None, None, env.now - start))
        start = env.now
        error, value, _ = await probe.read(regs.mc_port_address(1))
        rows.append(("read back MC_PORT(1)", period, error, value, MC_PORT_AFTER,
                     env.now - start))

        for row in rows[-3:]:
            env.log.info(f"pclk {period} ps: {row[0]} took {row[5]} core cycles, PSLVERR "
                         f"{row[2]}" + ("" if row[3] is None else f", read {row[3]:#x}"))
    return rows


def access_faults(rows):
    """Accesses of first_access_rounds that were not served normally."""
    faults = []
    for access, period, error, value, expected, cycles in rows:
        if error:
            faults.append(f"{access} at pclk {period} ps ended with PSLVERR after {cycles} core "
                          f"cycles")
        elif expected is not None and value != expected:
            faults.append(f"{access} at pclk {period} ps read {value:#x}, {expected:#x} expected")
    return faults


def poisoned_faults(dest, drained, outstanding, cells, ecc, moved):
    """Faults of one poisoned packet toward dest: the poisoned cells seen on the links, the rise
    of ECC_UNCORRECTABLE at the sender and the counter changes at the receiver."""
    faults = []
    if not drained:
        faults.append(f"toward {dest}: {outstanding} packets still owed")
    if len(cells) != 1:
        faults.append(f"toward {dest}: {len(cells)} poisoned cells on the links, 1 expected")
    for cell in cells:
        if cell["crc32"] != cell["payload_crc32"]:
            faults.append(f"toward {dest}: poisoned cell seq {cell['seq']} carries crc32 "
                          f"{cell['crc32']:#010x}, its payload gives "
                          f"{cell['payload_crc32']:#010x}")
    if ecc != 1:
        faults.append(f"toward {dest}: ECC_UNCORRECTABLE +{ecc}, 1 expected")
    if moved["poison_drops"] != 1:
        faults.append(f"toward {dest}: POISON_DROPS +{moved['poison_drops']}, 1 expected")
    for name in ("crc_errors", "gap_timeouts"):
        if moved.get(name):
            faults.append(f"toward {dest}: {name.upper()} +{moved[name]}, 0 expected")
    return faults


def watch_poisoned(fabric, source):
    """Keep every poisoned data cell that source sends, with its crc32 field and the CRC-32 of
    the payload words as they were sent."""
    seen = []

    def listener(adapter, link, cell):
        if adapter != source or not cell.is_data or not cell.poison:
            return
        _, words = cell.meta["raw"]
        seen.append({"dest": cell.dest, "link": link, "seq": cell.seq, "sop": cell.sop,
                     "crc32": cell.crc32, "payload_crc32": zlib.crc32(join_payload(words))})

    fabric.rtl_cell_listeners.append(listener)
    return seen

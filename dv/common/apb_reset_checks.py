"""APB reset in a unit register access"""

import json
import pathlib
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import afa_regs as regs

CASES = json.loads((pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
                    / "apb_reset_cases.json").read_text())
CLASS_WEIGHTS = [int(word, 16) for word in CASES["class_weights"]]

# Reset values of the CSR window (Register map, window 0)
CSR_DEFAULTS = {
    regs.CSR_ID: regs.ID_VALUE,
    regs.CSR_REFRESH_CYCLES: 425,
    regs.CSR_GAP_TIMEOUT: 1700,
    regs.CSR_OPEN_TIMEOUT: 27200,
    regs.CSR_SKEW_HOLD: 1275,
    regs.CSR_LINK_UP_CYCLES: 4250,
    regs.CSR_REACH_TIMEOUT: 4250,
    regs.CSR_AGE_OUT: 42500,
    regs.CSR_QUIET_CYCLES: 1700,
    regs.CSR_PACK_HOLD: 2,
    regs.CSR_IDLE_FORFEIT: 8,
    regs.CSR_IRQ_MASK0: 0,
    regs.CSR_IRQ_MASK1: 0,
    regs.CSR_INJECT: regs.INJECT_NONE,
}

# Reset values of unit registers that bring-up leaves alone, CLASS_MAP as the identity
UNIT_DEFAULTS = {
    regs.PKT_IN_CLASS_MAP: sum(tclass << 3 * tclass for tclass in range(8)),
    regs.REQ_STATUS_STEP: 16,
    regs.REQ_STATUS_GAP: 32,
    regs.ISCHED_MC_WEIGHT: 1,
}
CLASS_WEIGHT_DEFAULT = 0x11111111


def expected_registers(config, adapter_id, active_links, timers):
    """Address and value of every mode, timer and weight register after bring-up with the given
    timers written."""
    expected = dict(CSR_DEFAULTS)
    expected.update(timers)
    expected[regs.CSR_CONTROL] = regs.CONTROL_ENABLE
    expected[regs.CSR_ADAPTER] = adapter_id | config.system_size << 8
    expected[regs.CSR_PLANES] = config.plane_count | config.size["classes"] << 8
    expected[regs.CSR_ACTIVE_LINKS] = active_links
    expected.update(UNIT_DEFAULTS)
    expected.update(regs.sized_defaults(config.size))
    return expected


def table_registers(config, adapter_id):
    """Address and word of every table entry that bring-up writes."""
    return {regs.TABLE_ADDRESS[table](index): word
            for table, index, word in config.table_writes(adapter_id)}


class ApbResetRounds:
    """Cut a read of RX_PACKETS_LO and a write of CLASS_WEIGHT of one adapter by an APB reset, at
    the pclk period and timing of each seed, and check the registers after every reset. offered
    returns the packets offered at the adapter's s_axis so far."""

    def __init__(self, env, probe, presetn, expected, offered):
        self.env = env
        self.probe = probe
        self.presetn = presetn
        self.expected = expected
        self.offered = offered
        self.faults = []
        self.weight = CLASS_WEIGHT_DEFAULT
        self.rx_packets = 0
        self.session = None

    async def run(self, tables):
        env = self.env
        self.session = await self.read(regs.CSR_SESSION, "SESSION before the resets")
        for seed in CASES["seeds"]:
            rng = random.Random(f"apb-reset-{seed}")
            period = 2 * (rng.randint(*CASES["pclk_ps"]) // 2)
            await env.set_pclk(period)
            for kind in ("read", "write"):
                delay = rng.randint(*CASES["setup_to_reset"])
                length = rng.randint(*CASES["reset_cycles"])
                weight = CLASS_WEIGHTS[rng.randrange(len(CLASS_WEIGHTS))]
                label = (f"seed {seed} {kind}: pclk {period} ps, reset {delay} pclk after setup "
                         f"for {length}")
                env.log.info(f"cycle {env.now}: {label}")
                await self.cut(kind, weight, delay, length)
                await self.check(label, kind, weight)

        # Read back every table entry once the resets are done
        for addr, word in tables.items():
            value = await self.read(addr, "table entry")
            if value is not None and value != word:
                self.faults.append(f"table entry {addr:#x} reads {value:#x}, {word:#x} written")
        env.log.info(f"{len(CASES['seeds'])} seeds, {len(tables)} table entries read back, "
                     f"{len(self.faults)} faults")
        return self.faults

    async def cut(self, kind, weight, delay, length):
        """Start the access on a pclk edge and hold presetn low from delay pclk cycles after its
        setup phase for length cycles."""
        probe = self.probe
        await RisingEdge(probe.pclk)
        if kind == "read":
            access = cocotb.start_soon(probe.read(regs.PKT_IN_RX_PACKETS))
        else:
            access = cocotb.start_soon(probe.write(regs.ISCHED_CLASS_WEIGHT, weight))
        await RisingEdge(probe.pclk)
        await ClockCycles(probe.pclk, delay)
        self.presetn.value = 0
        access.cancel()
        probe.idle()
        await ClockCycles(probe.pclk, length)
        self.presetn.value = 1
        await RisingEdge(probe.pclk)

    async def read(self, addr, what):
        error, value, _ = await self.probe.read(addr)
        if error:
            self.faults.append(f"{what}: read of {addr:#x} ended with PSLVERR")
            return None
        return value

    async def check(self, label, kind, weight):
        """Check SESSION, STATUS, every mode and timer register, the weight register that the
        write may have reached and RX_PACKETS_LO."""
        faults = []
        session = await self.read(regs.CSR_SESSION, label)
        if session is not None and session != self.session:
            faults.append(f"SESSION {session}, {self.session} before the reset")
        status = await self.read(regs.CSR_STATUS, label)
        if status is not None and status != regs.STATUS_RUNNING:
            faults.append(f"STATUS {status:#x}")
        for addr, expected in self.expected.items():
            value = await self.read(addr, label)
            if value is not None and value != expected:
                faults.append(f"register {addr:#x} reads {value:#x}, {expected:#x} expected")

        # A write cut by the reset is either done or dropped
        allowed = {self.weight, weight} if kind == "write" else {self.weight}
        value = await self.read(regs.ISCHED_CLASS_WEIGHT, label)
        if value is not None:
            if value not in allowed:
                faults.append(f"CLASS_WEIGHT {value:#x}, one of "
                              f"{', '.join(f'{word:#x}' for word in sorted(allowed))} expected")
            self.weight = value

        # The counter only grows, and never past the packets offered
        value = await self.read(regs.PKT_IN_RX_PACKETS, label)
        offered = self.offered()
        if value is not None:
            if not self.rx_packets <= value <= offered:
                faults.append(f"RX_PACKETS_LO {value}, {self.rx_packets} before the reset and "
                              f"{offered} packets offered")
            self.rx_packets = value
        self.faults += [f"{label}: {fault}" for fault in faults]
        for fault in faults:
            self.env.log.error(f"{label}: {fault}")

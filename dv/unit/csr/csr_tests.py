"""Unit tests of afa_csr: registers, unit windows, interrupts, injection and resets."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from csr_env import CLK_PS, CsrEnv, unsigned
from csr_model import (CFG_FIELDS, CONTROL, CORE_REGISTERS, ID, ID_VALUE, INJECT, IRQ_MASK0,
                       IRQ_MASK1, IRQ_STATUS0, IRQ_STATUS1, PLANES, QUIET_CYCLES, SESSION, STATUS,
                       UNUSED_OFFSETS, CsrModel, address, irq_bit, merge)


async def check_cfg(env, model, log):
    await RisingEdge(env.dut.clk)
    await ReadOnly()
    for port in CFG_FIELDS:
        seen = unsigned(getattr(env.dut, port))
        assert seen == model.field(port), f"{port} is 0x{seen:x}, expected 0x{model.field(port):x}"
    log.info("cfg outputs match %d register fields", len(CFG_FIELDS))


async def wait_running(env, what):
    for _ in range(20):
        if await env.apb.read(address(0, STATUS)) == 1:
            return
        await env.core_cycles(10)
    raise AssertionError(f"{what}: STATUS.running never read 1")


async def check_registers(env, model):
    for offset, (name, _, _) in CORE_REGISTERS.items():
        value = await env.apb.read(address(0, offset))
        assert value == model.read(offset), \
            f"{name} reads 0x{value:x}, expected 0x{model.read(offset):x}"


@cocotb.test()
async def test_registers(dut):
    """Read the reset values, write every register with and without strobes."""
    env = CsrEnv(dut, "registers")
    await env.start()
    model = CsrModel()
    rng = env.rng

    assert await env.apb.read(address(0, ID)) == ID_VALUE
    dut._log.info("check reset values")
    await check_registers(env, model)
    await check_cfg(env, model, dut._log)

    dut._log.info("write random values, some with byte strobes")
    for _ in range(3):
        for offset in CORE_REGISTERS:
            if offset == CONTROL:
                continue
            data = rng.getrandbits(32)
            strb = rng.choice([0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0])
            await env.apb.write(address(0, offset), data, strb=strb)
            model.write(offset, data, strb)
        await check_registers(env, model)
        await check_cfg(env, model, dut._log)

    dut._log.info("unused offsets read 0 and ignore writes")
    for offset in UNUSED_OFFSETS:
        await env.apb.write(address(0, offset), 0xFFFFFFFF)
        assert await env.apb.read(address(0, offset)) == 0, f"offset 0x{offset:x}"
    await check_registers(env, model)
    env.check_errors()


@cocotb.test()
async def test_unit_windows(dut):
    """Reach every unit window, merge partial writes, and answer unknown windows with 0."""
    env = CsrEnv(dut, "windows")
    await env.start()
    rng = env.rng
    expected = {window: {} for window in range(1, 11)}

    dut._log.info("full-word writes and reads in every window")
    for _ in range(120):
        window = rng.randrange(1, 11)
        unit = env.units[window - 1]
        word = rng.choice([0x000, 0x001, 0x010, 0x1000 + rng.randrange(512), 0x3FFF])
        if rng.random() < 0.5:
            data = rng.getrandbits(32)
            await env.apb.write(address(window, word), data)
            expected[window][word] = data
        else:
            value = await env.apb.read(address(window, word))
            want = expected[window].get(word, (window << 24) | word)
            assert value == want, f"window {window} word 0x{word:x}: 0x{value:x} != 0x{want:x}"
        assert unit.memory == expected[window], f"window {window} contents differ"

    dut._log.info("partial writes read, merge and write back")
    for window in range(1, 11):
        unit = env.units[window - 1]
        old = unit.value(0x020)
        reads_before = len(unit.reads)
        await env.apb.write(address(window, 0x020), 0x11223344, strb=0x5)
        assert unit.memory[0x020] == merge(old, 0x11223344, 0x5)
        assert len(unit.reads) == reads_before + 1, "partial write did not read first"

    dut._log.info("a write with no strobes reaches no unit")
    writes_before = [len(unit.writes) for unit in env.units]
    await env.apb.write(address(3, 0x021), 0xDEADBEEF, strb=0)
    assert [len(unit.writes) for unit in env.units] == writes_before

    dut._log.info("windows 11 to 15 read 0 without error")
    for window in range(11, 16):
        assert await env.apb.read(address(window, 0x004)) == 0
        await env.apb.write(address(window, 0x004), 0x1)
    assert [len(unit.writes) for unit in env.units] == writes_before
    env.check_errors()


@cocotb.test()
async def test_unit_timeout(dut):
    """A window that never answers ends the access with PSLVERR after 256 core cycles."""
    env = CsrEnv(dut, "timeout")
    await env.start()
    silent = env.units[6]
    silent.silent = True
    await env.apb.read(address(7, 0x001), error_expected=True)
    held = len(silent.request_cycles)
    dut._log.info("request held for %d core cycles", held)
    assert 256 <= held <= 258, f"request held {held} cycles"
    await env.apb.write(address(7, 0x002), 0x5, error_expected=True)
    silent.silent = False
    assert await env.apb.read(address(7, 0x001)) == (7 << 24) | 1
    assert await env.apb.read(address(2, 0x001)) == (2 << 24) | 1
    env.check_errors()


@cocotb.test()
async def test_interrupts(dut):
    """Latch events, mask them into irq and clear them by writing ones."""
    env = CsrEnv(dut, "interrupts")
    await env.start()
    rng = env.rng
    status = {IRQ_STATUS0: 0, IRQ_STATUS1: 0}
    masks = {IRQ_MASK0: 0, IRQ_MASK1: 0}

    for round_index in range(6):
        pulses = 0
        for _ in range(rng.randrange(1, 6)):
            window = rng.randrange(1, 11)
            event = rng.randrange(4)
            register, bit = irq_bit(window, event)
            status[register] |= 1 << bit
            pulses |= 1 << (4 * (window - 1) + event)
        env.pulse_events(pulses)
        await env.core_cycles(3)
        for register in (IRQ_STATUS0, IRQ_STATUS1):
            value = await env.apb.read(address(0, register))
            assert value == status[register], \
                f"status 0x{register:x}: 0x{value:x} != 0x{status[register]:x}"

        masks[IRQ_MASK0] = rng.getrandbits(32)
        masks[IRQ_MASK1] = rng.getrandbits(8)
        for register, value in masks.items():
            await env.apb.write(address(0, register), value)
        await env.core_cycles(3)
        want = bool(status[IRQ_STATUS0] & masks[IRQ_MASK0]) or \
            bool(status[IRQ_STATUS1] & masks[IRQ_MASK1])
        assert bool(dut.irq.value) == want, f"round {round_index}: irq {dut.irq.value}"

        strb = rng.choice([0xF, 0x3, 0x8])
        clear = rng.getrandbits(32)
        await env.apb.write(address(0, IRQ_STATUS0), clear, strb=strb)
        status[IRQ_STATUS0] &= ~merge(0, clear, strb)
        assert await env.apb.read(address(0, IRQ_STATUS0)) == status[IRQ_STATUS0]
        dut._log.info("round %d: status 0x%08x 0x%02x", round_index, status[IRQ_STATUS0],
                      status[IRQ_STATUS1])

    for register in (IRQ_STATUS0, IRQ_STATUS1):
        await env.apb.write(address(0, register), 0xFFFFFFFF)
    await env.core_cycles(3)
    assert not dut.irq.value, "irq still high after every status bit was cleared"
    env.check_errors()


@cocotb.test()
async def test_every_interrupt_source(dut):
    """Each event line of each unit window latches its own status bit and no other."""
    env = CsrEnv(dut, "every_interrupt_source")
    await env.start()

    for window in range(1, 11):
        for event in range(4):
            # Pulse one event line
            env.pulse_events(1 << (4 * (window - 1) + event))
            await env.core_cycles(3)

            # Read both status registers against the one expected bit
            register, bit = irq_bit(window, event)
            for status in (IRQ_STATUS0, IRQ_STATUS1):
                value = await env.apb.read(address(0, status))
                want = 1 << bit if status == register else 0
                assert value == want, \
                    f"window {window} event {event}: status 0x{status:x} 0x{value:x} != 0x{want:x}"

            # Clear it by writing one
            await env.apb.write(address(0, register), 1 << bit)
            assert await env.apb.read(address(0, register)) == 0, \
                f"window {window} event {event}: status bit not cleared"
        dut._log.info("window %d: every event line latched its own bit", window)
    env.check_errors()


@cocotb.test()
async def test_class_counts_running(dut):
    """Run with each class count of 1, 2, 4 and 8 and see it on cfg while running."""
    env = CsrEnv(dut, "class_counts_running")
    await env.start()
    await env.apb.write(address(0, QUIET_CYCLES), 20)

    for classes in (1, 2, 4, 8):
        # Write the class count while disabled, then enable
        await env.apb.write(address(0, CONTROL), 0)
        await env.core_cycles(4)
        assert dut.cfg_running.value == 0, "running while disabled"
        await env.apb.write(address(0, PLANES), (classes << 8) | 2)
        await env.apb.write(address(0, CONTROL), 1)

        # Wait for running and check the count it runs with
        await wait_running(env, f"{classes} classes")
        assert dut.cfg_running.value == 1
        assert unsigned(dut.cfg_class_count) == classes, \
            f"cfg_class_count {unsigned(dut.cfg_class_count)} while running, expected {classes}"
        assert unsigned(dut.cfg_plane_count) == 2
        dut._log.info("running with %d classes", classes)
    env.check_errors()


@cocotb.test()
async def test_inject(dut):
    """Arm the injection for exactly one core cycle per write with bit 4 set."""
    env = CsrEnv(dut, "inject")
    await env.start()
    await env.apb.write(address(0, INJECT), 0x1C)
    await env.core_cycles(4)
    assert len(env.inject_pulses) == 1, f"arm pulses at {env.inject_pulses}"
    assert unsigned(dut.inject_target) == 4
    assert dut.inject_double_bit.value == 1
    assert await env.apb.read(address(0, INJECT)) == 0xC
    await env.apb.write(address(0, INJECT), 0x02)
    await env.core_cycles(4)
    assert len(env.inject_pulses) == 1, "arm without bit 4"
    await env.apb.write(address(0, INJECT), 0x12, strb=0x1)
    await env.core_cycles(4)
    assert len(env.inject_pulses) == 2
    assert unsigned(dut.inject_target) == 2
    env.check_errors()


@cocotb.test()
async def test_running(dut):
    """Raise running once enable is set and the quiet time has passed."""
    env = CsrEnv(dut, "running")
    await env.start()
    await env.apb.write(address(0, QUIET_CYCLES), 100)
    assert (await env.apb.read(address(0, STATUS))) & 1 == 0
    await env.apb.write(address(0, CONTROL), 1)
    await env.core_cycles(150)
    assert env.enable_cycle is not None and env.running_cycle is not None, "running never rose"
    waited = env.running_cycle - env.enable_cycle
    dut._log.info("running %d core cycles after enable", waited)
    assert 100 <= waited <= 104, f"running after {waited} cycles"
    await env.apb_cycles(6)
    assert await env.apb.read(address(0, STATUS)) == 1
    env.check_errors()


@cocotb.test()
async def test_core_reset(dut):
    """PSLVERR during a core reset except for SESSION and STATUS, and the session counts exits."""
    env = CsrEnv(dut, "core_reset")
    await env.start()
    model = CsrModel()

    session = await env.apb.read(address(0, SESSION))
    assert session == 1, f"session {session} after the first core reset"
    assert unsigned(dut.cfg_session) == 1

    for index in range(3):
        dut._log.info("core reset %d", index)
        await env.apb.write(address(0, CONTROL), 3)
        await env.apb.write(address(0, SESSION), 0x7E + index)

        dut._log.info("  reset in the middle of a slow unit access")
        env.units[4].delay = (60, 60)
        await RisingEdge(dut.pclk)
        await env.apb_start(False, address(5, 0x010))
        await env.core_cycles(20)
        dut.rst_n.value = 0
        _, error = await env.apb_finish()
        assert error, "access cut by a core reset completed without PSLVERR"
        env.units[4].delay = (0, 6)

        dut._log.info("  accesses during the reset")
        await env.apb.write(address(0, CONTROL), 1, error_expected=True)
        await env.apb.read(address(3, 0x001), error_expected=True)
        await env.apb.read(address(0, ID), error_expected=True)
        assert await env.apb.read(address(0, STATUS)) == 0x2
        assert await env.apb.read(address(0, SESSION)) == 0x7E + index

        dut._log.info("  access in the first cycle after the reset")
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.pclk)
        value, error = await env.apb_access(False, address(0, CONTROL))
        assert not error and value == 0, f"first access after reset: 0x{value:x} error {error}"
        value, error = await env.apb_access(False, address(2, 0x001))
        assert not error and value == (2 << 24) | 1

        await env.apb_cycles(4)
        session = await env.apb.read(address(0, SESSION))
        assert session == 0x7F + index, f"session 0x{session:x} after reset {index}"
        assert unsigned(dut.cfg_session) == session
        await check_registers(env, model)
    env.check_errors()


@cocotb.test()
@cocotb.parametrize(pclk_ps=(1700, 3100, 4700, 10_000, 23_000))
async def test_answer_under_core_reset(dut, pclk_ps):
    """A core reset between the acknowledge and its APB sample returns a whole answer."""
    env = CsrEnv(dut, f"answer_reset_{pclk_ps}", pclk_ps=pclk_ps)
    await env.start()
    window = 4
    unit = env.units[window - 1]

    # Let the reset fall up to two pclk periods after the acknowledge, before the APB side samples
    delays = [delay for delay in range(8) if (delay + 1) * CLK_PS < 2 * pclk_ps]
    dut._log.info("pclk %d ps, reset %s clk cycles after the acknowledge", pclk_ps,
                  ", ".join(str(delay + 1) for delay in delays))
    for delay in delays:
        offset = 0x040 + delay
        served = unit.value(offset)
        unit.delay = (0, 6)
        unit.reset_after_ack = delay
        env.reset_edge = None
        env.pready_at_reset = None
        await RisingEdge(dut.pclk)
        await env.apb_start(False, address(window, offset))
        value, error = await env.apb_finish()
        assert env.pready_at_reset == 0, \
            f"reset {delay + 1} cycles after the acknowledge came after the APB sample"
        assert (value, error) in ((served, False), (0, True)), \
            f"read 0x{value:08x} error {error}, expected 0x{served:08x} or the error with 0"
        dut._log.info("  reset %d cycles after the acknowledge: %s", delay + 1,
                      "error" if error else "served value")

        # Release the reset and read again
        await env.apb_cycles(4)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await env.apb_cycles(4)
        value, error = await env.apb_access(False, address(window, offset))
        assert not error and value == served, f"read after the reset 0x{value:08x} error {error}"
    env.check_errors()


@cocotb.test()
async def test_apb_reset(dut):
    """An APB reset abandons the access in flight and leaves the core untouched."""
    env = CsrEnv(dut, "apb_reset")
    await env.start()
    await env.apb.write(address(0, QUIET_CYCLES), 0)
    await env.apb.write(address(0, CONTROL), 1)
    await env.apb_cycles(10)
    assert dut.cfg_running.value == 1
    core_session = unsigned(dut.cfg_session)

    for index in range(3):
        dut._log.info("APB reset %d in the middle of a slow unit write", index)
        unit = env.units[8]
        unit.delay = (80, 80)
        writes_before = len(unit.writes)
        await RisingEdge(dut.pclk)
        await env.apb_start(True, address(9, 0x030), 0xA5A50000 + index)
        await env.apb_cycles(3)
        dut.presetn.value = 0
        env.apb_idle()
        await env.apb_cycles(2)
        dut.presetn.value = 1
        unit.delay = (0, 6)

        dut._log.info("  access in the first cycle after the reset")
        value, error = await env.apb_access(False, address(0, CONTROL))
        assert not error and value == 1, f"CONTROL 0x{value:x} error {error}"
        value, error = await env.apb_access(False, address(10, 0x002))
        assert not error and value == (10 << 24) | 2

        await env.core_cycles(200)
        assert len(unit.writes) - writes_before <= 1, "abandoned write repeated"
        assert dut.cfg_running.value == 1 and dut.cfg_enable.value == 1
        assert unsigned(dut.cfg_session) == core_session
        assert await env.apb.read(address(0, SESSION)) == core_session
        assert await env.apb.read(address(0, STATUS)) == 1
    env.check_errors()


async def apb_reset_pulse(env, cycles=3):
    env.dut.presetn.value = 0
    env.apb_idle()
    await env.apb_cycles(cycles)
    env.dut.presetn.value = 1
    await env.apb_cycles(2)


async def core_reset_pulse(env, cycles=4):
    await RisingEdge(env.dut.clk)
    env.dut.rst_n.value = 0
    await env.apb_cycles(cycles)
    await RisingEdge(env.dut.clk)
    env.dut.rst_n.value = 1
    await env.apb_cycles(4)


async def read_session(env):
    return await env.apb.read(address(0, SESSION))


@cocotb.test()
async def test_apb_reset_keeps_session(dut):
    """An APB reset alone keeps SESSION, so the next core reset takes a session not used yet."""
    env = CsrEnv(dut, "apb_reset_session")
    await env.start()
    await env.apb.write(address(0, QUIET_CYCLES), 20)

    # Bring the source up with session 1 and traffic enabled
    assert await read_session(env) == 1
    assert unsigned(dut.cfg_session) == 1
    await env.apb.write(address(0, CONTROL), 1)
    await env.core_cycles(40)
    assert dut.cfg_running.value == 1

    # Pulse presetn alone and read SESSION back
    dut._log.info("APB reset alone with session 1 in use")
    await apb_reset_pulse(env)
    session = await read_session(env)
    assert session == 1, f"SESSION reads {session} after an APB reset, expected 1"
    assert unsigned(dut.cfg_session) == 1
    assert dut.cfg_running.value == 1 and dut.cfg_enable.value == 1, "traffic stopped"
    assert await env.apb.read(address(0, STATUS)) == 1

    # Reset the core and check it moves to session 2
    dut._log.info("core reset after the APB reset")
    await core_reset_pulse(env)
    await env.apb.write(address(0, QUIET_CYCLES), 20)
    await env.apb.write(address(0, CONTROL), 1)
    await wait_running(env, "after the core reset")
    assert unsigned(dut.cfg_session) == 2, f"session in use {unsigned(dut.cfg_session)}, expected 2"
    assert unsigned(dut.cfg_session) & 1 == 0, "epoch bit is not 0"
    assert await read_session(env) == 2

    # Keep a written session and a wrapped one across APB resets
    for written in (0x7E, 0xFF):
        dut._log.info("APB reset with session 0x%02x written before the core reset", written)
        await env.apb.write(address(0, SESSION), written)
        await core_reset_pulse(env)
        in_use = (written + 1) & 0xFF
        assert unsigned(dut.cfg_session) == in_use
        for _ in range(2):
            await apb_reset_pulse(env)
            session = await read_session(env)
            assert session == in_use, f"SESSION 0x{session:x}, expected 0x{in_use:x}"
            assert unsigned(dut.cfg_session) == in_use
        await core_reset_pulse(env)
        assert unsigned(dut.cfg_session) == (in_use + 1) & 0xFF
        assert await read_session(env) == (in_use + 1) & 0xFF

    # Reset the core inside the APB reset and release it first
    dut._log.info("core reset inside an APB reset")
    await env.apb.write(address(0, SESSION), 0x40)
    await core_reset_pulse(env)
    assert unsigned(dut.cfg_session) == 0x41
    dut.presetn.value = 0
    env.apb_idle()
    await env.apb_cycles(3)
    await core_reset_pulse(env)
    dut.presetn.value = 1
    await env.apb_cycles(2)
    session = await read_session(env)
    assert session == unsigned(dut.cfg_session) == 1, \
        f"SESSION 0x{session:x}, cfg.session 0x{unsigned(dut.cfg_session):x}, expected 1 for both"

    # Release presetn while the core is still in reset
    dut._log.info("presetn rises while the core is in reset")
    await env.apb.write(address(0, SESSION), 0x90)
    await core_reset_pulse(env)
    assert unsigned(dut.cfg_session) == 0x91
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await env.apb_cycles(4)
    await apb_reset_pulse(env)
    assert await env.apb.read(address(0, STATUS)) == 0x2
    session = await read_session(env)
    assert session == 0, f"SESSION 0x{session:x} with the core in reset, expected 0"
    await env.apb_cycles(4)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await env.apb_cycles(4)
    session = await read_session(env)
    assert session == unsigned(dut.cfg_session) == 1, \
        f"SESSION 0x{session:x}, cfg.session 0x{unsigned(dut.cfg_session):x}, expected 1 for both"
    env.check_errors()

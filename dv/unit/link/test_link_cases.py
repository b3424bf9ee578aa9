"""Fabric link unit tests against the word-format model."""

import random

import cocotb

from link_env import FIFO_WORDS, LinkBench
from link_model import (CELL_CREDIT, CELL_MCAST, CELL_REACH, CELL_STATUS, CELL_UNICAST,
                        CONTROL_TYPES, Cell, burst_in, header_crc, idle_word, pack_header,
                        payload_words, split_outputs, unpack_header)

DATA_TYPES = (CELL_UNICAST, CELL_MCAST)
EDGE_LENGTHS = [1, 15, 16, 17, 63, 64, 65, 79, 80, 81, 96, 97, 112, 113, 128, 129, 144, 145,
                160, 161, 176, 177, 192, 193, 208, 209, 224, 225, 240, 241, 255, 256]


def random_cell(rng, cell_type=None, length=None):
    cell_type = rng.choice(DATA_TYPES) if cell_type is None else cell_type
    if cell_type in CONTROL_TYPES:
        length = 64
    elif length is None:
        length = rng.randint(1, 256)
    return Cell(cell_type=cell_type, length=length, payload=rng.randbytes(length),
                source=rng.randrange(256), dest=rng.randrange(8192), tclass=rng.randrange(8),
                seq=rng.randrange(65536), epoch=rng.randrange(2), sop=rng.randrange(2),
                eop=rng.randrange(2), poison=rng.randrange(2), port=rng.randrange(32),
                offset2=rng.randrange(256), offset3=rng.randrange(256))


def header_without_fc(word):
    fields = unpack_header(word)
    fields.pop("fc")
    fields.pop("crc16")
    return fields


def check_received(bench):
    """Each output must carry the model's good cells of its kind, with zeros past the last word."""
    for kind, expected, got in zip(("data", "control"), split_outputs(bench.expected_rx.cells),
                                   (bench.received, bench.received_ctrl)):
        assert len(got) == len(expected), \
            f"received {len(got)} {kind} cells, model has {len(expected)}"
        for index, (cell, (header, payload)) in enumerate(zip(expected, got)):
            assert header == cell.header, \
                f"{kind} cell {index}: header {header:032x} != {cell.header:032x}"
            want = int.from_bytes(cell.payload, "little")
            assert payload == want, f"{kind} cell {index}: payload differs"


def delivered(bench):
    return len(bench.received) + len(bench.received_ctrl)


async def start(dut, link_up_cycles=200, wire_delay=2):
    bench = LinkBench(dut, link_up_cycles=link_up_cycles, wire_delay=wire_delay)
    await bench.start()
    return bench


@cocotb.test()
async def test_idle_and_link_up(dut):
    """Idle words carry fc and a good CRC, and the link comes up after the clean period."""
    bench = await start(dut, link_up_cycles=300)
    await bench.bring_up()
    up_at = bench.up_history.index(1)
    dut._log.info("up at cycle %d with link_up_cycles 300", up_at)
    assert 300 <= up_at <= 306, f"link came up at cycle {up_at}"
    assert bench.events == 1

    words = bench.tx_words[4:]
    assert all(ctrl == 1 for ctrl, _ in words), "payload word sent while idle"
    assert all(word == idle_word(0) for _, word in words), "idle word differs from the model"
    assert bench.tx_seen.errors == 0 and not bench.tx_seen.cells

    # Raise hold and look for XOFF in the idle words
    bench.hold_pattern = lambda cycle: True
    await bench.cycles(10)
    assert bench.tx_words[-1] == (1, idle_word(1)), "hold did not raise XOFF"
    bench.hold_pattern = lambda cycle: False
    await bench.cycles(10)
    assert bench.tx_words[-1] == (1, idle_word(0))
    dut._log.info("idle words and XOFF checked over %d cycles", bench.cycle)


@cocotb.test()
async def test_down_and_recover(dut):
    """pcs_ok low and loss of words take the link down at once, a clean period brings it back."""
    bench = await start(dut, link_up_cycles=200)
    await bench.bring_up()

    # PCS fault
    fault_at = bench.cycle
    bench.far.pcs_ok = False
    await bench.wait_for(lambda: bench.up_history[-1] == 0, 5, "down on pcs_ok")
    dut._log.info("down %d cycles after pcs_ok fell", bench.cycle - fault_at)
    await bench.cycles(20)
    back_at = bench.cycle
    bench.far.pcs_ok = True
    await bench.wait_for(lambda: bench.up_history[-1] == 1, 220, "up after the clean period")
    assert bench.cycle - back_at >= 200, f"up after only {bench.cycle - back_at} clean cycles"
    dut._log.info("up again %d cycles after pcs_ok returned", bench.cycle - back_at)

    # Loss of words
    lost_at = bench.cycle
    bench.far.valid = False
    await bench.cycles(60)
    assert bench.up_history[-1] == 1, "down before 64 cycles without words"
    await bench.wait_for(lambda: bench.up_history[-1] == 0, 10, "down on loss of words")
    dut._log.info("down %d cycles after words stopped", bench.cycle - lost_at)
    bench.far.valid = True
    await bench.wait_for(lambda: bench.up_history[-1] == 1, 220, "up after loss")
    assert bench.counter("down_count") == 2
    assert bench.events == 5


@cocotb.test()
async def test_tx_back_to_back(dut):
    """Queued cells of every length leave back to back with fc and a header CRC."""
    rng = random.Random("link-tx-back-to-back")
    bench = await start(dut)
    await bench.bring_up()

    data = [random_cell(rng, length=length) for length in EDGE_LENGTHS]
    data += [random_cell(rng) for _ in range(40)]
    control = [random_cell(rng, cell_type=rng.choice(CONTROL_TYPES)) for _ in range(12)]
    bench.data_cells.extend(data)
    bench.ctrl_cells.extend(control)
    total = len(data) + len(control)
    dut._log.info("queued %d data and %d control cells", len(data), len(control))

    await bench.wait_for(lambda: len(bench.tx_seen.cells) == total and not bench.data_cells,
                         total * 20, "all cells sent")
    await bench.cycles(5)
    assert bench.tx_seen.errors == 0, "transmitted words break the format"
    sent = bench.tx_seen.cells
    sent_data = [c for c in sent if unpack_header(c.header)["cell_type"] in DATA_TYPES]
    sent_ctrl = [c for c in sent if unpack_header(c.header)["cell_type"] in CONTROL_TYPES]
    for want_list, got_list in ((data, sent_data), (control, sent_ctrl)):
        assert len(got_list) == len(want_list)
        for want, got in zip(want_list, got_list):
            assert header_without_fc(got.header) == header_without_fc(want.header())
            assert unpack_header(got.header)["fc"] == 0
            assert got.payload == want.padded()

    # No idle word between the first header and the end of the last cell
    first = next(i for i, (ctrl, word) in enumerate(bench.tx_words)
                 if ctrl and unpack_header(word)["cell_type"] != 0)
    words = sum(1 + payload_words(c.length) for c in data + control)
    window = bench.tx_words[first:first + words]
    idle = sum(1 for ctrl, word in window if ctrl and unpack_header(word)["cell_type"] == 0)
    assert idle == 0, f"{idle} idle words between queued cells"
    assert bench.counter("tx_cells") == total
    dut._log.info("%d cells in %d words back to back", total, words)


@cocotb.test()
async def test_xoff_stops_next_cell(dut):
    """A far-end XOFF lets the cell in progress finish and starts no new one."""
    rng = random.Random("link-xoff")
    bench = await start(dut)
    await bench.bring_up()

    cells = [random_cell(rng, length=256) for _ in range(20)]
    bench.data_cells.extend(cells)
    await bench.cycles(60)
    stop_at = bench.cycle
    bench.far.xoff = 1
    await bench.cycles(200)
    latency = 2 + 3 + 3
    headers_after = [i for i, (ctrl, word) in enumerate(bench.tx_words)
                     if i > stop_at + latency and ctrl and unpack_header(word)["cell_type"] != 0]
    assert not headers_after, f"cells started at cycles {headers_after[:4]} under XOFF"
    stopped = len(bench.tx_seen.cells)
    dut._log.info("%d cells sent before XOFF took hold", stopped)
    assert bench.tx_seen.errors == 0, "the cell in progress was cut"

    bench.far.xoff = 0
    await bench.wait_for(lambda: len(bench.tx_seen.cells) == len(cells), 1000, "resume")
    assert [c.payload for c in bench.tx_seen.cells] == [c.padded() for c in cells]


@cocotb.test()
async def test_rx_back_to_back(dut):
    """Cells of every length and type arrive back to back and come out whole."""
    rng = random.Random("link-rx-back-to-back")
    bench = await start(dut)
    await bench.bring_up()

    cells = [random_cell(rng, length=length) for length in EDGE_LENGTHS]
    cells += [random_cell(rng, cell_type=rng.choice(DATA_TYPES + CONTROL_TYPES))
              for _ in range(250)]
    bench.far.cells.extend(cells)
    bench.ready_pattern = lambda cycle: rng.random() < 0.75
    await bench.wait_for(lambda: delivered(bench) == len(cells), 20000, "all cells")
    await bench.cycles(20)
    check_received(bench)
    assert bench.counter("rx_cells") == len(cells)
    assert bench.counter("crc_errors") == 0
    dut._log.info("%d cells received, most FIFO words %d", len(cells), bench.max_occupancy)


@cocotb.test()
async def test_data_passes_waiting_control(dut):
    """Data cells behind a control cell that is not taken keep flowing, until a second control
    cell is whole and waits in the assembly."""
    rng = random.Random("link-data-behind-control")
    bench = await start(dut)
    await bench.bring_up()
    bench.ctrl_ready_pattern = lambda cycle: False

    first_data = [random_cell(rng) for _ in range(20)]
    second_data = [random_cell(rng) for _ in range(6)]
    cells = [random_cell(rng, cell_type=CELL_STATUS)] + first_data \
        + [random_cell(rng, cell_type=CELL_CREDIT)] + second_data \
        + [random_cell(rng, cell_type=CELL_REACH)]
    bench.far.cells.extend(cells)
    await bench.wait_for(lambda: len(bench.received) == len(first_data), 4000,
                         "the data cells behind the first control cell")
    await bench.cycles(300)
    dut._log.info("%d data cells through with the control output stalled, %d FIFO words held",
                  len(bench.received), int(dut.fifo_occupancy.value))
    assert len(bench.received) == len(first_data), "data behind the second control cell moved"
    assert not bench.received_ctrl

    bench.ctrl_ready_pattern = lambda cycle: rng.random() < 0.3
    await bench.wait_for(lambda: delivered(bench) == len(cells), 4000, "every cell")
    await bench.cycles(20)
    check_received(bench)
    kinds = [kind for kind, _, _ in bench.received_log]
    assert kinds.index("control") == len(first_data), "a control cell left before the data"


@cocotb.test()
async def test_mixed_cells_both_outputs_stalled(dut):
    """Mixed data and control cells with both outputs stalled at random arrive in order on each
    output."""
    rng = random.Random("link-mixed-outputs")
    bench = await start(dut)
    await bench.bring_up()
    cells = [random_cell(rng, cell_type=rng.choice(DATA_TYPES + CONTROL_TYPES))
             for _ in range(400)]

    # Give some control cells other lengths, of which the control output keeps 64 bytes
    for index in range(0, len(cells), 10):
        if cells[index].cell_type in CONTROL_TYPES:
            cells[index].length = rng.randint(1, 256)
            cells[index].payload = rng.randbytes(cells[index].length)
    bench.far.cells.extend(cells)
    bench.ready_pattern = lambda cycle: rng.random() < 0.6
    bench.ctrl_ready_pattern = lambda cycle: rng.random() < 0.2
    await bench.wait_for(lambda: delivered(bench) == len(cells), 40000, "all cells")
    await bench.cycles(20)
    check_received(bench)
    assert bench.counter("rx_cells") == len(cells)
    dut._log.info("%d data and %d control cells, most FIFO words %d", len(bench.received),
                  len(bench.received_ctrl), bench.max_occupancy)


def corrupt_bit(word, bit):
    return word ^ (1 << bit)


@cocotb.test()
async def test_rx_errors_counted(dut):
    """Bad CRCs and framing errors drop the cell and count one error each."""
    rng = random.Random("link-rx-errors")
    bench = await start(dut)
    await bench.bring_up()

    def good():
        return random_cell(rng).words()

    bad_header = good()
    bad_header[0] = (1, corrupt_bit(bad_header[0][1], 100))
    bad_payload = good()
    bad_payload[2] = (0, corrupt_bit(bad_payload[2][1], 7))
    cut_by_idle = good()[:3] + [(1, idle_word(0))]
    cut_by_header = good()[:3] + good()
    stray_word = [(1, idle_word(0)), (0, rng.getrandbits(128))]
    bad_type = [(1, pack_header(cell_type=6, length=64))] + good()[1:]
    extra_word = good() + [(0, rng.getrandbits(128))]
    bad_idle = [(1, corrupt_bit(idle_word(0), 3)), (0, 5), (0, 6)]
    cases = {"bad header CRC": bad_header, "bad payload CRC": bad_payload,
             "cut by idle": cut_by_idle, "cut by header": cut_by_header,
             "stray payload word": stray_word, "bad type": bad_type,
             "extra payload word": extra_word, "bad idle CRC": bad_idle}

    for name, words in cases.items():
        errors_before = bench.expected_rx.errors
        bench.far.raw.append(good())
        bench.far.raw.append(words)
        bench.far.raw.append(good())
        await bench.cycles(1100)
        dut._log.info("%s: model counts %d error(s), link counts %d in total", name,
                      bench.expected_rx.errors - errors_before, bench.counter("crc_errors"))
        assert bench.expected_rx.errors == errors_before + 1
        assert bench.counter("crc_errors") == bench.expected_rx.errors
    check_received(bench)
    assert bench.up_history[-1] == 1, "spaced errors took the link down"


@cocotb.test()
async def test_error_burst(dut):
    """Four errors within 1,024 cycles take the link down, three do not."""
    rng = random.Random("link-error-burst")
    bench = await start(dut)
    await bench.bring_up()

    def bad_cell():
        words = random_cell(rng).words()
        words[1] = (0, corrupt_bit(words[1][1], 0))
        return words

    for _ in range(3):
        bench.far.raw.append(bad_cell())
        await bench.cycles(300)
    await bench.cycles(200)
    assert not burst_in(bench.expected_rx.error_times)
    assert bench.up_history[-1] == 1, "three errors took the link down"
    await bench.cycles(1100)

    for _ in range(4):
        bench.far.raw.append(bad_cell())
        await bench.cycles(250)
    assert burst_in(bench.expected_rx.error_times)
    assert bench.counter("down_count") == 1, "four errors in a window left the link up"
    last_error = bench.expected_rx.error_times[-1]
    down_at = next(i for i in range(last_error, len(bench.up_history))
                   if bench.up_history[i] == 0)
    dut._log.info("down %d cycles after the fourth error was sent", down_at - last_error)
    assert down_at - last_error <= 8
    assert bench.counter("crc_errors") == 7


@cocotb.test()
async def test_cells_around_error_burst(dut):
    """Good cells just before and after four corrupt cells in a row are delivered whole while the
    receiver lags, so rewinds meet a held header of a good cell."""
    rng = random.Random("link-burst-neighbours")
    bench = await start(dut, link_up_cycles=300)
    await bench.bring_up()

    def any_cell():
        return random_cell(rng, cell_type=rng.choice(DATA_TYPES + CONTROL_TYPES))

    def bad_cell():
        words = any_cell().words()
        index = rng.randrange(1, len(words))
        words[index] = (0, corrupt_bit(words[index][1], rng.randrange(128)))
        return words

    # Send good cells, the four corrupt ones straight behind them, then more good cells
    good = 0
    for burst, ready in enumerate((0.9, 0.5, 0.15, 0.05)):
        bench.ready_pattern = lambda cycle, ready=ready: rng.random() < ready
        bench.far.cells.extend(any_cell() for _ in range(6))
        await bench.wait_for(lambda: not bench.far.cells and not bench.far.words, 20000,
                             f"the good cells ahead of burst {burst}")
        bench.far.raw.extend(bad_cell() for _ in range(4))
        bench.far.cells.extend(any_cell() for _ in range(60))
        good += 66
        await bench.wait_for(lambda: delivered(bench) == good, 40000,
                             f"every good cell of burst {burst}")
        await bench.cycles(1200)
        dut._log.info("burst %d with the output ready %.2f of the time: %d cells delivered", burst,
                      ready, delivered(bench))
    check_received(bench)
    assert bench.counter("crc_errors") == 16
    assert bench.counter("down_count") == 4


@cocotb.test()
async def test_fifo_no_overflow(dut):
    """Sustained XOFF round trips with a busy transmitter never overflow the receive FIFO."""
    rng = random.Random("link-fifo-round-trip")
    bench = await start(dut, wire_delay=20)
    await bench.bring_up()

    bench.data_cells.extend(random_cell(rng, length=256) for _ in range(700))
    cells = [random_cell(rng, length=256) for _ in range(600)]
    bench.far.cells.extend(cells)
    bench.ready_pattern = lambda cycle: (cycle % 700) >= 400
    bench.hold_pattern = lambda cycle: 2000 <= (cycle % 5000) < 2300
    xoff_cycles = 0

    def done():
        nonlocal xoff_cycles
        xoff_cycles += bench.far.seen_xoff
        return len(bench.received) == len(cells)

    await bench.wait_for(done, 40000, "all cells through the stalls")
    await bench.cycles(20)
    check_received(bench)
    assert bench.counter("crc_errors") == 0
    assert bench.max_occupancy <= FIFO_WORDS
    assert xoff_cycles > 1000, "the far end never saw XOFF"
    dut._log.info("%d cells, far end held off for %d cycles, most FIFO words %d of %d",
                  len(cells), xoff_cycles, bench.max_occupancy, FIFO_WORDS)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A core reset in mid-traffic sends XON idle words, clears the link and it recovers."""
    rng = random.Random("link-reset-in-traffic")
    bench = await start(dut)
    await bench.bring_up()
    bench.far.cells.extend(random_cell(rng) for _ in range(200))
    bench.data_cells.extend(random_cell(rng) for _ in range(100))
    await bench.cycles(300)
    dut._log.info("reset after %d cells received and %d sent", len(bench.received),
                  len(bench.tx_seen.cells))
    bench.reset(12)
    await bench.cycles(14)
    assert bench.reset_words, "no word sampled during reset"
    assert all(w == (1, idle_word(0)) for w in bench.reset_words[1:]), "reset words not XON idle"
    assert bench.up_history[-1] == 0, "link up right after reset"
    assert bench.counter("rx_cells") == 0 and bench.counter("tx_cells") == 0

    await bench.bring_up()
    cells = [random_cell(rng) for _ in range(40)]
    bench.data_cells.extend(cells)
    await bench.wait_for(lambda: not bench.far.cells and not bench.far.words, 20000,
                         "far end drained")
    await bench.wait_for(lambda: len(bench.tx_seen.cells) >= len(cells), 2000, "cells sent")
    await bench.cycles(40)
    check_received(bench)
    assert bench.counter("crc_errors") == bench.expected_rx.errors
    assert [c.payload for c in bench.tx_seen.cells] == [c.padded() for c in cells]
    dut._log.info("%d cells received after reset, %d errors from the cut cell",
                  len(bench.received), bench.expected_rx.errors)


@cocotb.test()
async def test_reset_idle_at_once(dut):
    """The words turn to XON idle as rst_n falls, ahead of the edge that resets the link."""
    rng = random.Random("link-reset-at-once")
    bench = await start(dut)
    await bench.bring_up()
    bench.data_cells.extend(random_cell(rng, CELL_UNICAST, 256) for _ in range(20))
    await bench.wait_for(lambda: len(bench.tx_seen.cells) >= 2, 2000, "two cells sent")
    dut._log.info("%d cells sent, reset while the next one is on the link",
                  len(bench.tx_seen.cells))

    # Sample the word of this cycle right after rst_n falls
    bench.reset(12)
    await bench.next_cycle()
    assert not int(dut.rst_n.value), "rst_n not low"
    word = (int(dut.tx_ctrl.value), int(dut.tx_word.value))
    assert word == (1, idle_word(0)), f"word {word[1]:032x} ctrl {word[0]} sent with rst_n low"
    await bench.cycles(14)
    assert all(w == (1, idle_word(0)) for w in bench.reset_words), "reset words not XON idle"
    dut._log.info("%d words in reset, all XON idle", len(bench.reset_words))


@cocotb.test()
async def test_word_loss_timing(dut):
    """A gap of 63 empty cycles keeps the link up, 64 take it down exactly three cycles later."""
    bench = await start(dut, link_up_cycles=100)
    await bench.bring_up()

    async def gap(empty, pcs=False):
        # Leave out words for a number of cycles, then send idle words again
        start_cycle = bench.cycle
        if pcs:
            bench.far.pcs_ok = False
        else:
            bench.far.valid = False
        await bench.cycles(empty)
        bench.far.pcs_ok = True
        bench.far.valid = True
        await bench.cycles(8)
        return start_cycle

    # Count cycles as the bench does, up_history[c] is up in the cycle the bench drives as c
    first = await gap(1, pcs=True)
    history = bench.up_history
    dut._log.info("pcs_ok low for one cycle: up %s", history[first:first + 5])
    assert history[first + 1] == 1 and history[first + 2] == 0, "down not two cycles after pcs_ok"
    await bench.bring_up()

    # One word short of the loss limit
    first = await gap(63)
    history = bench.up_history
    dut._log.info("63 empty cycles: up %s", history[first + 60:first + 70])
    assert all(history[first:]), "link went down after 63 empty cycles"

    # Exactly the loss limit
    first = await gap(64)
    history = bench.up_history
    last_empty = first + 63
    dut._log.info("64 empty cycles: up %s", history[last_empty - 2:last_empty + 6])
    assert all(history[first:last_empty + 3]), "link went down before the loss time"
    assert history[last_empty + 3] == 0, "link not down three cycles after the 64th empty cycle"
    assert bench.counter("down_count") == 2
    await bench.bring_up()
    dut._log.info("word loss timing checked, %d link events", bench.events)

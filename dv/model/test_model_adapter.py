"""Adapter reference model checks"""

import random

from adapter_model import (CUT_TOKEN_CAP, CUT_TOKENS_PER_CREDIT, AdapterModel, Packet, pack, segment,
                           split_packed)
from cell_codec import (
    CELL_MCAST, CELL_REACH, CELL_STATUS, CELL_UNICAST, MAX_PKT_BYTES, SEQ_MASK, Cell, credit_payload,
    control_cell, parse_reach, parse_status, status_payload,
)
from system_config import SystemConfig


def data_of(length, seed):
    rng = random.Random(seed)
    return bytes(rng.getrandbits(8) for _ in range(length))


def model(adapter=0, **config_args):
    config = SystemConfig(system_size=4, **config_args)
    sent = []
    adapter_model = AdapterModel(adapter, config)
    adapter_model.sent_links = []

    def send(link, cell, now):
        sent.append(cell)
        adapter_model.sent_links.append(link)

    adapter_model.send = send
    return adapter_model, sent


def test_segment_sizes():
    for length, cells in ((1, 1), (256, 1), (257, 2), (9216, 36)):
        print(f"segment {length} bytes")
        out = segment(Packet(data=data_of(length, length), dest=1))
        assert len(out) == cells
        assert out[0].sop and out[-1].eop and not any(c.poison for c in out)
        assert b"".join(c.payload for c in out) == data_of(length, length)
        assert sum(c.length for c in out) == length


def test_segment_over_length_and_abort():
    out = segment(Packet(data=data_of(MAX_PKT_BYTES + 300, 1), dest=1))
    assert len(out) == 36 and out[-1].eop and out[-1].poison
    assert not any(c.poison for c in out[:-1])
    out = segment(Packet(data=data_of(600, 2), dest=1, abort=1))
    assert [c.poison for c in out] == [0, 0, 1]


def test_pack_offsets_round_trip():
    packets = [Packet(data=data_of(n, n), dest=1) for n in (70, 1, 120)]
    cell = pack(packets)
    assert (cell.length, cell.offset2, cell.offset3) == (191, 70, 71)
    assert split_packed(cell.length, cell.offset2, cell.offset3) == [70, 1, 120]
    assert split_packed(100, 0, 0) == [100]
    assert split_packed(100, 40, 0) == [40, 60]


def test_packing_rules():
    adapter, _ = model()
    for index in range(4):
        adapter.offer(Packet(data=data_of(60, index), dest=1, port=0, tclass=2), now=index)
    adapter.offer(Packet(data=data_of(60, 9), dest=1, port=1, tclass=2), now=4)
    adapter.offer(Packet(data=data_of(200, 10), dest=1, port=1, tclass=2), now=5)
    queue = adapter.voqs[adapter.config.voq_base(1, 0) + 2]
    assert [len(cells) for cells, _, _ in queue.packets] == [1, 1]
    first = queue.packets[0][0][0]
    assert (first.length, first.offset2, first.offset3) == (180, 60, 120)
    other = adapter.voqs[adapter.config.voq_base(1, 1) + 2]
    assert [cells[0].length for cells, _, _ in other.packets] == [60, 200]


def test_admission_drops():
    adapter, _ = model()
    assert adapter.offer(Packet(data=b"x" * 300, dest=9, port=0), 0) == "unmapped"
    adapter.depth_limit = 2
    assert adapter.offer(Packet(data=b"x" * 600, dest=1, port=0), 0) is None
    assert adapter.offer(Packet(data=b"x" * 600, dest=1, port=0), 10) == "depth"
    adapter.free_buffers = 39
    assert adapter.offer(Packet(data=b"x" * 600, dest=2, port=0), 20) == "reserve"
    assert adapter.counters["drop_unmapped"] == adapter.counters["drop_depth"] == 1


def test_reserve_floor():
    adapter, _ = model()
    print(f"RESERVE resets to {adapter.reserve}")
    assert adapter.reserve == 43

    # Refuse below RESERVE and admit at it
    adapter.free_buffers = 42
    assert adapter.offer(Packet(data=b"x" * 9216, dest=1, port=0), 0) == "reserve"
    adapter.free_buffers = 43
    assert adapter.offer(Packet(data=b"x" * 9216, dest=1, port=0), 10) is None
    assert adapter.free_buffers == 7
    assert adapter.counters["drop_reserve"] == 1

    # Keep the least value against lower writes
    for written, kept in ((0, 43), (42, 43), (60, 60)):
        adapter.set_reserve(written)
        assert adapter.reserve == kept, f"RESERVE written {written} holds {adapter.reserve}"


def test_reserve_counts_cells_ahead():
    adapter, _ = model()
    adapter.config.timers["pack_hold"] = 4

    # Count a maximum packet ahead in full at the next first beat
    adapter.free_buffers = 80
    assert adapter.offer(Packet(data=b"x" * 9216, dest=1, port=0), 0) is None
    assert adapter.offer(Packet(data=b"x" * 9216, dest=1, port=1), 1) is None
    assert adapter.offer(Packet(data=b"x" * 256, dest=1, port=2), 2) == "reserve"
    print(f"two maximum packets from 80 free leave {adapter.free_buffers}")
    assert adapter.free_buffers == 8

    # Count an open packed cell as taken
    adapter.free_buffers = 44
    assert adapter.offer(Packet(data=b"x" * 100, dest=1, port=0), 10) is None
    assert adapter.free_buffers == 43, "the open packed cell is not counted"
    assert adapter.offer(Packet(data=b"x" * 50, dest=1, port=0), 11) is None
    assert adapter.free_buffers == 43, "a packet that joins the packed cell took a buffer"
    assert adapter.offer(Packet(data=b"x" * 100, dest=2, port=0), 12) is None
    assert adapter.offer(Packet(data=b"x" * 100, dest=1, port=1), 13) == "reserve"
    print(f"packed cells from 44 free leave {adapter.free_buffers}")
    assert adapter.free_buffers == 42
    assert adapter.counters["drop_reserve"] == 2


def give_credit(adapter, voq, granted, source=1):
    payload = credit_payload(adapter.session, [(voq, granted)])
    adapter.on_credit(control_cell(4, source, adapter.adapter_id, payload))


def test_start_rules():
    adapter, _ = model()
    adapter.running_at = 0
    voq = adapter.config.voq_base(1, 0)
    adapter.offer(Packet(data=b"a" * 1000, dest=1, port=0), 0)
    adapter.offer(Packet(data=b"b" * 1000, dest=1, port=0), 1)
    adapter.start_packets(2)
    assert adapter.voqs[voq].dequeued == 0
    give_credit(adapter, voq, 1)
    adapter.start_packets(3)
    print("idle start lets the first packet overdraw")
    assert adapter.voqs[voq].dequeued == 16
    adapter.start_packets(4)
    assert adapter.voqs[voq].dequeued == 16
    give_credit(adapter, voq, 31)
    adapter.start_packets(5)
    assert adapter.voqs[voq].dequeued == 16
    give_credit(adapter, voq, 32)
    adapter.start_packets(6)
    assert adapter.voqs[voq].dequeued == 32
    seqs = [c.seq for c in adapter.tx_fifo[1]]
    assert seqs == list(range(8))


def test_credit_session_and_serial_check():
    adapter, _ = model()
    voq = 5
    adapter.on_credit(control_cell(4, 1, 0, credit_payload(adapter.session + 1, [(voq, 10)])))
    assert adapter.voqs[voq].credit == 0
    give_credit(adapter, voq, 10)
    give_credit(adapter, voq, 5)
    assert adapter.voqs[voq].credit == 10
    assert adapter.counters["credits_ignored"] == 2


def unicast(seq, sop=1, eop=1, source=1, tclass=0, epoch=0, data=b"p"):
    return Cell(cell_type=CELL_UNICAST, source=source, dest=0, tclass=tclass, seq=seq & SEQ_MASK,
                epoch=epoch, sop=sop, eop=eop, length=len(data), payload=data).seal()


def started_context(adapter, expected, source=1, tclass=0):
    context = adapter.contexts[(source, tclass)]
    context.known = True
    context.expected = expected
    adapter.peer_epoch[source] = 0
    return context


def test_reorder_in_order_release_and_duplicates():
    adapter, _ = model()
    started_context(adapter, 100)
    for seq in (102, 101, 100, 101, 103):
        adapter.receive(unicast(seq, data=bytes([seq])), 0, seq)
    assert [d.data for d in adapter.delivered] == [bytes([s]) for s in (100, 101, 102, 103)]
    assert adapter.counters["duplicates"] == 1


def test_gap_straddling_sequence_wrap():
    adapter, _ = model()
    started_context(adapter, 0xFFFD)
    adapter.receive(unicast(0xFFFD, sop=1, eop=0, data=b"A"), 0, 0)
    adapter.receive(unicast(0x0000, sop=0, eop=1, data=b"C"), 0, 10)
    adapter.receive(unicast(0x0001, sop=1, eop=1, data=b"D"), 0, 12)
    adapter.run_timers(10 + 1699)
    assert adapter.delivered == []
    adapter.run_timers(10 + 1700)
    print("gap timeout skips across the wrap to the next start of packet")
    assert [d.data for d in adapter.delivered] == [b"D"]
    assert adapter.contexts[(1, 0)].expected == 2
    assert adapter.counters["gap_timeouts"] == 1


def test_open_timeout_and_peer_reset():
    adapter, _ = model()
    started_context(adapter, 7)
    adapter.receive(unicast(7, sop=1, eop=0, data=b"A"), 0, 0)
    adapter.run_timers(27199)
    assert adapter.contexts[(1, 0)].open is not None
    adapter.run_timers(27200)
    assert adapter.contexts[(1, 0)].open is None
    adapter.receive(unicast(9, sop=1, eop=1, data=b"X"), 0, 27300)
    adapter.receive(unicast(8, sop=0, eop=1, data=b"B"), 0, 27301)
    assert [d.data for d in adapter.delivered] == [b"X"]
    adapter.receive(unicast(0, sop=1, eop=1, epoch=1, data=b"N"), 0, 27400)
    print("epoch change restarts the context at sequence 0")
    assert [d.data for d in adapter.delivered] == [b"X", b"N"]
    assert adapter.counters["peer_resets"] == 1


def test_unknown_start_waits_for_skew():
    adapter, _ = model()
    adapter.receive(unicast(501, sop=0, eop=1, data=b"B"), 0, 0)
    adapter.receive(unicast(503, sop=1, eop=1, data=b"D"), 0, 5)
    adapter.receive(unicast(502, sop=1, eop=1, data=b"C"), 0, 9)
    hold = adapter.config.timers["skew_hold"]
    adapter.run_timers(hold - 1)
    assert adapter.delivered == []
    adapter.run_timers(hold)
    assert [d.data for d in adapter.delivered] == [b"C", b"D"]


def test_reset_counts_what_it_discards():
    adapter, _ = model()
    adapter.running_at = 0

    # Hold a packed cell of three packets and one two-cell packet in the skew hold
    packed = pack([Packet(data=data_of(n, n), dest=0) for n in (40, 50, 60)])
    packed.cell_type, packed.source = CELL_UNICAST, 1
    adapter.receive(packed.seal(), 0, 0)
    adapter.receive(unicast(1, sop=1, eop=0, data=b"A"), 0, 3)
    adapter.receive(unicast(2, sop=0, eop=1, data=b"B"), 0, 5)

    # Queue two packets toward adapter 1 and start one of them part way
    voq = adapter.config.voq_base(1, 0)
    adapter.offer(Packet(data=b"a" * 600, dest=1, port=0), 10)
    adapter.offer(Packet(data=b"b" * 600, dest=1, port=0), 11)
    give_credit(adapter, voq, 10)
    adapter.start_packets(12)
    adapter.tx_fifo[1].popleft()

    print("core reset before the skew hold ends")
    adapter.reset(100)
    adapter.run_timers(100 + adapter.config.timers["skew_hold"])
    assert adapter.delivered == []
    assert adapter.counters["reset_rx_discards"] == 4
    assert adapter.counters["reset_tx_discards"] == 2


def test_status_adoption_and_grants():
    adapter, _ = model(adapter=1)
    adapter.running_at = 0
    source = 0
    first_flow = adapter.config.flow_base(source, 0)
    first_voq = adapter.config.voq_base(1, 0)
    pairs = [(100, 40)] + [(0, 0)] * 7
    status = control_cell(CELL_STATUS, source, 1, status_payload(first_flow, first_voq, 3, pairs))
    adapter.receive(status, 0, 0)
    flow = adapter.flows[first_flow]
    assert (flow.requested, flow.granted, flow.session) == (100, 40, 3)
    adapter.grant(1000, 65536 * 4 // adapter.config.port_rate)
    assert flow.granted == 104
    adapter.flush_credits()
    credit = adapter.ctrl_fifo[-1]
    assert credit.dest == source
    print("stale session in a status re-adopts the flow")
    status = control_cell(CELL_STATUS, source, 1, status_payload(first_flow, first_voq, 4,
                                                                  [(8, 0)] + [(0, 0)] * 7))
    adapter.receive(status, 0, 2000)
    assert (flow.requested, flow.granted, flow.session) == (8, 0, 4)


def test_shaper_charge_adoption_and_race():
    adapter, _ = model(adapter=1)
    adapter.running_at = 0
    source = 0
    first_flow = adapter.config.flow_base(source, 0)
    first_voq = adapter.config.voq_base(1, 0)
    port = adapter.flow_table[first_flow].port
    unit = 65536 // 32

    def show(session, enqueued, credit, now):
        pairs = [(enqueued, credit)] + [(0, 0)] * 7
        payload = status_payload(first_flow, first_voq, session, pairs)
        adapter.receive(control_cell(CELL_STATUS, source, 1, payload), 0, now)

    print("adoptions of every kind charge nothing")
    show(3, 10, 30, 0)
    show(4, 25, 0, 1)
    show(4, 60, 50, 2)
    assert adapter.shaper[port] == 0

    print("a status that shows idle credit spent charges the spent part")
    show(5, 10, 30, 3)
    show(5, 25, 30, 4)
    assert adapter.shaper[port] == -15 * unit

    print("a grant and a status close together charge the advance of the older of R and G")
    show(6, 110, 100, 5)
    adapter.shaper[port] = 65536
    adapter.grant(6, 0)
    flow = adapter.flows[first_flow]
    assert flow.granted == 132
    show(6, 140, 100, 7)
    assert adapter.shaper[port] == 65536 - 32 * unit


def test_status_cells_carry_counts():
    adapter, _ = model()
    adapter.running_at = 0
    adapter.offer(Packet(data=b"q" * 700, dest=2, port=1, tclass=3), 0)
    status = [c for c in adapter.ctrl_fifo if c.cell_type == CELL_STATUS][-1]
    message = parse_status(status.payload)
    assert status.dest == 2
    assert message["first_voq"] == adapter.config.voq_base(2, 1)
    assert message["first_flow"] == adapter.config.flow_base(0, 1)
    assert message["entries"][3] == (11, 0)


def statuses_of(adapter, voq):
    first = voq - voq % 8
    cells = [c for c in adapter.ctrl_fifo if c.cell_type == CELL_STATUS
             and parse_status(c.payload)["first_voq"] == first]
    adapter.ctrl_fifo.clear()
    return [parse_status(c.payload)["entries"][voq - first] for c in cells]


def test_idle_credit_forfeit():
    adapter, _ = model()
    adapter.running_at = 0
    periods = adapter.config.timers["forfeit"]
    voq = adapter.config.voq_base(1, 2) + 3
    adapter.offer(Packet(data=b"f" * 1000, dest=1, port=2, tclass=3), 0)
    give_credit(adapter, voq, 40)
    adapter.start_packets(1)
    queue = adapter.voqs[voq]
    assert (queue.enqueued, queue.dequeued, queue.credit) == (16, 16, 40)

    # Hold the credit until the visit where the quiet count reaches the setting
    for _ in range(periods - 1):
        adapter.refresh(0)
    assert (queue.enqueued, queue.dequeued) == (16, 16)
    adapter.ctrl_fifo.clear()
    adapter.refresh(0)
    print("idle credit forfeited at visit", periods, "after the last enqueue")
    assert (queue.enqueued, queue.dequeued, queue.credit) == (40, 40, 40)
    assert adapter.counters["forfeited_units"] == 24
    assert statuses_of(adapter, voq) == [(16, 40)]
    adapter.refresh(0)
    assert statuses_of(adapter, voq) == [(40, 40)]

    # A credit in flight raises C again, and it is forfeited N visits after the last forfeit
    give_credit(adapter, voq, 50)
    for _ in range(periods - 2):
        adapter.refresh(0)
    assert queue.enqueued == 40
    adapter.refresh(0)
    assert (queue.enqueued, queue.dequeued) == (50, 50)

    # An enqueue restarts the count, and an overdraft is never forfeited
    give_credit(adapter, voq, 60)
    for _ in range(periods - 1):
        adapter.refresh(0)
    adapter.offer(Packet(data=b"g" * 2000, dest=1, port=2, tclass=3), 5)
    adapter.start_packets(6)
    assert (queue.enqueued, queue.dequeued) == (82, 82)
    for _ in range(2 * periods):
        adapter.refresh(0)
    assert adapter.counters["forfeits"] == 2 and queue.credit == 60


def test_one_forfeit_per_group_visit():
    adapter, _ = model()
    adapter.running_at = 0
    periods = adapter.config.timers["forfeit"]
    first = adapter.config.voq_base(2, 0)
    for tclass in (1, 4):
        adapter.offer(Packet(data=b"k" * 1000, dest=2, port=0, tclass=tclass), 0)
        give_credit(adapter, first + tclass, 32)
    adapter.start_packets(1)
    for _ in range(periods):
        adapter.refresh(0)
    held = [adapter.voqs[first + t].credit - adapter.voqs[first + t].dequeued for t in (1, 4)]
    print("after the dormant visit the VOQs hold", held)
    assert held == [0, 16]
    adapter.refresh(0)
    assert [adapter.voqs[first + t].enqueued for t in (1, 4)] == [32, 32]

    # Quiet groups are sent at every dormant visit even with nothing to forfeit
    adapter.ctrl_fifo.clear()
    for _ in range(periods):
        adapter.refresh(0)
    sent = {parse_status(c.payload)["first_voq"] for c in adapter.ctrl_fifo
            if c.cell_type == CELL_STATUS}
    assert sent == {group * 8 for group in adapter.groups}


def test_forfeit_disabled():
    adapter, _ = model()
    adapter.config.timers["forfeit"] = 0
    voq = adapter.config.voq_base(1, 0)
    adapter.offer(Packet(data=b"h" * 100, dest=1, port=0), 0)
    adapter.offer(Packet(data=b"i" * 300, dest=1, port=0), 1)
    give_credit(adapter, voq, 32)
    adapter.start_packets(2)
    for _ in range(20):
        adapter.refresh(0)
    assert adapter.voqs[voq].enqueued == 7 and adapter.counters["forfeits"] == 0


def test_mesh_beacons():
    adapter, sent = model(adapter=2)
    adapter.running_at = 0
    adapter.mesh = True
    adapter.refresh(0)
    adapter.transmit(0, None)
    beacons = [c for c in sent if c.cell_type == CELL_REACH]
    assert len(beacons) == adapter.links
    reach = parse_reach(beacons[0].payload)
    print("beacon", reach)
    assert reach["reach"] == 1 << 2 and reach["sender"] == 2 and reach["from_adapter"] == 1


def multicast(index, tag=3, sop=0, eop=0, data=b"m"):
    return Cell(cell_type=CELL_MCAST, source=1, dest=7, tclass=2, seq=tag << 6 | index, sop=sop,
                eop=eop, length=len(data), payload=data).seal()


def test_multicast_timeout_runs_from_the_last_cell():
    adapter, _ = model(mc_groups={7: {0: 1}})
    gap = adapter.config.timers["gap_timeout"]

    # Keep a packet open past the gap timeout with one cell every gap - 1 cycles
    adapter.receive(multicast(0, sop=1, data=b"A"), 0, 0)
    adapter.run_timers(gap - 1)
    adapter.receive(multicast(1, data=b"B"), 0, gap - 1)
    adapter.run_timers(2 * gap - 2)
    adapter.receive(multicast(2, eop=1, data=b"C"), 0, 2 * gap - 2)
    print(f"cells at 0, {gap - 1} and {2 * gap - 2}: {[d.data for d in adapter.delivered]}")
    assert [d.data for d in adapter.delivered] == [b"ABC"]

    # Discard a packet whose next cell is a whole gap timeout late
    adapter.receive(multicast(0, tag=4, sop=1, data=b"D"), 0, 3 * gap)
    adapter.run_timers(4 * gap)
    adapter.receive(multicast(1, tag=4, eop=1, data=b"E"), 0, 4 * gap)
    assert adapter.counters["mc_discards"] == 2
    assert len(adapter.delivered) == 1


def test_unicast_spreads_evenly_over_named_links():
    adapter, sent = model()
    adapter.running_at = 0
    named = range(6)
    for link in range(adapter.links):
        adapter.reach_rows[link] = (0b1111 if link in named else 0b1101, 0)

    # Send one cell for adapter 1 a tick, as a source that sends it little does
    for tick in range(600):
        now = 32 * tick
        adapter.reach_rows = [(row, now) for row, _ in adapter.reach_rows]
        adapter.tx_fifo[1].append(unicast(tick, source=0))
        adapter.transmit(now, None)
    counts = [adapter.sent_links.count(link) for link in range(adapter.links)]
    print(f"cells for adapter 1 by link: {counts}")
    assert sum(counts) == 600 and all(counts[link] == 100 for link in named)


def test_control_spreads_evenly_over_named_links():
    adapter, sent = model()
    adapter.running_at = 0
    named = range(6)
    rng = random.Random("control-spread")
    for link in range(adapter.links):
        adapter.reach_rows[link] = (0b1111 if link in named else 0b1101, 0)

    # Queue status cells for adapter 1, which the top links leave out, among cells for adapter 2
    for tick in range(600):
        now = 32 * tick
        adapter.reach_rows = [(row, now) for row, _ in adapter.reach_rows]
        adapter.ctrl_fifo.append(control_cell(CELL_STATUS, 0, 1, bytes(64)))
        for _ in range(rng.randrange(3)):
            adapter.ctrl_fifo.append(control_cell(CELL_STATUS, 0, 2, bytes(64)))
        adapter.transmit(now, None)
    counts = [sum(1 for cell, link in zip(sent, adapter.sent_links) if cell.dest == 1
                  and link == number) for number in range(adapter.links)]
    print(f"status cells for adapter 1 by link: {counts}")
    assert sum(counts) == 600 and all(counts[link] == 100 for link in named)


def test_held_cut_grants_take_tokens_in_turn():
    adapter, _ = model(adapter=1, idle_budget=0, shaper_rate=256)
    adapter.running_at = 0
    source = 0
    first_flow = adapter.config.flow_base(source, 0)
    first_voq = adapter.config.voq_base(1, 0)
    port = adapter.flow_table[first_flow].port
    flows = [adapter.flows[first_flow + index] for index in range(3)]
    requests = [100, 100, 100]

    def show(now):
        pairs = [(requests[index], max(flows[index].granted, 100)) for index in range(3)]
        pairs += [(0, 0)] * 5
        payload = status_payload(first_flow, first_voq, 5, pairs)
        adapter.receive(control_cell(CELL_STATUS, source, 1, payload), 0, now)

    # Adopt the three flows with nothing requested, then let flows 0 and 1 ask for 4 units every
    # refresh period while flow 2 asks once
    show(0)
    requests = [104, 104, 104]
    show(1)
    granted_at = None
    cuts = 0
    for now in range(8, 20 * 425, 8):
        if now % 425 < 8:
            requests[0] += 4
            requests[1] += 4
            show(now)
        before = [flow.granted for flow in flows]
        adapter.grant(now, 8)
        cuts += sum(flow.granted != old for flow, old in zip(flows, before))
        if granted_at is None and flows[2].granted == 104:
            granted_at = now
    print(f"flow 2 granted at cycle {granted_at}, {cuts} cut grants in {now} cycles")
    token_period = 65536 // (256 * CUT_TOKENS_PER_CREDIT)
    tokens = now // token_period
    assert granted_at is not None and granted_at <= 256 + 3 * token_period + 8, \
        f"flow 2 waited until {granted_at} for a cut token"
    assert cuts <= tokens + CUT_TOKEN_CAP, f"{cuts} cut grants against {tokens} tokens"
    assert port == 0

Packet ingress
==============

``afa_pkt_in`` takes packets from ``s_axis`` at one beat a cycle, decides admission at the first
beat, cuts every beat into one cell, packs runs of small packets, adds the payload CRC-32 and hands
the cells to ``afa_ibuf`` on ``enq``. This guide gives the rules you need to drive and check the
unit beyond the interface specification.

Pipeline
--------

A beat accepted at ``s_axis`` in cycle *t* is presented on ``enq`` in cycle *t* + 7 when no
packed cell is held. The stages are:

=====  ================================================================================
Cycle  Work
=====  ================================================================================
t      beat accepted, system-port lookup issued from ``s_axis_tuser`` on a first beat
t+1    bytes masked by ``s_axis_tkeep``, byte count, class map, VOQ = base + offset
t+2    admission query (``adm.query_*``) for a first beat that is mapped, in a class below
       the class count and not for an aged-out destination
t+4    admission answer and reserve decision sampled, segmentation and packing
t+5    cell register
t+6    raw CRC of the 256-byte cell
t+7    CRC corrected for the payload words sent, cell on ``enq``
=====  ================================================================================

``s_axis_tready`` is a register. It is high one cycle after ``cfg.running`` and ``enq.ready`` are
both high and drops in the cycle ``rst_n`` falls. When ``cfg.running`` falls inside a packet, it
stays high until the packet's last beat has been accepted. ``afa_ibuf`` holds ``enq.ready`` low only while
it clears its tables after reset, so this never stops traffic in operation. The unit never holds
a cell back, and its checker flags a cell offered while ``enq.ready`` is low.

Admission
---------

A unicast packet is mapped when its system-port index {adapter, port} is below ``sysports`` and the
entry is valid. Its VOQ is the entry's VOQ base plus ``CLASS_MAP`` offset of its class, modulo
2,048. The mapped class (the ``CLASS_MAP`` offset) is the class of every cell of the packet. A
multicast packet needs no entry, and its ``voq`` field is the mapped class. A dropped packet is
counted once, by the first reason that applies, in this order:

==============  ==================================================================
Counter         Reason
==============  ==================================================================
DROP_CLASS      ``tclass`` from the sideband not below ``cfg.class_count``
DROP_UNMAPPED   index out of range or entry not valid
DROP_AGED       unicast, and the destination adapter is aged out
DROP_DEPTH      ``adm.answer_over_limit`` for the query
DROP_RESERVE    fewer free buffers than ``RESERVE`` once the earlier cells are taken (below)
==============  ==================================================================

The class count is compared with the class of the sideband, before the class map. The first
three reasons are decided without an admission query.

The reserve decision counts the free buffers as the interface specification gives them (Admission
and queueing). ``adm.free_low`` and ``adm.free_spare`` count a cell only from the third cycle after
``enq`` takes it, so the unit keeps its own count of the cells that it has started in segmentation
and that the levels do not yet count. A beat that is kept starts a cell, except a packet that joins
a packed cell, which was counted when it opened. The packet is refused when ``adm.free_low`` is set
or these cells exceed ``adm.free_spare``. The comparison is registered in the cycle before the
first beat reaches segmentation. Both outcomes for a cell started in that cycle are compared in
advance, so the cell of the beat just ahead is counted without lengthening the segmentation path.

The aged state of every destination adapter comes from ``afa_isched`` (``aged.dest``), the same
register the scheduler uses to flush and hold the destination's VOQs, so a destination is refused
at admission in exactly the cycles in which the scheduler holds it aged. A destination ages between
16 and 17 ticks of ``AGE_OUT`` / 16 cycles after it becomes unreachable (``reach.reachable`` low)
or after ``cfg.running`` rises, whichever is later. Its packets are admitted again from the second
cycle after ``reach.reachable`` rises.

Every beat of a dropped packet is accepted and discarded. ``RX_PACKETS`` and ``RX_BYTES`` count
every packet and byte accepted at ``s_axis``, dropped and discarded ones included. ``TRUNCATED``
counts packets cut at 9,216 bytes and ``ABORTED`` counts admitted packets whose last cell was
poisoned by ``abort_packet``. A packet that was cut is not counted as aborted.

Cells
-----

Beat *k* of an admitted packet becomes cell *k* with ``length`` equal to the bytes of the beat.
Bytes past ``length`` are zero. ``sop`` is set on cell 0 and ``eop`` on the last cell.
``pkt_units`` is the sum of ceil(``length`` / 64) over the packet's cells and is carried on the
``eop`` cell only (0 elsewhere). Unicast cells carry ``dest`` = adapter and ``mc_group`` = 0, and
multicast cells carry ``dest`` = 0 and the group. ``crc32`` equals ``zlib.crc32`` of
``payload_words(length)`` x 16 bytes of the cell.

Packing
-------

A packet is a packing candidate when it is admitted, unicast, a single beat of at most 192 bytes,
without ``abort_packet``, and ``PACK_HOLD`` is not 0. A candidate with nothing held opens a packed
cell. A later candidate joins it when all of the following hold:

* its VOQ, destination adapter, port and mapped class equal those of the held cell,
* the held cell has fewer than three packets and the sum of lengths is at most 256 bytes,
* it arrives at most ``PACK_HOLD`` cycles after the packet that last joined or opened the cell.

Any other beat, including a beat of a dropped packet, closes the held cell, which leaves ahead of
that beat's own cell. A cell that reaches three packets or 256 bytes closes at once. The held cell
also closes when ``PACK_HOLD`` cycles have passed with no beat. With ``PACK_HOLD`` = 0 nothing is
packed. A packed cell has ``sop`` and ``eop`` set, ``offset2`` and ``offset3`` in bytes, and
``pkt_units`` = ceil(``length`` / 64).

A cell that leaves in the same cycle as the held cell waits one cycle in its place, so cells
following a packed cell can take eight cycles until the next idle cycle.

System-port table
-----------------

The table sits in one single-port RAM, 16 entries to a row, with a valid flop per row that a core
reset clears, so the table is empty at once after reset. Lookups have priority. A register read
uses one free cycle. A write to a row not written since reset uses one free cycle, and any other
write reads the row and writes it back, two free cycles. Under a stream of back-to-back single-beat
packets a table access waits until the stream pauses, and ends with ``PSLVERR`` when that takes
more than 256 cycles, so write the table before traffic starts.

Events
------

``events`` pulses for one cycle per packet:

=====  ============================================
Bit    Event
=====  ============================================
0      packet dropped for its class, as unmapped or for an aged-out destination
1      packet dropped for VOQ depth or the reserve
2      packet cut at 9,216 bytes
3      packet aborted
=====  ============================================

Tests
-----

``dv/unit/pkt_in`` runs the unit against an independent Python model of the cells and counters.

============================  ================================================================
Test                          Stimulus
============================  ================================================================
test_sizes                    sizes 1 to 2,048, every fifth size and each boundary to 9,216, over-length
test_packing_hold             small packets with random gaps under holds 2, 1, 3, 0 and 7
test_abort                    aborted and over-length packets
test_admission_drops          unmapped ports, full VOQs and a low free pool
test_table_under_traffic      table reads and writes while lookups take the RAM, random class map
test_reset_and_running        ``s_axis_tready`` in reset, when not running and when the buffer is not ready
test_core_reset_in_traffic    core reset in mid-traffic, first cycle after it, traffic after it
test_class_count              class counts 8, 4, 1, 2, 0, 3 and 15 with a permuted class map,
                              unicast, multicast and unmapped packets of every class
test_aged_destination         a destination lost, traffic before its age-out, after it and after
                              it returns, with multicast and other destinations beside it
test_running_falls_in_packet  ``cfg.running`` cleared inside packets of 2 to 36 beats, the rest
                              of the packet taken and the next one held until running is set
test_reserve_counts_cells     360 bursts under holds 0, 2 and 15 against a stand-in for the
                              buffer's free levels, each from 1 below to 12 above ``RESERVE``,
                              half of them with earlier cells aimed at the bound; every decision
                              against the rule, and at least 20 packets admitted at ``RESERVE``
                              and 20 refused one below with earlier cells not yet on ``enq``
============================  ================================================================

Every test passes. The size sweep also checks that no cell leaves more than 8 cycles after its
beat, and it measured 7.

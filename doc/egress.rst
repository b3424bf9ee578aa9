Egress buffer and credit scheduler
==================================

``afa_ebuf`` stores every data cell that arrives from the fabric, assembles packets as
``afa_reorder`` releases their cells, queues complete packets per egress port and class, and sends
each packet on ``m_axis`` only after all of its cells have been read and checked. Long packets are
copied into the staging buffer while they arrive, so the wait after the last cell does not grow
with the packet. ``afa_esched``
keeps the egress side of the credit protocol: it applies status cells to its flow table, grants
credit at each port's shaped rate and sends credit cells back to the sources. This guide gives the
rules you need to drive and check both blocks beyond the interface specification.

Cell arrival
------------

A cell on ``rx_data`` is written into a free buffer in the cycle after it is taken, and its buffer
number and descriptor are offered to ``afa_reorder`` on ``rdesc``. The cells are held in four
single-port banks, and bits [1:0] of a buffer number are its bank. The output reader uses at most
two banks in a cycle, and the write goes to one of the others. A cell with an even ``seq`` goes to
bank 0 or 1 and a cell with an odd ``seq`` to bank 2 or 3 while one of them has a free buffer and
is not being read, the bank with more free buffers first. The cells of a packet carry consecutive
sequence numbers, so its neighbouring cells sit in different banks and can be read in one cycle.
When only the banks being read have a free buffer, the reads wait one cycle and the write takes one
of those banks, so a cell is never refused while any buffer is free. ``rx_data.ready`` is low only
while no buffer can be taken, while the previous descriptor has not been taken by ``afa_reorder``,
and during reset.

Release decisions
-----------------

``afa_ebuf`` keeps one open packet per unicast context (``context_id``) and one per multicast
reassembly entry. For a release with ``meta.mcast`` set, bits [2:0] of ``context_id`` name the
multicast entry, so up to 32 multicast packets can be open at once.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Release
     - Outcome
   * - ``REL_DELIVER``, ``sop``, no packet open
     - A new packet is opened if ``FREE_BUFFERS`` is above ``RESERVE``. Otherwise the cell is freed,
       ``ADMIT_DROPS`` counts the packet and the context drops its cells up to ``eop``.
   * - ``REL_DELIVER`` without ``sop``, packet open
     - The cell is linked to the packet. With ``eop`` the packet is complete.
   * - ``REL_DELIVER``, ``sop``, packet open
     - The open packet and the cell are both freed, because the end of the open packet was lost.
   * - ``REL_DELIVER`` without ``sop``, no packet open
     - The cell is freed.
   * - ``REL_DROP``
     - The buffer is freed.
   * - ``REL_ABORT``
     - The open packet is freed, and the buffer too when ``has_buffer`` is set. A refusing context
       stops refusing.

A packet that is still open when a 37th cell of its context is released is freed together with
that cell and counted in ``POISON_DROPS``, and the later cells of the packet find no packet open
and are freed. An open packet therefore never holds more than 36 buffers. A complete packet with a
poisoned cell is freed and counted in ``POISON_DROPS``. A multicast packet whose group has no valid ``MC_PORT`` entry is freed and counted
in ``MC_UNMAPPED_DROPS``, unless it is also poisoned, in which case only ``POISON_DROPS`` counts it.
Every other complete packet is queued.

Admission by flow credit
------------------------

``afa_ebuf_police`` sits between ``rel`` and the release stage and refuses the packets of a flow
that has taken more than its credit. The flow is the one of the credit protocol, found from the
cell's source adapter, ``port`` and ``tclass`` through the ``FLOW`` table. For every flow it
keeps a balance *B* in units of 64 bytes:

* the flow's adoption starts the check with *B* = ``POLICE_START``;
* a grant to the flow adds the units it raised G by (32, or R − G for a cut grant);
* an admitted cell of the flow takes away ⌈``length``/64⌉ units, as Q does at the source;
* *B* never rises above ``POLICE_CEILING``.

A unicast packet whose first cell is released while *B* is 0 or less is refused. Its first cell
is passed on as ``REL_ABORT`` with its buffer, which frees the cell and any packet of the context
left open, and ``POLICE_DROPS`` counts the packet. The later cells of a refused packet find no
packet open and are freed, and they cost the flow nothing. A packet that is admitted runs to its
end, or to its 36th cell (Release decisions), whatever *B* becomes. This is the start rule seen
from the destination (credit section, Start rule): a packet may start while C − Q is above 0, and
the flow may then overdraw by less than one maximum packet, so *B* of a flow that keeps to its
credit stays above −144.

The check applies only to a flow that has adopted a status since reset or since its ``FLOW`` entry
was written. Until then its cells are neither checked nor counted, because the destination has not
granted the credit they were sent on. Multicast takes no credit and is not checked. Packets
refused at the reserve after the check are counted, because the source spent credit on them.
Cells that ``afa_reorder`` drops (``REL_DROP``) are not counted, as cells lost in the fabric are
not.

Per-flow state
~~~~~~~~~~~~~~

The counts are kept relative to the flow's last adoption. *B* is the grants since the adoption
(T) less the admitted units (A), plus ``POLICE_START``. A cell that finds *B* above
``POLICE_CEILING`` first raises A until *B* equals the ceiling. Between two cells of a flow only
grants change *B*, so this gives the same *B* as a ceiling applied at every grant.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Table
     - Kept in
     - Contents
   * - key map
     - RAM, {source, port, class}
     - the flow number last written with that key, four keys to a word
   * - key copy
     - RAM, by flow
     - valid, source, port and class of the ``FLOW`` entry, to check a key map entry that a later
       write has left behind
   * - grant total T
     - two RAMs, by flow
     - 24 bits, one copy for the grant path and one for the release path
   * - taken A
     - RAM, by flow
     - 24 bits, a flag set while the flow's packet is refused and the cells of that packet, so
       that cells past the 36th cost nothing
   * - flow cache
     - flops, eight entries
     - key, flow, key copy match, armed flag, T and A of a key looked up ahead of its release
   * - armed, fresh grant, fresh release
     - flops, by flow
     - the flow is checked, no grant has been counted since the adoption, the next cell starts
       A afresh

The key map holds one entry per source, port and class (65,536 at ``SIZE_FULL``, 512 at
``SIZE_SMALL`` and ``SIZE_LAYOUT``). A word holds the entries of the four keys that differ only in
the two low bits of the class, so the word is addressed by the key without those bits and the
entry is selected by them. At ``SIZE_FULL`` the map is 16,384 words of 44 bits, 128 register files
of 128 x 64, and at the reduced sizes it fits in one. The map needs no clearing at reset, because
an entry counts only when the key copy of the flow it names holds the same key and is valid. Reset
clears the flags, so every flow is unchecked until its next adoption.

``afa_esched`` reports three events on ``police``: each grant with its flow and units, the flows
that adopt in a cycle (up to one per bank), and each ``FLOW`` write. An adoption sets the three
flags of its flow. The next grant then sets T to its own units instead of adding them, and the next
cell sets A to 0 and reads T as 0 while no grant has been counted. A ``FLOW`` write writes the key
copy and the flow's entry of the key map and clears the flow's flags. A grant written in the cycle of its flow's
adoption is not counted, and one reported in that cycle counts after the adoption, so *B* can
differ from the order of the flow table by one credit, which ``POLICE_START`` covers.

Pipeline
~~~~~~~~

Only the first cell of a checked packet can be refused. A checked start is a ``REL_DELIVER`` of a
unicast cell with ``sop`` set whose source and port are in range. Its flow is found while the cell
is offered on ``rx_data``, well ahead of its release. The lookup reads the key map in that cycle,
the key copy, T and A of the flow named in the next, and places the result in the flow cache in
the cycle after. The cache has eight entries, one per key. An entry holds the flow, whether the
key copy matches, whether the flow is armed, and T and A. Every grant, count and adoption of the
flow updates the entry in the cycle it is applied, so an entry always holds the balance as of the
cycle before.

A release whose key is in the cache is decided in the cycle it is taken and passed to the release
stage in that cycle (the bypass). Its units update the entry at once, so a release of the same
flow in the next cycle sees them. Releases that are not checked pass in the cycle they are taken
too. The added latency is therefore zero for a start whose cell was offered on ``rx_data`` three
or more cycles before its release, as every cell is in the adapter, and for every release behind
it.

Every release also enters two stages as a count-only entry, which writes A into its RAM in the
order of the releases. The A written by an entry is forwarded to the entry behind it, whose read
met the write. The lookups ahead use the key map port and the three flow RAM ports only in cycles
that the stages leave free, one lookup waits for them, and a further start offered meanwhile is
not looked up ahead. A new entry takes a free place or else replaces the entries in turn.

A release whose key is not in the cache is looked up in the stages instead. The first registers it
and reads the key map. The second reads the key copy, T and A of the flow named. The third
decides, passes a start on, writes A and updates any cache entry of the flow. Such a start reaches
the release stage two cycles after it is taken, and the releases behind it take the same path
until the stages hold no release for the release stage again, so the releases reach the release
stage in the order ``afa_reorder`` gives them. A release whose key has a looked-up release still in
the stages also waits for the stages, because the entry does not hold that release's units yet.
This happens to a start that was offered less than three cycles before its release, that found
the RAMs busy, or whose entry was replaced by eight other keys or removed by a ``FLOW`` write.

The stages move together whenever the third holds no release for the release stage or the release
stage takes it. ``rel.ready`` follows the release stage while the stages hold no release for it,
and follows the stages otherwise. An uncached start that finds the stages empty therefore also
waits for the release stage to be ready.

A ``FLOW`` write changes one entry of a key map word, so it reads the word in the cycle of its
report and writes the word back with the new entry in the next. It takes the read port from the
first stage, and ``rel.ready`` is low in that cycle. A read that meets the write of its word
returns the written word, so writes to neighbouring keys in consecutive cycles are all kept and a
release never reads a word older than the last write. A release held in the first stage while a
``FLOW`` write reads keeps the flow it read. The write also removes the cache entries of its flow
and of its key and drops any lookup ahead already past the key map. The flow table reports at most
one ``FLOW`` write a cycle, and only for a register write, so the release loses a cycle rarely. The
grant path reads T in the cycle after the grant's report and writes both copies in the next, with
the same forwarding. A grant counts for the release path from the cycle after that write, which is
far earlier than a cell sent on it can arrive.

Setting the registers
~~~~~~~~~~~~~~~~~~~~~

A flow that keeps to its credit is never refused while both of these hold:

* ``POLICE_START`` covers what the flow may send after its adoption without a later grant: the
  credit its source held unused when it built the status, the cells then on their way, and one
  idle start. A source that keeps to its credit holds at most one credit beyond its backlog, and
  after a source reset it holds none;
* ``POLICE_CEILING`` covers what the flow is granted before the cells paid for by it are released,
  including the cells that ``afa_reorder`` holds for ``SKEW_HOLD`` after a reset.

The ports stop granting at ``FULL_LEVEL``, so granted credit not yet released is bounded by the
buffers below that level and the credit in flight (Sizing the buffer level). The defaults are
``POLICE_START`` = 288 (two maximum packets) and ``POLICE_CEILING`` = the buffers above
``RESERVE`` in units (8,032 at ``SIZE_SMALL``, 24,416 at ``SIZE_FULL``).

Worked cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A source idle-starts 144-unit packets on three VOQs toward a port that earns nothing, then
       sends a packet within its credit to another port
     - Each of the three flows had C − Q above 0, so *B* was above 0 at each start and ends above
       −144. The packet to the other port is checked against its own flow only and is admitted.
   * - The destination's core resets. Each flow adopts G := C from its first status, with no grant,
       and 11 VOQs of one source then spend 31 units of idle credit each
     - Reset cleared the flags, so cells that arrive before the adoption are not checked. Each
       adoption starts its flow at 288, and each flow ends at 257.
   * - A source resets while its flow stands 286 units past its grants (a flooding flow) or 143
       (an idle start)
     - The quiet time lets every cell of the old session arrive first. The new session's status is
       adopted, the next cell starts A afresh, and no deficit remains.
   * - Cells of a flow are lost, or its idle credit is forfeited
     - *B* keeps the unused units up to ``POLICE_CEILING``, never beyond.
   * - A packet runs past 36 cells without an end
     - Its 37th cell frees it at once (Release decisions), so it never holds a 37th buffer.
   * - A source sends a 144-unit packet with *B* at 1
     - It is admitted whole and *B* ends at −143. The flow's next packet waits for a grant.
   * - A grant and an adoption of one flow in one cycle, or a status that adopts while cells of the
       old session are still released
     - The adoption starts the flow at ``POLICE_START``, which covers that grant and the cells.
   * - A ``FLOW`` entry is rewritten with another key
     - The old key's map entry still names the flow, but its key copy no longer matches, so cells
       of the old key go unchecked. The flow is unchecked until its next adoption.
   * - Multicast packets of a source whose unicast is refused
     - Not checked and not counted.

A source that ignores its credit delivers what it is granted and at most ``POLICE_START`` plus one
maximum packet more after each adoption. A flow whose grants go unused, because its cells were lost
or its idle credit was forfeited, gathers *B* up to the ceiling, and can then send that much beyond
its credit once.

Output queues
-------------

A packet is queued on the port in its header (unicast) or on the port of its group in ``MC_PORT``
(multicast), in the queue of its class. ``port_full[p]`` follows the rule of the interface
specification: it is set while the cells waiting in the queues of port *p* exceed
``PORT_THRESHOLD``. A packet's cells count from its enqueue until the arbiter takes it, also when an
early slot has already copied them.

Every bit of ``port_full`` is also set while ``FREE_BUFFERS`` is at or below ``FULL_LEVEL``, so no
port earns credit until buffers are freed above that level. The queue counts miss the cells that
``afa_reorder`` holds, and after a core reset every reorder context holds its first cells for
``SKEW_HOLD`` while the ports keep granting at their shaped rates. Without the level, 257-byte
packets from three sources at 0.9 of the reduced build's line rate toward one port took all 512
buffers of a build with 512 egress buffers within the hold, with ``IDLE_TOTAL`` at 0, and B
counted 80 ``ADMIT_DROPS`` (top ``odd_packets_from_reset``).

The output arbiter takes ports in round-robin order. Inside a port it serves a class for up to
``CLASS_WEIGHT`` packets in a row (a weight of 0 counts as 1) and then moves to the next class that
has a packet, so backlogged classes share a port in proportion to their weights, counted in
packets.

The arbiter can take one packet every cycle, also from the same queue. Each queue keeps its first
two packets in flops, and each packet is linked to the packet two places behind it. When the
arbiter takes a head, the link of that head is read and names the packet that becomes second one
cycle later, so the next pick never waits for the link RAM. A queue that holds one packet is not
picked in the cycle after its last pick.

Sizing the buffer level
~~~~~~~~~~~~~~~~~~~~~~~

After the ports stop, the sources still send the credit granted before the stop, each port can
grant twice more from its balance, and every flow that holds idle credit can still spend it. Those
cells must fit between ``FULL_LEVEL`` and ``RESERVE``, because a packet that opens with
``FREE_BUFFERS`` at or below ``RESERVE`` is refused. Set the registers so that

   ``FULL_LEVEL`` − ``RESERVE`` ≥ *b* × (*S* × *T* + 64 × *P*) + 2/5 × ``IDLE_BUDGET``

where *S* is the sum of the ``SHAPER_RATE`` of the ports divided by 2,048 (units a cycle), *T* is
the cycles from a grant decision to the arrival of the last cell it pays for, *P* is the number of
ports with backlogged flows and *b* is the buffers a unit of requested credit can take. *b* is 2/5
when every packet is longer than 192 bytes, because a 257-byte packet is charged 5 units and takes
two buffers, and 1 when packets of 64 bytes or fewer travel alone in their cells. Check the rule
again whenever you change ``FULL_LEVEL``, ``RESERVE``, ``IDLE_BUDGET`` or a ``SHAPER_RATE``.

The factor 2/5 of the idle term holds for packets of every size. A flow with idle credit has G
ahead of R by *k* units, at most 31, and counts *k* + 144 against ``IDLE_BUDGET``. Without a new
grant its source can send packets of at most *k* units in all within its credit, and then one idle
start of at most 36 cells while C − Q is above 0. That is at most *k* + 35 buffers, which is below
2/5 × (*k* + 144) for every *k* up to 31 (66 buffers against 70 at *k* = 31). In 257-byte packets
the same flow takes at most 14 buffers, six packets within its 31 units and one idle start.

The reset values follow the egress buffer count *N* in every build. ``FULL_LEVEL`` is
``RESERVE`` + 3*N*/4 and ``IDLE_BUDGET`` is *N*/2 units, so the idle term takes *N*/5 buffers and
the rest of the room below the level holds the granted credit and the port balances. The ports
stop with *N*/4 − ``RESERVE`` buffers taken.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Reset value
     - ``SIZE_FULL``
     - ``SIZE_SMALL``, ``SIZE_LAYOUT``
   * - egress buffers *N*
     - 6,144
     - 2,048
   * - ``FULL_LEVEL``
     - 4,648
     - 1,576
   * - ``IDLE_BUDGET``
     - 3,072 units
     - 1,024 units
   * - ``FULL_LEVEL`` − ``RESERVE``
     - 4,608 buffers
     - 1,536 buffers
   * - idle term, 2/5 × ``IDLE_BUDGET``
     - 1,228.8 buffers
     - 409.6 buffers
   * - left for *b* × (*S* × *T* + 64 × *P*)
     - 3,379.2 buffers
     - 1,126.4 buffers
   * - buffers taken when the ports stop
     - 1,496
     - 472

At full size the room left covers the balances of all 32 ports (2,048 units) and one port shaped
at 800 Gb/s (3.68 units a cycle) over a *T* of up to 1,739 cycles (4.1 us) when every packet is
longer than 192 bytes (*b* = 2/5). With packets of 64 bytes or fewer alone in their cells (*b* =
1) it covers a *T* of only 361 cycles. For such traffic, a longer *T* or more ports shaped beyond
the line rate you raise ``FULL_LEVEL`` or lower ``IDLE_BUDGET`` until the rule holds.

The reduced builds meet the rule for packets of every size. Four ports shaped together to the rate
of 8 links give *S* = 1.23 units a cycle, the port balances take 256 units, and the paths of the
top-level tests take up to about 300 cycles from a grant decision to the last cell (370 units). At
*b* = 1 the rule asks for 626 + 409.6 = 1,035.6 buffers against the 1,536 between the reset
values, and the room left covers a *T* of up to 707 cycles (2,081 cycles at *b* = 2/5).

Each flow that holds idle credit counts at least 145 units, so ``IDLE_BUDGET`` also limits how
many flows can hold it at once: seven at the reduced reset value of 1,024 units and 21 at the
full-size value of 3,072 units. When more low-rate flows must start idle under load, raise
``IDLE_BUDGET`` as far as the rule allows for your traffic. With the figures above, the reduced
builds meet the rule at *b* = 1 with ``IDLE_BUDGET`` up to 2,275 units.

Staging and output
------------------

Every packet is placed in the staging buffer, and every 64-bit word is checked, before its first
beat. The staging buffer has a ring of 128 rows for packets read after they are complete and three
early slots of 36 rows each. Its rows are split over two RAMs by the parity of the row number, so
two neighbouring rows can be written in one cycle. A packet with an uncorrectable word is discarded
whole and counted in ``ECC_DROPS``.

Early staging
~~~~~~~~~~~~~

Each early slot follows one open packet. The slots go to the leading packet, which is the open
packet with the most cells among those that no slot follows. When sources send packets of one
length at equal rates, as the credit scheduler paces them, the leading packet is the next one to
complete, so the slots follow the packets nearest their end whatever the number of open packets.
The leader is found from the releases. A cell that joins a packet that no slot follows, that will
go on (not its last cell) and that has at most 35 cells so far makes that packet the leader when
it has more cells than the current leader, or when there is none. A packet stops leading when a
slot takes it, when it ends or passes 35 cells, and after 32 cycles without a cell. The lowest free
slot takes the leader at its next cell.

When no slot is free, the leader makes room. The lowest slot whose packet has had no cell for 32
cycles gives its packet up, or, when there is none, the lowest slot whose packet has at least four
cells fewer than the leader. Only one slot is given up at a time, and the leader takes it at its
next cell once the copies of the old packet have left the read pipeline. A slot also gives its
packet up when the packet is dropped or grows past 36 cells. A packet that is given up is read
after it is complete, as below, unless a slot takes it again.

Cells linked before a slot takes its packet are read through the packet's pointer chain (the
catch-up walk) into the slot's first rows, and every later cell is copied into the next row as
``afa_reorder`` releases it. The words are checked on the way. The packet is still queued when it
is complete and taken by the output arbiter like any other, so early staging never changes the
order of output or the weights. When the arbiter takes the packet its cells are already checked.
It is offered to the output as soon as the copy of its last cell has been checked, or behind the
packets read before it when there are any. In the second case a marker follows the reads of those
packets and commits the early packet when it reaches the check stage. The marker rides on the next
read that commits no packet itself (a cell that is not the last of its packet, or a copy), so it
takes a read cycle of its own only before the last cell of a packet or when nothing else is read.
Its buffers are freed after that, in cycles in which the reader frees no other buffer.

Reads are given out in this order:

1. buffers of dropped packets, and the reads of packets the arbiter has taken;
2. copies of early packets that are already queued, because their markers wait for them;
3. catch-up walks;
4. copies of open packets.

A catch-up walk holds for a copy of a queued packet. When the arbiter takes a packet while a
catch-up walk runs, the walk stops and hands the rest of its chain back to its slot, so a complete
packet never waits for the cells of an open one. The slot resumes the walk when the reader is
free. A slot is free again once its packet has left the output and its buffers are free.

Reading after completion
~~~~~~~~~~~~~~~~~~~~~~~~

A packet that no slot took is read into the ring rows when the arbiter takes it, two cells a
cycle. Besides the next pointer, every buffer has a skip pointer that names the cell two places
ahead, written when that cell is linked. The walk reads the head alone and then, in each cycle, the
two pointers of one buffer, which name the next two cells, and continues from the skip pointer.
Both cells are read in the same cycle when they sit in different banks, which holds whenever each
was written to the half of its sequence number, and one after the other otherwise. The packet is
offered to the output only when its last cell has been checked, so its latency is about ten cycles
plus half a cycle per cell, 29 cycles for a 9,216-byte packet in ``latency_behind_advanced_slots``.

A long packet comes here when it completes before packets with at least as many cells that hold
every slot, or while every slot still holds a packet that has not left the output. Examples are a
packet from a fast source that completes while three slower jumbo packets with nearly as many cells
hold the slots, a 32-cell packet that completes before three 36-cell packets that started earlier,
and jumbo packets that complete behind a backlog on their port.

About ten packets are taken ahead of the output port, so the class weights show at ``m_axis``
only after that lead. With ``m_axis_tready`` held low, one-cell packets of one class queued first
and then packets of a second class, up to 11 packets of the first class leave before the second
class has its first turn at a ``CLASS_WEIGHT`` of 1 (15 at a weight of 5), and every later turn
follows the weights. A packet is taken from its queue only when the ring has room for a maximum
packet, so a packet never waits for room halfway. The reader can fill the ring twice as fast as
the output drains it, so a packet read behind others is normally checked before the output
reaches it.

A skip pointer has two SECDED copies like the next pointer. When both copies of a skip pointer are
uncorrectable, the walk continues one cell a cycle through the next pointers. When both copies of
a next pointer are uncorrectable, the packet is discarded and counted in ``ECC_DROPS``.

Output
~~~~~~

The words are corrected as they leave the staging buffer. A word that has become uncorrectable
in the staging buffer itself sets ``m_axis_tuser.error`` on the last beat of its packet, and that
packet is also counted in ``ECC_DROPS``. A single cell with ``offset2`` set leaves as two or three
packets, each shifted to byte 0, with the lengths given in the interface specification.
``m_axis_tuser.mc_group`` is 0 for unicast packets.
A core reset while a packet is leaving ends its beats without ``tlast``, so the receiver must
discard the beats it has collected when ``rst_n`` falls.

``ECC_CORRECTED`` counts corrected data words and next and skip pointers taken from their second
copy. The next pointers between cells that an early slot copied as they were released are never
read, and a walk in pairs reads the next pointers of every other cell only, so an error in one of
the others is neither used nor counted.
``INJECT_EBUF_DATA`` flips bit 0 (and bit 1 for a double error) of the first word of the next cell
written. ``INJECT_EBUF_PTR_A`` and ``INJECT_EBUF_PTR_B`` do the same to one copy of the next
pointer written, and to the same copy of the skip pointer written beside it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Event
     - Pulse
   * - 0
     - a packet dropped for poison or length
   * - 1
     - a packet dropped for an uncorrectable word
   * - 2
     - a packet refused at the reserve
   * - 3
     - one or more words corrected

A core reset clears the multicast table and the open packets at once, and ``rel.ready`` rises one
cycle after ``rst_n``. The open flags are kept in flops. Each ``MC_PORT`` entry has a written
mark, kept with 63 others in a RAM row, and a row reads as clear until its first write after reset.
An entry you have not written since reset therefore reads 0, and its group is unmapped. An
``MC_PORT`` access is acknowledged within eight cycles of its request. ``rel.ready`` is low in the
one cycle in which the access reads the table.

Credit scheduler
----------------

Flow table
~~~~~~~~~~

Status cells wait in an intake queue of eight, which takes a cell in every cycle in which it has
room. The flow table applies the cell at its head, all eight entries in one cycle, beside grant
picks and decisions. The head waits only while a lane of the backlog lists or the resend queue
lacks room (Status intake in the credit protocol section). The flow table has eight banks, each
with a read and a write port for the status entries and another pair for the grant.

Entry *i* of a status cell applies to flow ``first_flow`` + *i* when that flow is valid and its
``FLOW`` source is the cell's source adapter. The flow adopts R := E and G := C, and stores the
status session, when any of the following holds:

* it has not been synchronized since reset or since its ``FLOW`` entry was written;
* the status session differs from the stored one;
* C is newer than G.

Otherwise R takes E when E is newer. Each adoption is counted in ``ADOPTIONS``. A C behind G never
causes an adoption, as the credit protocol section explains.

Grants
~~~~~~

Each port adds its ``SHAPER_RATE`` to its shaper balance every cycle, in steps of 1/65,536 of a
credit, up to two credits. It earns nothing while ``port_full`` is set for it or while
``STATUS.running`` is 0. A port with at least one credit may be picked. A credit goes to a flow of
the port whose R is newer than its G. The class is chosen by ``CLASS_WEIGHT`` as in the output
arbiter, and the flows of one port and class are served in the order in which they became
backlogged. A flow that is still backlogged after a grant goes to the back of its list. A pick
takes one credit, and the grant returns the part it did not charge two cycles later. A status that
shows idle credit spent takes that amount, and a unicast packet leaving on ``m_axis`` returns its
rounding to 64 bytes. The credit protocol section gives the charge in full.

Each port also earns four cut tokens per credit, up to eight. A grant cut at the idle budget takes
a token, and a pick that would be cut while the port holds none grants nothing, puts the flow at the
back of its list and stops the port's picks until it holds a token again.

While the scheduler is running and its cell queue has room, one grant is picked in every cycle in
which a port with a credit has a backlogged list that may be picked. A list that is picked cannot be picked again in the next two cycles, while its new head is
read, so the flows of one port and class are granted at most once every three cycles. A flow that
becomes backlogged in a cycle can be picked in the next one.

A grant raises G by 32 units. When G would then pass R and the idle credit of all flows, the sum of
G − R + 144 over the flows whose G is ahead of R, would pass ``IDLE_BUDGET``, G is set to R
instead. The sum counts each grant from the cycle after its decision and each status change six
cycles after it is applied. A status can only lower the sum, except by adoption, so grants in
consecutive cycles never pass the budget together. ``IDLE_TOTAL``, ``IDLE_PEAK`` and
``BUDGET_CUTS`` show the sum, its highest value and the cut grants.

A status and a grant can update one flow in the same cycle. The grant takes its place in the order
at its write, two cycles after its pick. It is decided on the state after every status applied up
to its decision cycle, and a status applied in its write cycle or later is applied to the granted
state. The credit protocol section gives the cases (Status intake).

Reachability and resend
~~~~~~~~~~~~~~~~~~~~~~~

The scheduler takes ``reachable`` from ``afa_reach`` and grants or resends only toward a source
that is reachable, so every credit it counts can leave. A credit cell whose source has become
unreachable when it reaches the head of the cell queue is dropped and counted in
``CREDIT_DROPS``.

Each flow keeps the oldest credit that no status has shown yet (the probe) with the time of its
grant, and each source has a round-trip estimate learned from the time between a probe's grant and
the status that shows it. A status that still lacks the probe and arrives later than the estimate
(at least one refresh period, or ``RESEND_WAIT`` before the first estimate) makes the flow send its
current G again, and ``RESENDS`` counts it. The credit protocol section gives the rule in full. A
status that follows within two cycles a status of the same source that gave a sample also waits
for the longest of the samples not yet written, so it never resends earlier than the finished
estimate would. Resends wait in a queue of six for a cycle without a grant entry, and no grant is
picked while two of them wait.

Credit cells
~~~~~~~~~~~~

An entry is placed at position (flow number mod 8) of a credit cell. Entries for the same source
and session join the open cell while their positions are free. Otherwise, or two cycles after its
last entry, the open cell is sent. The header carries ``CELL_CREDIT``, the source adapter in
``dest``, length 64 and the payload CRC-32. ``sop`` and ``eop`` are set, ``tclass`` and ``seq`` are 0,
and the link transmitter fills ``fc`` and ``crc16``. No credit cell is offered while ``STATUS.running`` is
0.

Cells wait for the control lane in a queue of eight. While more than three are queued, no grant is
picked and no resend leaves its queue. Up to five more cells can still arrive after that, one for
the open cell, one for the entries leaving the flow table in that cycle and one for each of up to
three picks in flight.

Writing a ``FLOW`` entry does not change the flow's counts. It clears the flow's synchronized flag,
so the next status for the flow is adopted.

Unit tests
----------

The testbenches in ``dv/unit/ebuf`` check ``afa_ebuf`` against a Python model of the release and
unpacking rules, and ``afa_esched`` against values worked out from the rules above. The cells of the
``afa_ebuf`` tests carry the sequence numbers of their streams, as the sources number them. Both run at
``SIZE_SMALL`` with the checkers bound. ``credit_overshoot_onset`` builds ``afa_ebuf`` at
``SIZE_FULL`` instead, and ``first_accesses_after_reset`` and the two ``checked_start`` tests run
at both sizes. The ``police`` tests
drive the flow table's reports directly and compare every packet and ``POLICE_DROPS`` with the
model of the rule in ``dv/unit/ebuf/ebuf_model.py``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``reassembly_over_contexts``
     - 48 multi-cell packets on eight contexts, cells interleaved
   * - ``packed_cells_unpacked``
     - packed cells with two and three packets among normal packets
   * - ``bank_yield_near_full``
     - the buffer runs full with reads in progress, reads yield, refused packets equal
       ``ADMIT_DROPS`` and no other packet is lost
   * - ``output_arbitration``
     - four ports in turn, class weights 3 and 1 within a port
   * - ``output_backpressure``
     - random ``m_axis_tready`` with long, short and packed packets
   * - ``poisoned_packet_dropped``
     - poisoned packets not sent, ``POISON_DROPS``
   * - ``ecc_errors``
     - double-bit data error drops its packet whole, single-bit and pointer errors repaired
   * - ``abort_admission_multicast``
     - abort, refusal at the reserve, ``MC_PORT`` and interleaved multicast packets
   * - ``police_idle_starts_on_three_flows``
     - S1 with ``POLICE_START`` 0: idle starts of 144 units on three flows with 8 units of credit
       each and a packet within its credit to another port are admitted, the next packets of a
       flow past its credit are refused until a grant covers them, and multicast is not checked
   * - ``police_after_destination_reset``
     - S2: after a reset the flows are unchecked until their adoption, 11 flows spend 31 units
       each without a grant, and a flow that keeps sending is refused after 9 more packets
   * - ``police_source_reset_in_deficit``
     - S3: a flow 128 units past its credit is refused, and the adoption of a new session lets
       its next packets in
   * - ``police_unused_grants_capped``
     - S4: 3,200 unused units count as a ``POLICE_CEILING`` of 400, the flow's excess is refused
       after 17 packets of 24 units, and a flow within its credit beside it loses nothing
   * - ``police_open_packet_cut``
     - S5: a packet past 36 cells frees its buffers at its 37th cell and counts in
       ``POISON_DROPS``, and the flow is charged 144 units for it
   * - ``police_neighbour_flow_writes``
     - ``FLOW`` writes to the four keys of one key map word in consecutive cycles, then pairs of
       writes to two of them while the other two release packets past their credit, and every
       flow is still refused where the model refuses it
   * - ``police_bypass_keeps_order``
     - a multicast packet and the starts and later cells of four checked flows and one unchecked
       flow, released back to back, with gaps and beside release stage stalls, reach the release
       stage in order and in the cycle they are taken, and refusals match the model
   * - ``check_adds_no_latency``
     - unicast packets of armed flows leave as many cycles after their last release as
       multicast packets of the same sizes to the same port, for a 64-byte and a 9,216-byte
       start alone, for a start followed by a long packet and another start, and for three long
       packets back to back (``test_ebuf_police_latency``)
   * - ``uncached_starts_in_stages``
     - packets of twelve flows stored before any is released, then released back to back, with
       gaps and as they are stored, so that some starts are decided at once and some in the
       stages, with ``POLICE_START`` 0 and a ``POLICE_CEILING`` of 100. Refusals and
       ``POLICE_DROPS`` match the model on both paths
   * - ``entry_installed_beside_lookups``
     - a flow whose cache entry was replaced is released one cell in two beside a cached flow
       while a new start of it brings the entry back, at twelve offsets. Every count and
       ``POLICE_DROPS`` match the model
   * - ``checked_start_alone``
     - packets of 64 to 9,216 bytes one at a time on four flows with credit, some with their first
       cell two to five cells late, and the same packets again as multicast, which is never
       checked. The stand-in reorder unit releases each stream in order 3 cycles after the cell
       that completes its run. Each unicast packet must leave within 40 cycles of its last cell and
       no later after it than its multicast twin, and a packet of an adopted flow without credit
       is still refused and counted in ``POLICE_DROPS``
   * - ``checked_start_beside_last_cells``
     - the same with groups of one or two jumbo packets whose last cells arrive together, each
       group ending one to three cells after the next group starts. A packet that waits for the
       output is timed against the 40 cycles from the end of the packet ahead of it
   * - ``port_full_threshold``
     - ``port_full`` set with the output stalled and cleared after draining
   * - ``port_full_at_threshold``
     - ``port_full`` low with a port's queued cells equal to ``PORT_THRESHOLD``, high at one more
   * - ``port_full_at_full_level``
     - every ``port_full`` bit low with 19 cells held above a ``FULL_LEVEL`` of 492, high with the
       twentieth, and low again after the cells are released and leave
   * - ``multicast_unmapped_counted``
     - multicast packets of groups without an ``MC_PORT`` entry dropped and counted in
       ``MC_UNMAPPED_DROPS``, a poisoned one counted in ``POISON_DROPS`` only
   * - ``latency_and_throughput``
     - release-to-first-beat latency from 64 to 9,216 bytes, of packed cells and of back-to-back
       9,216-byte packets, each at most 40 cycles, and the output beat rate
   * - ``one_queue_single_cell_rate``
     - 1,200 back-to-back 200-byte packets of one context to one port and class leave at 0.99
       packets a cycle or more
   * - ``one_queue_two_cell_rate``
     - 1,000 back-to-back 400-byte packets of one context to one port and class leave at 0.99
       cells a cycle or more, with early and read packets mixed
   * - ``latency_with_stale_slots``
     - a 9,216-byte packet within 40 cycles while three idle open packets hold every slot
   * - ``latency_with_active_slots``
     - with 3, 4, 8 and 16 slow 9,216-byte packets open toward one port, a fast 9,216-byte packet
       and then each slow one complete within 40 cycles
   * - ``latency_with_paced_sources``
     - 3, 4, 8 and 16 sources send three 9,216-byte packets each to one port, one cell each in
       turn at nine cells in ten cycles, and every packet leaves within 40 cycles
   * - ``latency_behind_advanced_slots``
     - a fast 9,216-byte packet that completes while three slow packets of 32 to 34 cells hold
       every slot is read after completion and leaves within 40 cycles
   * - ``weights_with_paced_sources``
     - behind a backlog of two-cell packets of two classes on one port, 16 sources send
       9,216-byte packets of the same classes to that port and complete them in turn. The first
       32 packets follow the weights 3 and 1 (a share of 0.65 to 0.85 for the weight 3), and the
       output is never idle while a packet whose last cell was released more than 40 cycles ago
       has not begun to leave
   * - ``weights_with_open_packets``
     - the same with the sources completing their packets in pairs
   * - ``early_slot_give_up``
     - early packets aborted, cut by a new start, poisoned or longer than 36 cells, and four long
       packets interleaved, with every buffer returned
   * - ``early_staged_ecc_error``
     - a double-bit error in the last cell of an early-staged 9,216-byte packet drops it whole and
       counts it in ``ECC_DROPS``, and the next packet leaves
   * - ``displaced_slot_ecc_error``
     - the same for a packet that takes a slot from a slower packet
   * - ``credit_overshoot_onset``
     - at full size, 32 sources each start a 9,216-byte packet toward one port at once, and every
       cell is taken and delivered
   * - ``reset_in_mid_traffic``
     - no port active during reset, all buffers free and packets whole afterwards
   * - ``first_accesses_after_reset``
     - at both sizes, a 16-cycle core reset with five packets open and two ``MC_PORT`` entries
       set, then cells released and ``MC_PORT`` read and written from the first cycle after it.
       Every access is acknowledged within eight cycles, releases wait only in the cycles the
       accesses take, the open packets are not continued and the groups set before reset are
       unmapped
   * - ``random_release_stress``
     - ten contexts released in random turns with aborts, drops, poison and packing
   * - ``one_queue_back_to_back``, ``shallow_queues_on_one_port``, ``fill_and_drain``
     - ``afa_ebuf_queue`` alone at both sizes (``test_ebuf_queue``): one queue fed and popped every
       cycle, two or three classes of one port kept a few packets deep, and deep queues filled with
       the output stopped, with every popped descriptor equal to the oldest packet of its queue and
       every packet out at the end
   * - ``same_list_back_to_back``, ``append_at_pop_to_empty``, ``append_to_empty_and_pick``,
       ``append_in_fire_cycle``, ``random_appends_and_credit``, ``lanes_in_order``
     - the backlogged flow lists alone at both sizes (``test_esched_list``): one list appended to
       every cycle and granted every third cycle, a flow appended in the cycle the last flow of
       its list leaves, a flow picked in the cycle after it joins an empty list, a flow appended
       behind a one-flow list in the cycle that list is picked, random appends crowded on six
       lists, and flows arriving through the lane FIFOs. Every pick is compared with a FIFO per
       list, every cycle with a pick allowed by credit and the two-cycle rule must pick, and every
       flow leaves by the end
   * - ``adoption_and_grants``
     - no credit before running, adoption, grants up to R, counters
   * - ``grant_at_shaped_rate``
     - credits at ``SHAPER_RATE``, none while ``port_full`` is set
   * - ``idle_budget_cuts``
     - grants cut to R − G at ``IDLE_BUDGET``
   * - ``resend_after_lost_credit``
     - no resend of a credit in flight, one resend after a lost credit
   * - ``statuses_during_grants``
     - statuses from four sources between grants: G rises by 32 to R, no resend
   * - ``status_intake_under_grants``
     - seven groups of flows on four ports are shown one status cell a cycle for 1,500 cycles
       while the ports grant about half a credit a cycle (``test_esched_intake``). No cell is
       refused, over 200 are taken beside a grant decision, and every flow is granted in whole
       credits up to its last request
   * - ``status_and_grant_same_cycle``
     - an adoption of a new session and a raise of R reach a flow from six cycles before a grant
       decision to five after it. The credits sent, with their sessions, are those of a reference
       that replays the decisions and the status in the order of the credit protocol section
   * - ``resends_beside_grant_run``
     - four ports pick in nearly every cycle with every grant cut, and two statuses each decide
       eight resends. Each credit is sent again exactly once within 40 cycles, and
       ``status_ready`` is never low for more than four cycles
   * - ``status_intake_backlog``
     - two rounds of statuses that make every flow of the table backlogged, back to back. The
       intake queue fills behind the lanes of the lists, and every flow is still granted up to its
       request
   * - ``idle_budget_many_flows``
     - sixteen last grants in consecutive cycles, exactly the flows that fit keep idle credit and
       ``IDLE_PEAK`` stays within ``IDLE_BUDGET``
   * - ``cell_queue_under_backpressure``
     - sixteen sources granted in consecutive cycles while the control lane is held for 5 to 300
       cycles at a time: every G rises by 32 to R, and the checker finds no push into a full
       cell queue
   * - ``resend_limits``
     - after a short round trip is learned, no resend for a lost credit less than a refresh
       period old, one at 1.5 periods
   * - ``resend_after_two_lost_credits``
     - the first of two lost credits sent 0.5 to 1 period apart is resent on its own age
   * - ``resend_wait_before_round_trip``
     - ``RESEND_WAIT`` reset value, then with it set to 24 and no round trip learned, no resend
       a step before the wait and one a step after it
   * - ``resend_after_long_round_trip``
     - after a round trip of 1,200 cycles is learned, statuses up to one step short of it cause no
       resend, and one two steps past it does
   * - ``grants_only_to_reachable_sources``
     - no grant toward an unreachable source, a queued cell whose source goes away dropped and
       counted in ``CREDIT_DROPS``, and its credit resent after the source returns
   * - ``grant_rate_backlogged_flows``
     - sixteen backlogged flows on four ports with a status a period receive at least 0.99 of the
       four ``SHAPER_RATE`` settings over 20,000 cycles
   * - ``grant_rate_follows_requests``
     - the same flows at 0.95 of the shaper rates are granted at least 0.99 of the units they
       request over 20,000 cycles
   * - ``grants_reported_by_flow``
     - the units reported to the admission for each of five flows add up to the advance of its G
       in the credit cells, cut grants included, each flow's first status is reported as one
       adoption in its own bank, and every ``FLOW`` write is reported
   * - ``charge_request_one_unit``, ``charge_request_one_credit``,
       ``charge_request_one_credit_and_unit``
     - sixteen flows each ask once for 1, 32 or 33 units beside a deeply backlogged flow of the
       same port (``test_esched_charge``). Each gets exactly the grants that cover its request, and
       the backlogged flow takes what the port earned less 1, 32 or 33 units per flow, within four
       credits over 3,000 cycles
   * - ``charge_idle_spent_at_budget``
     - eight flows of one status group hold idle credit that fills ``IDLE_BUDGET`` exactly, and
       two status cells show all eight spending it, so eight lanes charge the port in one cycle.
       No grant is cut, and the charges of grants and statuses together with the backlogged
       flow's grants equal what the port earned within four credits
   * - ``charge_returns_rounding``
     - 1,200 packets of eight lengths, some multicast and some for another port, leave on the
       output, and the backlogged flow is granted what the port earned plus the rounding of the
       unicast packets above 192 bytes of its port, within four credits
   * - ``charge_status_beside_grant``
     - a flow with R − G = 10 gets a status with E = 740 from 4 cycles before to 8 cycles after its
       first grant decision, and its 20th grant comes within 2 cycles of the time the port needs
       to earn the advance of the older of R and G
   * - ``charge_adoption_new_session``, ``charge_adoption_credit_ahead``
     - sixteen flows holding idle credit are adopted again by a status of a new session, or by
       one whose C is newer than G, and the port is charged nothing for the adoptions
   * - ``charge_interval_bound``
     - up to the last grant of sixteen flows that each ask for 4 units, the port grants more than
       it earned plus four credits, and no more than that plus their unspent idle credit
   * - ``charge_request_one_credit_and_unit_at_budget``
     - the 33-unit request with ``IDLE_BUDGET`` at 0 takes a whole credit and then a cut grant of
       one unit, 16 cuts in all, and the port is charged 33 units per flow within four credits
   * - ``cut_grants_follow_tokens``
     - with ``IDLE_BUDGET`` at 0, sixteen flows ask for one unit each and their statuses repeat
       every 1,000 cycles, with a cut token every 16 cycles. Each gets exactly one grant of one
       unit before the first repeat, and the n-th cut grant never comes before the port has earned
       n − 8 cut tokens
   * - ``credit_entries_follow_credits``
     - with ``IDLE_BUDGET`` at 0, sixteen flows ask for one more unit every 50 cycles for 3,000
       cycles. The port's credit entries stay within the credits it earned plus two and the cut
       tokens plus eight, and its cut grants outnumber its credits
   * - ``held_flow_takes_its_turn``
     - a port that earns a credit every 256 cycles and a cut token every 64, with every grant cut.
       Flows 8 and 16 ask for 4 more units every refresh period and flow 24 once, their statuses
       10 cycles apart in that order. Flow 24 is granted within the first credit and three token
       periods of its first status
   * - ``cut_token_kept_over_stop``
     - ``STATUS.running`` falls 6 to 17 cycles after the port starts, around its first pick,
       decision and cut grant. The cut token assertion of the checker holds and the cuts stay
       within the tokens earned plus eight
   * - ``pick_after_adoption_behind``
     - sixteen listed flows adopt R 20 units behind G before their pick. They get no grant, and
       the backlogged flow takes everything the port earns within four credits
   * - ``idle_starts_at_budget``
     - sixteen flows turn busy in two status cells with a budget for eight idle flows. Eight get
       whole credits and eight are cut to their 4 units within the token bound, ``IDLE_PEAK``
       stays within the budget, and the port is charged 4 units per flow within four credits
   * - ``shaper_rate_default``
     - every ``SHAPER_RATE`` resets to 7,530, 32 times 800 Gb/s in bytes a cycle at 425 MHz

Measured by ``make test`` in the unit test ``latency_and_throughput``, with ``m_axis_tready``
high and each packet sent alone unless noted:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Packet
     - Cycles from the release of its last cell to its first beat
   * - 64 bytes
     - 11
   * - 1,500 bytes
     - 10
   * - 4,096 bytes
     - 10
   * - 9,216 bytes
     - 10
   * - packed cell of three packets
     - 11
   * - six 9,216-byte packets from one source, back to back at one cell a cycle
     - 10 each

The same test releases twelve held 36-cell packets together, and they leave at 1.00 beat a cycle.
Packets of one context to one port and class, sent back to back at one cell a cycle, leave at the
following rates from their first beat to the last beat of the train (unit tests
``one_queue_single_cell_rate`` and ``one_queue_two_cell_rate``, run by ``make test``):

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Packets
     - Packets a cycle
     - Cells a cycle
   * - 1,200 of 200 bytes (one cell)
     - 1.000
     - 1.000
   * - 1,000 of 400 bytes (two cells)
     - 0.499
     - 0.998

The tests with many long packets open toward one port give the following cycles from the release
of the last cell of each packet to its first beat, or from the last beat of the packet before it
when that packet was still leaving. A 9,216-byte packet that opens while three open packets without
a cell for 20 cycles hold every slot takes 17 cycles (``latency_with_stale_slots``).

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Test
     - Open packets
     - Cycles
   * - ``latency_with_active_slots``, fast packet
     - 3, 4, 8, 16
     - 13 in every case
   * - ``latency_with_active_slots``, slow packets
     - 3, 4, 8, 16
     - at most 2, 6, 6 and 6
   * - ``latency_with_paced_sources``
     - 3, 4, 8, 16
     - at most 10 in every case
   * - ``latency_behind_advanced_slots``
     - 3
     - 29, read after completion

The unit test ``credit_overshoot_onset`` runs at full size. The 26 sources that the reset
``IDLE_BUDGET`` admits (3,840 units at 144 units a packet) each start a 9,216-byte packet toward one
port, with their cells interleaved one at a time. With the output stalled, all 936 cells are taken
without a refused arrival, and every packet is delivered once the output runs. A second onset with
the output ready 30 percent of the time gives the same result.

Aedicule-FA interface specification
===================================

Aedicule-FA is a fabric adapter that sits between a line card's packet processor and a
cell-switched three-stage Clos fabric. Packets enter on a 2,048-bit AXI4-Stream interface, are cut
into cells, queued per virtual output queue (VOQ), dequeued against end-to-end credits from the
destination adapter and sprayed cell by cell over every fabric link that reaches the destination.
The destination adapter restores order per (source, class), reassembles the packets and sends them
on its own AXI4-Stream output. This follows the load-balanced method of *Load-Balanced Multipath
Switching* (Section II): spread each queue's cells evenly over all middle paths and restore order
at the output. The fabric is the three-stage Clos network of *Nonblocking Switching Fabrics*
(Chapter 5), stacked as planes.

This document specifies what you see at the ports and registers. It is the reference from which
the testbench and its model are written.

Sizes
-----

Every size is a field of ``afa_pkg::afa_size_t``. The top takes it as parameter ``SZ``.

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 56

   * - Size
     - ``SIZE_FULL``
     - ``SIZE_SMALL``
     - Meaning
   * - ``links``
     - 24
     - 8
     - fabric links
   * - ``adapters``
     - 256
     - 16
     - adapters in the largest system
   * - ``ports``
     - 32
     - 4
     - egress ports
   * - ``classes``
     - 8
     - 8
     - traffic classes
   * - ``voqs``
     - 2,048
     - 128
     - unicast VOQs, in groups of eight
   * - ``ibufs``
     - 16,384
     - 512
     - 256-byte ingress buffers (4 MiB)
   * - ``ebufs``
     - 6,144
     - 512
     - 256-byte egress buffers (1.5 MiB)
   * - ``contexts``
     - 2,048
     - 128
     - reorder contexts, (source, class)
   * - ``flows``
     - 2,048
     - 128
     - egress credit flows
   * - ``sysports``
     - 8,192
     - 512
     - system-port table entries
   * - ``reorder_sets``
     - 1,024
     - 64
     - reorder store sets (by ``reorder_ways``) in each of the two engine slices
   * - ``reorder_ways``
     - 8
     - 8
     - 
   * - ``stash_entries``
     - 16
     - 8
     - reorder store stash in each of the two engine slices
   * - ``mc_groups``
     - 8,192
     - 64
     - multicast groups known at the egress
   * - ``rx_fifo_words``
     - 256
     - 256
     - receive FIFO per link, in words

Field widths never change with the size. A reduced build uses fewer values of the same fields.

Clocks and resets
-----------------

=========  ============================================================================
Clock      Use
=========  ============================================================================
``clk``    Core clock, 425 MHz. Every datapath, every link word and every port except APB.
``pclk``   APB clock, asynchronous to ``clk``. Only the APB slave and its bridge run on it.
=========  ============================================================================

``rst_n`` resets the core and ``presetn`` the APB side. Each is active low and synchronous to its
own clock. Either can be asserted alone.

While ``rst_n`` is low:

* ``s_axis_tready`` is low and no beat is accepted.
* ``m_axis_tvalid`` is low. A packet that was leaving on ``m_axis`` when ``rst_n`` fell ends
  without ``tlast``, and the receiver must discard its beats.
* Every link sends idle words with XOFF clear, and received words are ignored.
* An APB access to any register other than ``SESSION`` and ``STATUS`` completes with ``PSLVERR``
  set and read data 0. Those two are served in the APB domain.

When ``rst_n`` rises, every core register, counter, queue and table valid bit holds its reset
value, so you must program the tables again. The APB-side ``SESSION`` register is incremented and
the core samples it. The adapter then sends nothing but idle words until you set
``CONTROL.enable`` and the quiet timer (``QUIET_CYCLES``) has expired, which ``STATUS.running``
shows. The quiet time is longer than any fabric path, so no cell of the previous session can arrive
after a cell of the new one. ``s_axis_tready`` rises with ``STATUS.running``, and once the ingress buffer has cleared its queue
tables (one queue a cycle, 2,056 cycles at full size), whichever comes later. The first APB access
after reset ends is served normally.

While ``presetn`` is low, ``PREADY`` is low and an access in flight is abandoned. Traffic,
configuration and counters are untouched because they live in the core domain. The session number
in use does not change, because the core samples it only when the core leaves reset, and
``SESSION`` is loaded again from the core's value when ``presetn`` rises.

Top-level ports
---------------

All ports other than APB are synchronous to ``clk``.

=====================  =====  ==============  ================================================
Port                   Dir    Width           Meaning
=====================  =====  ==============  ================================================
``clk``                in     1               core clock
``rst_n``              in     1               core reset, active low
``pclk``               in     1               APB clock
``presetn``            in     1               APB reset, active low
``s_axis_tvalid``      in     1               ingress beat valid
``s_axis_tready``      out    1               ingress ready, low only in reset or before running
``s_axis_tdata``       in     2,048           256 bytes, byte *k* at bits [8k+7:8k]
``s_axis_tkeep``       in     256             valid bytes, contiguous from byte 0
``s_axis_tlast``       in     1               last beat of a packet
``s_axis_tuser``       in     32              ingress sideband, see below
``m_axis_tvalid``      out    1               egress beat valid
``m_axis_tready``      in     1               egress ready, any pattern allowed
``m_axis_tdata``       out    2,048           as ``s_axis_tdata``
``m_axis_tkeep``       out    256             valid bytes, contiguous from byte 0
``m_axis_tlast``       out    1               last beat of a packet
``m_axis_tuser``       out    32              egress sideband, see below
``link_tx_data``       out    links x 128     transmit word of each link, link *i* at [128i+127:128i]
``link_tx_ctrl``       out    links           control flag of each transmit word
``link_rx_data``       in     links x 128     receive word of each link
``link_rx_ctrl``       in     links           control flag of each receive word
``link_rx_valid``      in     links           a receive word is present this cycle
``link_pcs_ok``        in     links           PCS status, low on a PCS fault
``paddr``              in     20              APB byte address
``psel``               in     1
``penable``            in     1
``pwrite``             in     1
``pwdata``             in     32
``pstrb``              in     4               byte strobes, only all-ones writes are defined
``pready``             out    1
``prdata``             out    32
``pslverr``            out    1
``irq``                out    1               level, any unmasked interrupt status bit set
=====================  =====  ==============  ================================================

Packet interfaces
-----------------

A packet is one beat sequence ending with ``tlast``. Every beat but the last carries 256 bytes. A
packet of *n* bytes takes ceil(n/256) beats. The ingress accepts one beat a cycle for as long as it
is running and never applies backpressure in normal operation.

Ingress sideband ``s_axis_tuser``:

=========  ================  ==============================================================
Bits       Field             Meaning
=========  ================  ==============================================================
[31]       ``abort_packet``  on the last beat, discard this packet at the egress
[30:18]    ``mc_group``      multicast group
[17]       ``mcast``         multicast packet
[16:14]    ``tclass``        traffic class
[13:6]     ``adapter``       destination adapter (unicast)
[5:1]      ``port``          destination egress port (unicast)
[0]        reserved          0
=========  ================  ==============================================================

The sideband is sampled on the first beat, except ``abort_packet``, which is sampled on the last.

Egress sideband ``m_axis_tuser``, constant over a packet:

=========  ==============  ================================================================
Bits       Field           Meaning
=========  ==============  ================================================================
[31]       ``error``       set on the last beat of a packet that must be discarded
[30:18]    ``mc_group``    multicast group, 0 for unicast
[17]       ``mcast``       multicast packet
[16:14]    ``tclass``      traffic class after the class map
[13:6]     ``source``      source adapter
[5:1]      ``port``        egress port
[0]        reserved        0
=========  ==============  ================================================================

Every packet leaves with exactly the bytes it entered with. A packet is checked whole before its
first beat is sent, so a packet that lost a cell, carries a poisoned cell or holds an uncorrectable
ECC word is discarded and counted, never sent. ``error`` is therefore never expected in operation.
It is reserved for an uncorrectable word that appears in the output staging buffer itself.

Egress queues and port_full
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A complete packet waits in the output queue of its egress port and class until the output arbiter
takes it. ``afa_ebuf`` tells the credit scheduler that port *p* is full (``port_full[p]``) while the
cells waiting in the queues of port *p* exceed ``PORT_THRESHOLD``. A count equal to the threshold is
not full. A full port earns no credit.

The count holds exactly the cells of the port's packets that are queued and not yet taken by the
arbiter. A packet's cells join the count when its last cell is released and leave it when the
arbiter takes the packet. Cells of a packet that is still open never count, even when they have
already been copied into the output staging buffer, and neither do cells of a packet that the
arbiter has taken, whether it is being read, waits in the staging buffer or is leaving on
``m_axis``. A packed cell counts as one cell. ``port_full`` follows the count one cycle later.

Every bit of ``port_full`` is also set while ``FREE_BUFFERS`` is at or below ``FULL_LEVEL``, one
cycle after the count of free buffers. This covers the cells that no queue counts, such as those
that wait in ``afa_reorder`` for a gap or for ``SKEW_HOLD`` after a reset.

Port shaping
~~~~~~~~~~~~

Each egress port grants credit at its ``SHAPER_RATE``, in 2,048-byte credits per 65,536 cycles. Set
it to 32 times the port's drain rate in bytes per core clock cycle, rounded up (7,530 for 800 Gb/s
at 425 MHz). Ports that share ``m_axis`` in equal parts take 8,192 divided by the number of ports,
rounded up. The shaper is charged for the bytes of unicast packets that sources request and use,
so a port set so grants its rate in payload bytes with unicast packets of any size from 193 bytes.
Packets of 192 bytes or fewer are charged by the 64-byte units of their cells, and idle credit
that a quiet VOQ forfeits is charged as if it were sent.

The port carries that rate only where ``m_axis`` can drain it. ``m_axis`` carries one packet in a
beat, so a packet of *n* bytes takes ⌈\ *n*/256⌉ cycles. A port that is the only user of
``m_axis`` carries at most 200 bytes a cycle (680 Gb/s) with 200-byte packets and 128.5 bytes a
cycle with 257-byte packets, and ports that share ``m_axis`` share those figures. Where the output
is slower than the shaper, ``port_full`` stops the shaper of the port and the port runs at the
output's rate. The egress buffer then holds the port's ``PORT_THRESHOLD`` cells plus what the
sources send on the credits granted in one round trip before ``port_full`` was set.

Data beyond credit
~~~~~~~~~~~~~~~~~~

The destination holds each flow to the credit it granted. A unicast packet is refused when its
first cell is released while the flow has taken its grants since its last adoption plus
``POLICE_START`` units, each cell counted as ⌈bytes/64⌉ units as in Q. The refused packet is
dropped whole, its cells are freed and cost the flow nothing, and it is counted once in
``POLICE_DROPS``. The check comes before the reserve, so a refused packet is never counted in
``ADMIT_DROPS`` as well. Unused grants count only up to ``POLICE_CEILING`` units. Multicast packets
are not checked. The egress guide (Admission by flow credit) gives the state, the worked cases and
the settings under which a flow that keeps to its credit is never refused.

A source beyond its credit therefore delivers what it is granted, its excess takes egress buffers
only between its arrival and its release, and the sources that keep to their credit keep their
share of the ports.

Admission and queueing
~~~~~~~~~~~~~~~~~~~~~~

The system-port table, indexed by {``adapter``, ``port``}, gives the VOQ base of the destination,
and the class map gives the offset of the class inside its group of eight VOQs. A multicast packet
goes to the multicast queue of its class. The decision is taken at the first beat. The packet is
dropped whole and counted once, in the first counter of this list whose condition holds:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Condition
   * - ``DROP_CLASS``
     - ``tclass`` is not below ``PLANES.class_count`` (unicast and multicast)
   * - ``DROP_UNMAPPED``
     - the system-port entry is not valid (unicast)
   * - ``DROP_AGED``
     - the destination ``adapter`` has aged out (unicast, see below)
   * - ``DROP_DEPTH``
     - the VOQ holds more cells than ``DEPTH_LIMIT``
   * - ``DROP_RESERVE``
     - free ingress buffers are below ``RESERVE``

A dropped packet takes no buffer, and every one of its beats is accepted and discarded. The free
ingress buffers are counted at the first beat, and every cell of the packets admitted before it
counts as taken, including cells not yet written to the buffer and a packed cell that is still
open. While such cells are on their way, this count is lower than ``FREE_BUFFERS``. ``RESERVE``
resets to 43 and is never lower, which covers a maximum packet and the 8 buffers that the ingress
buffer keeps free, so every admitted packet finds a buffer for each of its cells.

A packet longer than 9,216 bytes is cut at 9,216 bytes. Its 36th cell is poisoned and ends the
packet, and its further beats are accepted and discarded without taking buffers. A packet with
``abort_packet`` set has its last cell poisoned. A poisoned packet is never delivered.

The scheduler starts a packet only when it knows the packet's length or has a maximum packet of
credit. For every unicast VOQ it holds a lookahead of packet lengths by packet number. A packet
that is complete while fewer than 16 earlier packets of its VOQ are queued (``HEAD_LOOKAHEAD``)
enters it with its enqueue event, and a deeper one when the ingress buffer dequeues the last cell
of the packet 16 before it. The lookahead therefore holds the next 16 packets of the VOQ whatever
the depth of its backlog. Sixteen packets last longer than the round trip from a dequeue to the
announcement it causes, so a VOQ whose credit covers its backlog starts one cell every cycle behind
a backlog of any depth and any mix of packet sizes.

Unreachable destinations
~~~~~~~~~~~~~~~~~~~~~~~~

A destination adapter is reachable while a link that is up and in ``ACTIVE_LINKS`` has a
reachability row that names it. In mesh mode the adapter itself is always reachable. Every
destination is unreachable from a core reset until a row names it, and rows are only taken while
``STATUS.running`` is 1.

When a destination becomes unreachable, every packet that has started toward it is abandoned. Its
remaining cells are freed without being sent and counted in ``ABANDONED_CELLS``, and the receiver
discards the packet. Packets queued for it that have not started stay queued, and packets that
arrive for it are still admitted, so a short loss of reachability costs only the abandoned
packets.

Age-out is timed only while ``STATUS.running`` is 1. A destination that stays unreachable ages out
between ``AGE_OUT`` and ``AGE_OUT`` x 17/16 cycles after it became unreachable or after
``STATUS.running`` rose, whichever is later. When it ages out:

* every VOQ of the groups that name it in ``GROUP`` is flushed, one VOQ at a time. Each flush frees
  the VOQ's cells, counts in ``FLUSHES`` and sets Q to E, so ``DEQUEUED`` then equals E. A VOQ not
  yet flushed when the destination becomes reachable again is not flushed and keeps its packets.
* C is raised to E where it was behind E, and left as it was otherwise. Q therefore never passes
  C, the flushed cells hold no credit, and credit that the VOQ held beyond its backlog stays with
  it. ``CREDIT`` shows C less the units the VOQ forfeited, as always.
* from then on, until the destination is reachable again, every unicast packet whose ``adapter``
  names it is dropped at its first beat, takes no buffer and counts in ``DROP_AGED``. Multicast
  packets are not affected.

Packets for the destination are admitted again from the second cycle after it becomes reachable.
The next status of each flushed VOQ carries E and C as the flush left them. Where the flush raised
C, that C is ahead of the G the destination holds, so the destination adopts R := E and G := C from
it (see the credit section). It therefore grants nothing for the flushed cells, and new packets of
the VOQ are granted as a fresh backlog.

While ``STATUS.running`` is 0 no destination is aged and none ages, however long you take to write
the tables, so bring-up flushes no VOQ. A destination that had aged out stops being aged one cycle
after ``STATUS.running`` falls.

Packing
~~~~~~~

Whole unicast packets of at most 192 bytes that follow each other to the same VOQ are packed into
one cell, up to three packets and 256 bytes, back to back with no padding. A packed cell closes
when the next beat cannot join it, or after ``PACK_HOLD`` cycles without a joining packet. Multicast
packets and packets with ``abort_packet`` set are never packed.

Fabric links
------------

Each link carries one 128-bit word a cycle in each direction with a control flag. A word with the
flag set is a header word or an idle word. A cell is one header word followed by its payload words,
which have the flag clear. The transmitter sends a word every cycle and places queued cells back to
back with no idle word between them. A received word counts only when ``link_rx_valid`` is high.

Header word
~~~~~~~~~~~

=========  =============  ===================================================================
Bits       Field          Meaning
=========  =============  ===================================================================
[127:125]  ``cell_type``  0 idle, 1 unicast data, 2 multicast data, 3 status, 4 credit,
                          5 reachability, 6 and 7 invalid
[124:117]  ``source``     sending adapter
[116:104]  ``dest``       destination adapter, or the multicast group for multicast data
[103:101]  ``tclass``     traffic class
[100:85]   ``seq``        unicast: per (destination, class) sequence number; multicast:
                          {packet tag [9:0], cell index [5:0]}; 0 in control cells
[84]       ``epoch``      bit 0 of the sender's session number
[83]       ``sop``        first cell of a packet
[82]       ``eop``        last cell of a packet
[81]       ``poison``     the cell's packet must be discarded
[80:79]    ``fc``         bit 0: the sender's receive side is in XOFF; bit 1 is 0
[78:70]    ``length``     valid payload bytes, 1 to 256
[69:65]    ``port``       egress port of the destination
[64:57]    ``offset2``    byte offset of the second packet of a packed cell, 0 if absent
[56:49]    ``offset3``    byte offset of the third packet of a packed cell, 0 if absent
[48]       reserved       0
[47:16]    ``crc32``      payload CRC-32
[15:0]     ``crc16``      header CRC-16
=========  =============  ===================================================================

The packets of a packed cell have these lengths: the first ``offset2`` bytes (or ``length`` if
``offset2`` is 0), the second up to ``offset3`` (or up to ``length``), the third up to ``length``.
A packed cell has ``sop`` and ``eop`` both set.

An idle word has ``cell_type`` 0, the ``fc`` field and its CRC-16, and every other field 0.

Payload words
~~~~~~~~~~~~~

A cell of ``length`` bytes sends max(4, ceil(``length``/16)) payload words, so every cell is 64 to
256 payload bytes on the link. Payload word *i* carries payload bytes 16i to 16i+15, byte 16i at
bits [7:0]. Bytes past ``length`` are sent as zero. Control cells are always 64 bytes long.

Check codes
~~~~~~~~~~~

* ``crc16`` is the CRC-16 with polynomial 0x1021, initial value 0xFFFF, no reflection and no final
  XOR over header bits [127:16], most significant bit first. It equals CRC-16/CCITT-FALSE of the 14
  bytes ``header >> 16`` in big-endian order. The link transmitter computes it, because it inserts
  ``fc``.
* ``crc32`` is the IEEE 802.3 CRC-32 of the payload bytes as sent, zero padding included. It equals
  ``zlib.crc32`` of those bytes. The ingress computes it once for data cells and the builder of
  each control cell computes it for that cell. A data cell poisoned for an uncorrectable ingress
  buffer word is sent with a zero payload and the CRC-32 of those zeros.

A receiver drops and counts a cell whose CRC-16 or CRC-32 fails, whose type is invalid, or whose
framing is wrong (a control word before the expected payload words are complete, or payload words
outside a cell).

Flow control
~~~~~~~~~~~~

``fc[0]`` carries the sender's receive-side XOFF state in every idle word and every header, so it
reaches the far end even while the link is busy with cells. The receive side asserts XOFF while its
FIFO holds at least its capacity less the flow-control round trip and one full cell, and while the
egress reorder store is full. A transmitter never starts a new cell while the last ``fc[0]`` it
received on that link is set. The cell in progress completes.

Link state
~~~~~~~~~~

A link goes down at once when ``link_pcs_ok`` falls, when no word has been received for 64 cycles,
or on an error burst of four dropped cells within 1,024 cycles. It comes back up only after
``LINK_UP_CYCLES`` of clean reception with ``link_pcs_ok`` high. A down link still sends idle words.
Cells queued on a link when it goes down are dropped and counted. A link that goes down leaves the
spray set in the cycle after it is reported, well within the 32 cycles the requirements allow.

Data cells and sequence numbers
-------------------------------

Each unicast cell carries a 16-bit sequence number per (destination, class). The numbers start at
0 when the sender's core leaves reset and advance by one per cell. Numbers are compared by serial
arithmetic: *a* is newer than *b* when (*a* − *b*) mod 2\ :sup:`16` is non-zero and below
2\ :sup:`15`. The receiver keeps one context per (source, class) with the next expected number.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - (seq − expected) mod 2\ :sup:`16`
     - Outcome
   * - 0
     - released at once
   * - 1 to 4,095
     - held in the reorder store
   * - above 61,439 ((expected − seq) mod 2\ :sup:`16` from 1 to 4,096)
     - a duplicate, dropped and counted
   * - anything else
     - out of window, dropped

Out-of-window cells, and the cells dropped after a discarded packet until the next start of
packet, are counted in no register.

The gap timer of a context runs only while a later cell is held, and is measured from the arrival
of the oldest held cell, also while the receiver is still looking for the first held cell past the
gap. When it reaches ``GAP_TIMEOUT`` the missing cells are declared lost: the open packet is
discarded, held cells up to the next start of packet are dropped, and the context continues at the
first held cell. The skip repeats at once over every further gap with a held cell past it that is
also older than the timeout, so a run of losses from one link fault waits for the timeout once. The
reorder guide (Timers) gives the cycles from the timeout to the decision.

A packet that is open with nothing held is discarded after ``OPEN_TIMEOUT`` since its last
released cell. This timeout is far longer than the slowest scheduling interval of a weighted class,
so a packet whose cells are only being sent slowly is never cut. The context keeps its expected
number and drops cells until the next start of packet.

When the sender's reset is seen through a changed epoch bit, the context expects sequence number 0
and discards its open packet. When the start is unknown (after the receiver's own reset, or after
four out-of-window cells in a row, which follow a sender reset that the epoch bit missed), arrivals
are held for ``SKEW_HOLD`` from the first one, and the context then begins at the lowest held start
of packet. This keeps packets that arrive out of order after a reset.

The cells of one stream can reach the receiver further apart than the fabric's path skew, because
a cell on the slow path may also wait behind other cells at the fabric port into the receiver.
``SKEW_HOLD`` therefore defaults to 3 us (1,275 cycles), 2 us of path skew plus 1 us for that
wait. A hold of exactly the path skew drops a context's first packet whenever its start of packet
takes the slow path and then waits at that port.

Multicast cells
~~~~~~~~~~~~~~~

Multicast cells are not sequenced per (destination, class). Each (group, class) flow is hashed to
one of the 64 buckets of ``MC_BUCKET``, and every cell of the flow leaves on the link of its bucket,
in order. Multicast takes no credit. It competes with unicast for the dequeue lane by
``MC_WEIGHT``, and a multicast cell is sent only when its link has a free transmit slot, so it never
waits in the shared data lane.

Packets pinned to different links are sent in parallel, so multicast as a whole is limited by the
dequeue lane of one cell a cycle rather than by the rate of one link. The scheduler takes the cells
of complete packets off the class queue ahead of sending them, and queues each cell on its link, up
to 256 cells a link, once the packet's head announcement has named its group. A packet waiting for a
busy or backpressured link therefore holds back only the packets behind it on the same link, and
the other packets of its class once 256 cells wait for that link.

The packet tag of a multicast cell (``seq[15:6]``) holds the link in bits [9:5] and a packet count
per (class, link) in bits [4:0], so every packet of one (source, class) that can be open at the
receiver has its own tag. The receiver reassembles by (source, class, packet tag). A missing cell
index or a timeout discards the packet, and a start of packet that finds the reassembly table full
is discarded and counted in ``MC_TABLE_DROPS``.

When a link leaves the set, ``afa_spray`` moves its buckets to other links, and once the link
holds no bucket the scheduler relinks the cells queued for it. A packet that already has a cell on
the lost link cannot be completed elsewhere, because its packet tag names that link. Its remaining
cells are freed unsent and counted in ``ABANDONED_CELLS``, and the receiver discards the packet.
Every other queued packet moves whole, in order, to the link that its flow's bucket names when its
first cell moves, so only packets with a cell on the lost link are lost. The relink takes two
cycles for each queued cell, and a cell whose new link queue is full waits for room. Each relink
read takes the place of a multicast send. A link that waits for its relink sends nothing, even
when it holds a bucket again.

From the first moved bucket until the relink ends, the only cells that join a link queue are the
rest of a packet already partly queued on a link that keeps its buckets. The relink starts once
every such packet is queued whole. A relinked packet therefore never lands between the cells of a
packet of its class, and the later cells of a moved flow cannot overtake the relinked ones.

Lost links are relinked one at a time, in turn. If a link that took relinked cells is lost before
the relink ends, the later packets of those classes stay queued on the first link, and a second
relink of that link moves them after the cells of the second link have moved, so each flow stays
in order. The same happens to a packet whose new link is itself waiting for its relink and is
full or still holds an unfinished packet of its class.

A link that fails at a receiving adapter loses the multicast cells that were on their way over it,
and the fabric delivers the later cells of the same flows on another link of that adapter. A
packet that had a cell on the failed link then misses that cell index, or sees no cell for
``GAP_TIMEOUT`` cycles, and is discarded whole at that member only. Its copies at the other members
are not affected. On a link failure, at either end, a multicast copy may be lost only if its packet
had a cell on the failed link.

The adapter needs the fabric to place the multicast copies toward a member so that the copies on
any one receive link of that member, added to the link's share of the unicast sprayed to the
member, stay within the link's rate. Unicast cells on a link that carries more wait behind the
copies, and a unicast cell that reaches the receiver ``GAP_TIMEOUT`` after a later cell of its
stream is declared lost. A fabric that sends each copy on the member's link at the position of the
link it came in on meets this, because the multicast of one source then never gathers from several
of its links onto one link of a member. A placement by flow hash can gather several flows on one
member link and does not.

A link that takes over a bucket sends no multicast cell for ``SKEW_HOLD`` cycles, so cells of the
moved flows still in the fabric on the old path arrive first and no flow is reordered. If you write
``MC_BUCKET`` while multicast traffic runs, the moved flows take the same hold. Cells of a moved
flow that are already queued for its old link still leave on that link, unless the write leaves
the link without a bucket, in which case it is relinked as above.

Control cells
-------------

Status, credit and reachability cells are 64 bytes long, with ``sop`` and ``eop`` both set,
because each is a whole message. Their ``tclass``, ``seq``, ``poison``, ``port``, ``offset2`` and
``offset3`` are 0. Their payload is a 512-bit vector, byte
*k* at bits [8k+7:8k].

Status cell (``cell_type`` 3), sent by the source adapter to the destination of a VOQ group:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Bits
     - Field
     - Meaning
   * - [10:0]
     - ``first_flow``
     - first of the eight flows of this group at the destination
   * - [21:11]
     - ``first_voq``
     - first VOQ of the group at the source
   * - [29:22]
     - ``session``
     - the source's session number
   * - [31:30]
     - reserved
     - 0
   * - [32+48i+23 : 32+48i]
     - E\ :sub:`i`
     - cumulative enqueued count of VOQ ``first_voq`` + i, for i = 0 to 7, advanced by any idle
       credit the VOQ forfeited (see the credit section)
   * - [32+48i+47 : 32+48i+24]
     - C\ :sub:`i`
     - cumulative credit count of the same VOQ
   * - [511:416]
     - reserved
     - 0

Credit cell (``cell_type`` 4), sent by the destination to a source adapter:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - ``session``
     - the source session stored in the flows of every entry, which all share one session
   * - [15:8]
     - ``valid``
     - entry *i* is present when bit *i* is set
   * - [31:16]
     - reserved
     - 0
   * - [32+40i+10 : 32+40i]
     - ``voq``
     - source VOQ of entry *i*, for i = 0 to 7
   * - [32+40i+15 : 32+40i+11]
     - reserved
     - 0
   * - [32+40i+39 : 32+40i+16]
     - G\ :sub:`i`
     - cumulative granted count
   * - [511:352]
     - reserved
     - 0

Reachability cell (``cell_type`` 5), sent by a fabric element on each of its links, or in mesh mode
by an adapter on each of its links:

=========  ==================  ============================================================
Bits       Field               Meaning
=========  ==================  ============================================================
[255:0]    ``reach``           bit *d* set when the link the cell arrived on may carry cells
                               for destination adapter *d*
[263:256]  ``sender``          fabric element or adapter number
[264]      ``from_adapter``    the sender is an adapter (mesh mode)
[511:265]  reserved            0
=========  ==================  ============================================================

A link's row of the reachability table is replaced whole by each reachability cell. A row that is
not refreshed within ``REACH_TIMEOUT`` is cleared.

Receiving control cells
~~~~~~~~~~~~~~~~~~~~~~~

A received control cell never holds back the data cells behind it on its link. Each link hands a
whole status, credit or reachability cell to a control output of its own, beside its data output,
and goes on assembling the cells behind it. The control output keeps the first 64 payload bytes.
``afa_rxarb`` takes control cells in two lanes. Link *l* belongs to lane *l* mod 2, and the
loopback lane of mesh mode to lane ``links`` mod 2. Each lane takes one control cell a cycle by
round robin over its links and writes it in the next cycle to the queue of its type.

.. list-table::
   :header-rows: 1
   :widths: 20 12 30 38

   * - Queue
     - Depth
     - Read by
     - Drops counted in
   * - status
     - 32
     - ``afa_esched`` (``status_rx``)
     - ``STATUS_QUEUE_DROPS``
   * - credit
     - 16
     - ``afa_isched`` (``credit_rx``)
     - ``CREDIT_QUEUE_DROPS``
   * - reachability
     - 16
     - ``afa_reach`` (``reach_rx``)
     - ``REACH_QUEUE_DROPS``

A lane never waits for a queue. The depth counts every cell in the queue, the one presented to its
reader included. A cell is written while the queue holds fewer cells than its depth, counting a
cell of lane 0 written in the same cycle, and is otherwise dropped and counted. A cell that the
reader takes in the same cycle does not make room for it. When both lanes carry a cell for one
queue in the same cycle, the cell of lane 0 is written first. Cells that arrive while
``STATUS.running`` is 0, credit cells for another adapter and cells of any other type are taken
and dropped without entering a queue. They are not counted in the drop registers, and the link
window's events report them.

Dropping is safe because every control message is replaced by a later one. A status or credit
cell carries cumulative counts, so a dropped one costs only the wait for the next one, and a dropped
credit that no later grant covers is resent as a lost credit (see the credit protocol). A dropped reachability cell leaves its link's row unchanged, and the row is cleared only
when no reachability cell has refreshed it for ``REACH_TIMEOUT``. ``STATUS_QUEUE_PEAK``,
``CREDIT_QUEUE_PEAK`` and ``REACH_QUEUE_PEAK`` give the most cells each queue has held since reset.

The control cells of one link reach each queue in the order in which the link received them.
Cells of different types from one link go to different readers, and their relative order is not
kept. A link holds one control cell at its control output. A second control cell that is whole
before its lane has taken the first waits in the link's cell assembly and holds the words behind
it, but only until the lane takes the first cell, which is within one round of the lane (12 cycles
at 24 links).

Spraying by plane capacity
~~~~~~~~~~~~~~~~~~~~~~~~~~

The adapter spreads the unicast cells for a destination evenly over its links whose rows name that
destination, skipping only a link with no free transmit slot. The share of its cells that a source
sends through each plane therefore follows the number of its links that name the destination in
that plane. Planes do not exchange cells, so a plane can deliver toward adapter *d* no more than
*d*'s own working links in that plane carry, and the fabric keeps each source's share within it.
Status and credit cells for a destination take the same planes toward it, so they are spread over
the links that name it in the same way, in a rotation of their own.

Let *w*\ (*x*, *p*) be the number of working links of adapter *x* in plane *p*, counting the links
that the fabric elements at their far ends see as up. In the rows that a fabric sends on the links
of adapter *a* in plane *p*, destination *d* is named as follows:

* on min(*w*\ (*a*, *p*), *w*\ (*d*, *p*)) of *a*'s working links in plane *p*, and on no other link
* on no link of plane *p* when the plane's middle stage cannot reach *d*

Which of *a*'s links name *d* is the fabric's choice. It can differ from one destination to the
next and from one refresh to the next, so the rows of one plane need not be equal.

With every link working, each link of a plane names every adapter that the plane reaches. When
adapter *d* loses four of its six links in plane 0 at full size, each source finds *d* named on two
of its six links in that plane and on all six in each other plane. It then sends *d* one cell in
ten through plane 0, and each of *d*'s 20 working links carries the same load. When a source has
lost links of its own in a plane, *d* is named on all of the source's remaining links there unless
*d* has fewer still.

A fabric element sends new rows on every link once per refresh period. For up to one period after
a link fails or returns, a plane can take more than its share toward the adapter concerned. The
excess waits in the fabric under its flow control and drains once the new rows arrive. A row that
names a destination on fewer links than the rule allows costs throughput only. In mesh mode the
rows come from the adapters' own reachability cells and each names only its sender.

.. include:: credit.rst

Modes
-----

The mode registers are written while ``CONTROL.enable`` is clear, except ``ACTIVE_LINKS``, which
can be changed at any time and takes effect like a link fault or a link coming up.

* Fabric mode, or direct mesh mode (``CONTROL.mesh_mode``) of up to four adapters. In mesh mode
  every adapter sends a reachability cell naming itself on each link once per refresh period, so the
  same table learns which links reach which peer, and cells for the adapter itself take an internal
  loopback lane.
* System size, 2 to 256 adapters (``ADAPTER.system_size``).
* Active link map (``ACTIVE_LINKS``) and plane count (``PLANES.plane_count``).
* Class count 1, 2, 4 or 8 (``PLANES.class_count``).

Clearing and setting CONTROL.enable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``STATUS.running`` falls one cycle after ``CONTROL.enable`` is cleared. Clearing it stops the
adapter without draining it:

* ``s_axis_tready`` falls at the next packet boundary. A packet whose first beat was accepted is
  accepted to its last beat and queued as usual, and no further packet is accepted.
* Packets already queued stay queued. A VOQ that holds credit can still send its packets, and
  multicast queues are still served.
* No status, credit or mesh reachability cell is sent. Every link keeps sending idle words with its
  flow-control state, and cells already handed to a link are sent.
* Every cell received while ``STATUS.running`` is low is discarded. Data cells toward this adapter
  are therefore lost, and credit, status and reachability cells are ignored. The egress still sends
  packets that were complete in its buffer.
* With no reachability cells taken, every reachability row times out after ``REACH_TIMEOUT``, so
  every destination becomes unreachable. No destination ages out while stopped, and a destination
  that had aged out is no longer aged, so no VOQ is flushed and the queued packets wait.

When you set ``CONTROL.enable`` again, ``STATUS.running`` rises one cycle later, because the quiet
time runs only once after each core reset, and ``s_axis_tready`` rises one cycle after that. The
age-out time of every unreachable destination starts again from the rise of ``STATUS.running``. A
credit lost while the adapter was stopped is sent again by the destination's resend rule, so
queued packets leave without loss once running.

To change a mode without losing packets, stop offering packets to every adapter, wait until each
one's ``FREE_BUFFERS`` is back at its reset value, then clear ``CONTROL.enable`` on all of them.

Class count
~~~~~~~~~~~

``PLANES.class_count`` sets how many traffic classes the adapter admits. At the first beat the
sideband ``tclass``, before the class map, is compared with it, and a unicast or multicast packet
whose class is not below the count is dropped whole and counted in ``DROP_CLASS``. Nothing else
depends on the class count. ``CLASS_MAP``, the class weights, the groups of eight VOQs, the reorder
contexts and the egress queues are the same for every count, so the classes below it keep their
VOQs and weights. The supported counts are 1, 2, 4 and 8. Any other value is compared in the same
way, so 0 refuses every packet and 9 to 15 admit every class.

A new count applies to every packet whose first beat is accepted after the write. Packets already
queued are sent as before, whatever their class.

Plane count
~~~~~~~~~~~

``PLANES.plane_count`` describes the fabric and may be 1, 2, 3 or 4. It need not divide the number
of links. Link *i* belongs to plane *i* mod ``plane_count``. The adapter itself reads nothing from
the field: it sprays each destination's cells over the eligible links in index order, and that
order visits the planes in turn for every plane count, so each plane takes a share of the cells in
proportion to its links that name the destination (see spraying by plane capacity). With every link
working that is its share of the links. The field reads back as written, and values 0 and 5 to 7
are reserved.

Active link map
~~~~~~~~~~~~~~~

``ACTIVE_LINKS`` acts on the transmit side only. A link outside the map carries no data or control
cell from this adapter and does not count toward the reachability of any destination. Its receive
side is unchanged. Cells that arrive on it are checked, counted in ``RX_CELLS`` and taken like
cells of any other link, reachability cells still refresh its row in ``REACH_ROW``, and its
transmitter keeps sending idle words with its XOFF state. Cells already queued on a link when it
leaves the map are still sent. The link state in ``LINK_UP`` is not affected.

In fabric mode the fabric elements keep sending on such a link, so no cell in flight toward you is
lost. To take a link out of service in both directions, remove it at the far end as well. In mesh
mode no reachability cell is sent on an inactive link, so the peer's row for it times out after its
``REACH_TIMEOUT`` and the peer stops sending on it too.

Concurrent requests
-------------------

This section gives the outcome wherever two requests can meet on one address or resource.

* A register write to a table that the datapath is reading in the same cycle (system-port table,
  flow table) waits for a free cycle. The datapath is never stalled by it, and a lookup sees either
  the old or the new entry.
* A credit cell and a dequeue that reach the same VOQ in the same or nearby cycles are both applied,
  and the scheduler's start decision always sees the newest C and Q (see the credit section).
* A reachability cell and a row timeout on one link in the same cycle: the cell wins and the row is
  replaced.
* A status cell for a flow and a grant to the same flow in the same cycle: the grant takes effect
  in the cycle in which it is written to the flow, two cycles after its pick. A status applied to
  the flow before that cycle, including in the cycle of the grant's decision, comes first and the
  grant is computed from the state after it. A status applied in that cycle or later is applied
  after the grant (see the credit section).
* Two APB accesses never overlap, because the bridge holds ``PREADY`` low until the core answers.
* Events from several units in one cycle set their interrupt status bits together. A write of one
  to a status bit in the same cycle as a new event of that bit leaves the bit set.
* An enqueue of a VOQ that meets the forfeit of its idle credit cancels the forfeit when
  ``afa_isched`` sees the enqueue before it applies the forfeit, and the VOQ keeps its credit.
  Otherwise the credit is forfeited and the new packet waits for a grant (see the credit section).
* The enqueue and the dequeue of one VOQ in the same cycle are both served. A dequeue of a VOQ whose
  only cell is being enqueued in that cycle is not issued, because the scheduler only sees a cell
  after its enqueue event.
* A flush of an aged-out VOQ and enqueues of that VOQ: the flush frees every cell enqueued before
  the ingress buffer runs it, including cells enqueued after the scheduler issued it, and every
  freed cell is counted in Q. A cell enqueued in the cycle the flush runs, or later, stays queued
  and is flushed in turn. After any flush, Q equals E for the cells the flush reached, and
  ``FREE_BUFFERS`` is back to its value without them once the free path has walked the queue.

Register map
------------

.. include:: registers.rst

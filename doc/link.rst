Links, spray and receive arbiter
================================

Each fabric link has its own link layer (``afa_link``), which frames cells into 128-bit words,
checks what it receives and keeps the link state. ``afa_spray`` chooses the link of every cell and
hands cells to the link transmitters, and ``afa_rxarb`` gathers the cells that the links receive
and passes them to the egress units. This guide gives the rules you need to drive and check these
blocks beyond the cell format in the interface specification.

Link transmitter
----------------

A link holds up to four data cells (``TX_SLOTS``) and one control cell. ``afa_spray`` hands a data
cell over only into a slot it has reserved, and a control cell only while ``ctrl_ready`` is high.
Queued cells leave word by word with no idle word between them. When data and control cells both
wait, the transmitter alternates between them.

The transmitter writes ``fc`` and ``crc16`` into every header and idle word it sends, so the
values of those fields in a handed-over header are ignored. It starts no new cell while the last
``fc[0]`` it received with a good CRC is set, and the cell in progress completes. After reset the
far end counts as being in XOFF until its first good control word arrives.

A data slot is released (``slot_release`` for one cycle) when its cell starts. While the link is
down it sends only idle words, drops one queued data cell a cycle with a ``slot_release`` pulse,
discards its control cell and cuts any cell in progress. During reset it sends idle words with XOFF
clear.

Link receiver
-------------

A received word counts only while ``rx_valid`` and ``pcs_ok`` are both high. The receiver frames
cells by the control flag and the header length, then checks the header CRC-16 and the payload
CRC-32 in a pipeline. Only whole good cells enter the receive FIFO, so a bad cell leaves no words
behind. The cell assembly reads words from the FIFO into the cell register while their cell is
still being checked and drops them when the receiver drops the cell. While the receiver drops a
cell, the assembly reads no word, but it may still take a held header of an earlier good cell, and
it keeps that header's length so the words behind it stay framed. A whole cell that the receive
arbiter has not yet taken waits in an output register of its own, and the assembly meanwhile reads
the next cell into the cell register. Data cells and control cells (status, credit and
reachability) have separate output registers, so a control cell that waits for the arbiter never
stops the data cells behind it. The link therefore drains its FIFO at one word a cycle while the
arbiter serves other links, and a cell goes straight to its output register with its last word
when that register is free. Only a second control cell that is whole while the first still waits
stops the assembly, until the arbiter's control lane takes the first. In ``uniform-mix-spread`` of ``make perf`` this cut the share of
cycles that A's links spent in XOFF from 0.045 to 0.015 and raised what A received from 0.979 to
0.989 of the offered load. On the mesh testbench a full cell of 16 payload words reached the
receive arbiter 6 cycles after its last word. At most one error is counted per received word, as
follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Received word
     - Outcome
   * - Control word with a bad CRC-16
     - one error, the cell in progress is dropped, payload words are ignored until the next good
       control word
   * - Good header of an invalid type (6 or 7)
     - one error, then as for a bad CRC-16
   * - Good idle word or header inside a cell
     - one error for the cut cell, a header starts the next cell
   * - Last payload word with a bad CRC-32
     - one error, the cell is dropped
   * - Payload word outside a cell
     - one error for the first such word, the rest are ignored until the next good control word

The FIFO holds ``rx_fifo_words`` (256) words. XOFF is asserted while it holds at least 175 words,
which leaves 64 words for the flow-control round trip and 17 for the far end's cell in progress, and
while ``hold`` is high. The link itself uses about 26 of the 64 round-trip words, so the wires and
PCS of both directions together may add at most 38 cycles. The receiver still delivers good cells
while the link is down.

Link state
----------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Effect on ``up``
   * - ``pcs_ok`` low
     - low two cycles later
   * - 64 cycles without a received word
     - low three cycles after the 64th empty cycle
   * - Fourth error within 1,024 cycles
     - low in the cycle after the fourth error is found
   * - ``LINK_UP_CYCLES`` cycles without any of the above while down
     - high in the following cycle

``link_event`` pulses for one cycle in the cycle before each change of ``up``.

Link choice
-----------

``afa_spray`` answers each pick in the same cycle. For a unicast pick the eligible links are those
that reach the destination, are up, are set in ``ACTIVE_LINKS`` and have a free slot. The answer is
the lowest eligible link above the last link chosen for that destination, or the lowest eligible
link when there is none above. The first pick toward a destination after reset takes the lowest
eligible link. Links are assigned to planes round robin, so this order also interleaves the planes.
The fabric names a destination in each plane on only as many links as the plane can carry toward
it (see spraying by plane capacity in ``doc/interface.rst``), so the round robin divides each
destination's cells among the planes in proportion to that capacity with no weight of its own.
A pick with no eligible link, which can only follow a change of the link set in the cycle before,
takes the lowest link with a free slot that is down or inactive, else the lowest link with a free
slot, and its cell is then dropped or lost on that link. A multicast pick takes the link given
with it. In mesh mode a pick toward the adapter itself takes ``LOOPBACK_LINK`` (31).

Each pick reserves a slot on its link. ``dest_ok`` and ``link_ok`` are registered from the slot
counts at the end of the cycle. A link counts as good when it is up, active and has at most two
slots in use, which leaves one slot for a pick made in the cycle after the flags were read. A link
that goes down leaves ``link_ok``, ``dest_ok`` and the same-cycle choice in the cycle in which
``up`` falls.

Cell build
----------

A unicast cell gets the next sequence number of its (destination, class), starting at 0 after
reset. A multicast cell gets a packet tag in ``seq[15:6]`` and its index in the packet in
``seq[5:0]``. The tag is the cell's link in bits [9:5] and a packet count kept per (class, link) in
bits [4:0], which advances after the cell with ``eop``. Packets of one class leave on several links
at once but one after another on each link, so the tag tells apart every packet of a class that can
be open at the receiver. The header carries the adapter's identity and ``SESSION[0]`` as the epoch.
A cell whose link is down when it reaches the data lane is dropped and counted in
``DROPPED_LINK_DOWN``, and still uses its sequence number so that the receiver sees the gap.

Status and credit cells go to an eligible link with a free control buffer that is not taking a data
cell in the same cycle. Among those the link with the fewest reserved slots is chosen, and ties
rotate from the last link that took a control cell for the same destination. One rotation shared by
every destination would wrap onto the lowest link whenever it passed the links that do not name a
destination, so that link's plane would carry more of the destination's control cells than its
share. A status or credit cell whose destination has no up and active link is dropped at once.
Reachability cells go on the link they name and are dropped if that link is down. In mesh mode
status and credit cells for the adapter itself take the loopback lane.

Each of the 64 multicast buckets names one link, bucket *b* link *b* mod ``links`` after reset.
While the set of up and active links holds at least one link, every bucket that names a link
outside the set is moved, one bucket a cycle and the lowest-numbered bucket first. This applies
alike to a link that leaves the set, to a link that has not been in the set since reset (because it
never came up or is left out of ``ACTIVE_LINKS``) and to a link that software writes. Each moved
bucket takes the next link of the set after the link that took the previous moved bucket (after
reset, after link 0), so the moved buckets are spread over the links of the set. No bucket moves
while the set is empty. A link that enters the set takes no bucket back. If your links come up at
different times, the first links up therefore take the buckets of the others, and you can spread
them again by writing ``MC_BUCKET`` once ``LINK_UP`` shows every link. The scheduler moves the
multicast cells already queued for a link that holds no bucket any more to the links that their
buckets name, as described under multicast cells in the interface specification.

Receive arbiter
---------------

``afa_rxarb`` takes at most one data cell a cycle from the data outputs of the links and the
loopback lane, the oldest first. A cell's age counts from the first cycle it is presented, and cells
presented in the same cycle are taken in link order with the loopback lane last. A flop for each
pair of sources records which of their two cells came first (300 flops at full size), so the
choice compares no ages. A data cell therefore waits only for cells presented before it, which is
at most one from every other source. With the data output ready, a cell is taken within 24 cycles
at full size (8 at ``SIZE_SMALL``), and under full load every source has one cell in every 25
taken. A round robin has the same worst case but reaches it in normal operation. The cells of a
sprayed packet arrive on successive links in step with its pointer, so a cell that arrives a few
cycles late on a link just served waits a whole round behind newer cells, and so does the next cell
of that link.

Control cells go through two lanes and three queues, as the interface specification describes
under receiving control cells, and leave on ``status_rx``, ``credit_rx`` and ``reach_rx`` with the
arrival link (31 for the loopback lane). Each queue presents its oldest cell from an output
register. A control cell that its lane takes in cycle *t* is in the lane
register in *t* + 1, is written to its queue at the end of that cycle and reaches its reader in
*t* + 3 at the earliest. Credit
cells are queued only when their destination is the adapter's own identity. Cells of other types,
foreign credit cells and every cell that arrives while ``STATUS.running`` is 0 are taken and
dropped.

The lanes and depths follow from the control load. A link can deliver at most one control cell in
five cycles, because a control cell is five words long. In ``make perf`` an adapter with 20
working links receives 0.86 to 1.02 control cells a cycle in ``control-64-200-spread`` and 0.88 in
``control-256-spread`` (``doc/performance.rst``), about what a single grant a cycle could take, so
two lanes leave each lane loaded to about half. With 13 requesters a lane serves every link
within 12 cycles, so no link waits on a reader. The status queue covers bursts of two cells a
cycle against ``afa_esched``'s intake, and the reachability queue covers a refresh that arrives on
every link at once. Of 25 such cells the queue holds at most 14 at once, because the lanes write two
a cycle for 12 cycles while the reader takes one a cycle from the third cycle on. The credit queue covers bursts against ``afa_isched``, which checks one credit entry a
cycle.

The arbiter reports a source and epoch on the peer interface only for the first data, status or
credit cell from that source and when the epoch changes. Status and credit cells count once a lane
has taken them, also when their queue drops them. When several cells show a change in one cycle,
the data cell is reported first, then the cell of lane 0, then that of lane 1, and a change not
reported is reported with the next cell from its source. ``hold`` toward the links follows the
reorder store's hold.

Registers and events
--------------------

``LINK_UP`` in the link window is built from the ``link_event`` pulses. The counters of each link
are described in the register map.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Event bit
     - Spray window
     - Link window
   * - 0
     - a data cell dropped for a lost link
     - a link went down
   * - 1
     - a multicast bucket moved
     - a link came up
   * - 2
     - a control cell dropped without a route
     - a credit cell for another adapter dropped
   * - 3
     - unused
     - a cell dropped while not running

Unit tests
----------

The unit testbenches in ``dv/unit/link``, ``dv/unit/spray`` and ``dv/unit/rxarb`` run on the reduced
build with the checkers bound. They compare the design with Python models written from these rules.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - link idle and link up
     - idle words and ``fc``, up after exactly the clean period, XOFF from ``hold``
   * - link down and recover
     - down on ``pcs_ok`` and on loss of words, up again after the clean period
   * - link transmit back to back
     - 84 cells of every length with no idle word between them, headers and payloads
   * - link XOFF
     - no cell starts under the far end's XOFF and the cell in progress completes
   * - link receive back to back
     - 282 cells of every length and type under random backpressure
   * - link receive errors
     - one count for each of eight error kinds, good cells around them delivered
   * - link error burst
     - three errors keep the link up, four within 1,024 cycles take it down
   * - link cells around an error burst
     - four corrupt cells straight behind good ones, four times with the output ready 0.9 to 0.05
       of the time, every good cell delivered whole and 16 errors counted
   * - link FIFO round trip
     - 600 full cells with 20-cycle wires, a busy transmitter and long stalls, most FIFO use 203
       of 256 words and nothing lost
   * - link reset in traffic
     - XON idle words in reset, counters cleared, traffic resumes
   * - spray balance
     - exact round robin per destination with the control lane active
   * - spray control plane shares
     - status cells for a destination not named on the top two of eight links, each named link
       and each plane within 10 and 5 percent of its share
   * - spray slots and link loss
     - every pick, ``dest_ok``, ``link_ok`` and control link against the model while links fail
   * - spray loopback
     - mesh cells for the adapter itself in sequence on the loopback lane
   * - spray multicast numbering
     - packets of two classes interleaved over eight links, tag and cell index of every header
   * - spray multicast buckets
     - buckets of a link that never comes up, of links left out of ``ACTIVE_LINKS`` and written
       with a link outside the set are moved in the order and to the links of the spreading rule,
       and none moves while no link is up
   * - link data behind a waiting control cell
     - 20 data cells pass a status cell held at a stalled control output, and the data behind a
       second control cell waits until the first is taken
   * - link mixed cells on both outputs
     - 400 data and control cells with both outputs stalled at random, each output in order
   * - receive arbiter
     - routing, drops, one data cell a cycle, the oldest first, with no wait longer than one cell
       of every other source, peer reports and the link window, and every control cell taken,
       queued or dropped as the lane and queue model of ``dv/unit/rxarb/rxarb_model.py`` decides
   * - receive arbiter late cell
     - cells returned one a cycle in link order with two cells late on links just served, each
       taken in the cycle that the oldest-first model gives
   * - receive arbiter full queues
     - every control output stalled: each queue fills to its depth, the rest is dropped and counted
       in the drop registers while a data cell is taken every cycle
   * - receive arbiter control bursts
     - bursts from every link under random stalls, the cells of each link in order in each queue

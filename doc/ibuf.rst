Ingress buffer
==============

``afa_ibuf`` stores every cell that ``afa_pkt_in`` hands over until ``afa_isched`` sends or frees
it. It keeps one queue per VOQ and one multicast queue per class, tells ``afa_req`` and
``afa_isched`` about every enqueued cell and the length of every complete packet before it reaches
the head of its queue, and answers the admission query of ``afa_pkt_in``. This guide gives the rules you need to
drive and check the unit beyond the interface specification.

Buffers and banks
-----------------

The buffer holds ``ibufs`` cells (16,384 in the full build, 512 in the reduced build), one cell per
256-byte buffer. Bit 0 of a buffer number selects one of two banks of single-port RAM, and the
other bits select the row. A row contains the 32 data words and two words of cell descriptor, each
64-bit word with its own (72,64) SECDED code, so a row is 2,448 bits wide.

Each bank has its own free list. Rows that were never used come from a counter, so the lists need
no fill after reset, and returned rows go through a FIFO in a two-port RAM. A cell is always written
to the bank that the dequeue pipeline is not reading in that cycle. When no read takes place, the
bank with more free buffers is chosen. When the bank opposite the read has no free buffer, the read
yields for that cycle and the cell goes to the bank that was to be read. A yield holds the whole
dequeue pipeline for one cycle and repeats as long as the condition holds.

Queues and lanes
----------------

The queues are numbered 0 to ``voqs`` - 1 for unicast VOQs and ``voqs`` + class for multicast
queues, whose ``voq`` field carries the class. Every queue is kept as four linked lists (lanes).
Cell *n* of a queue, counted from reset, goes to lane *n* mod 4, and the dequeue pipeline takes
the lanes in the same order. A lane is read once every four dequeues of its queue, which leaves
four cycles for its next-pointer read, so one queue can be dequeued every cycle.

Each pipeline keeps its own cumulative cell and packet counts per queue and reads the other's
counts. A cell enqueued into a lane that holds no cell becomes the lane head directly. Otherwise it
is linked behind the lane tail in the next-pointer RAM. Each next pointer is stored in two copies,
each with its own SECDED code, and copy B is used when copy A is uncorrectable.

After reset the queue tables are cleared one queue a cycle (2,056 cycles in the full build, 136 in
the reduced build). ``enq.ready`` and ``deq.ready`` are low until the clear has finished.

Enqueue
-------

``enq.ready`` is high except during the table clear and while fewer than 8 buffers are free. The
least ``RESERVE`` keeps every admitted packet above that limit (see Admission), so ``afa_pkt_in``
never sees ``enq.ready`` low in operation. A cell accepted in cycle *t* is written in cycle *t* + 1,
and its ``qevt`` event is presented in cycle *t* + 2. The event carries ``cell_units`` =
ceil(``length`` / 64) and the new cumulative E of the queue, and on the last cell of a packet
``pkt_units`` and ``ahead`` (described below). E is kept for multicast queues too, but only the
unicast value has a meaning.

Packet lengths ahead of the head
--------------------------------

The scheduler learns the length of every complete packet once, before it reaches the head of its
queue, so it always knows the next packets of a queue it serves. The packets of a queue are
numbered by complete packets from reset (16 bits, wrapping), and a flush does not change the
numbering. A unicast packet is within the lookahead when fewer than ``HEAD_LOOKAHEAD`` (16) earlier
packets of its queue are still queued, and a multicast packet only when it is at the head.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - How the length is told
   * - Unicast packet within the lookahead when its last cell is enqueued
     - ``qevt.ahead`` is set on the event of its last cell, which carries ``pkt_units``. The
       packet is never announced on ``head``.
   * - Unicast packet deeper than that
     - Announced on ``head`` with its number when the last cell of the packet 16 before it is
       dequeued
   * - Multicast packet at the head when its last cell is enqueued
     - Announced on ``head`` at once
   * - Multicast packet behind another
     - Announced on ``head`` when the last cell of the packet before it is dequeued or walked

``head.number`` carries the packet's number, and ``pkt_units`` and ``mc_group`` are taken from the
descriptor of its last cell. The enqueue and dequeue sides decide against counts from before the
cycle, so a packet whose last cell is enqueued in the cycle that the dequeue of the packet 16
before it commits is announced by the dequeue side.

The packet table holds the length and group of every packet that is announced later, at the buffer
of the last cell of the packet one lookahead before it (one packet for a multicast queue), so the
dequeue of that cell reads it. The enqueue side keeps, per queue, the last-cell buffers of the
latest 16 packets for this. Announcements pass through a 16-entry queue, the dequeue side first
when both sides announce in one cycle. The dequeue side announces at most one packet a cycle,
after a dequeue or a multicast walk, and it makes every unicast announcement. The enqueue side
announces a multicast packet only when every earlier packet of its class has been dequeued or
walked, which is at most one packet per class beyond those that the dequeue side has made room
for, so the queue cannot overflow. An announcement caused by an enqueue appears four cycles after
the cell is accepted, and one caused by a dequeue or walk six cycles after the command is
accepted, later only while announcements queue up.

Dequeue
-------

A command accepted in cycle *t* is committed in cycle *t* + 1, and for ``DEQ_SEND`` the cell
appears on ``icell`` in cycle *t* + 4, plus one cycle for every yield in between. Cells leave in
command order, with the link of their command. ``deq.ready`` is low only in a yield cycle, during
the table clear, and while four flushes are waiting for the free path.

For ``DEQ_FLUSH``, ``deq.flushed`` is high for one cycle, in cycle *t* + 2 plus one cycle for every
yield in between. The flush frees every cell whose ``qevt`` event was presented before that cycle.
A cell whose event is presented in that cycle or later stays queued. ``afa_isched`` adds the
arrivals of the flushed VOQ to Q up to the cycle before the report, so a flush counts every cell it
frees, including cells enqueued while the command waited in the scheduler's dequeue FIFO, at
``deq.ready`` or in a yield. After any flush Q therefore equals E as far as the flush reached, and
``FREE_BUFFERS`` returns every freed buffer once the free path has walked the queue.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Effect
   * - ``DEQ_SEND``
     - The head cell is read, corrected and sent on ``icell``. A cell with an uncorrectable word
       leaves with ``poison`` set and a zero payload, and its ``crc32`` is replaced by the CRC-32
       of those zero words, so that the far end discards the packet by its poison rather than as
       a CRC error. Its buffer is freed.
   * - ``DEQ_FREE``
     - The head cell is removed and its buffer freed without a read.
   * - ``DEQ_FLUSH``
     - Every cell enqueued before the command is committed is removed from the queue at once and
       handed to the free path, and ``deq.flushed`` reports it. A cell enqueued in the same cycle
       as the commit stays queued.

A multicast command can also use ``walk`` and ``by_buffer``, and then works as follows.

* With ``walk`` set, the head cell of the class queue is taken off the queue and its buffer number
  appears on ``deq.walked_buffer`` with ``deq.walked`` in cycle *t* + 2 (later by any yield). The
  cell is neither read nor freed. Walk reports come in command order, and head announcements follow
  walks exactly as they follow sends.
* With ``by_buffer`` set, the cell in ``deq.buffer``, which an earlier walk reported, is read and
  sent on ``icell`` with ``DEQ_SEND`` or freed unread with ``DEQ_FREE``. The queue is left alone
  unless ``walk`` is also set.

One command can carry both, so a walk and a send by buffer share a cycle. ``deq.walked_eop`` gives
the ``eop`` bit of the walked cell. The scheduler must name every walked buffer exactly once in a
later send or free, and walk only cells of complete packets, which it counts from the ``qevt``
events.

A send or free of an empty queue is ignored, and the checker reports it as a protocol error. The
scheduler only learns of a cell from its ``qevt`` event, so an enqueue and a dequeue of one queue in
the same cycle never touch the same cell and are both served.

The free path walks the lanes of a flushed queue and returns one buffer a cycle. It reads next
pointers only in cycles that the dequeue pipeline leaves free, and it returns a buffer only to a
bank that the dequeue pipeline is not returning a buffer to in that cycle, so a flush never costs a
dequeue cycle. Cells of a packet that arrive after the flush stay in the queue, and the packet's
length is told like any other when its last cell arrives.

Admission
---------

``adm.answer_valid`` follows ``adm.query_valid`` by ``ADM_LATENCY`` (2) cycles.
``answer_over_limit`` is set when the queue holds more cells than ``DEPTH_LIMIT``, counting every
cell enqueued and not yet dequeued or flushed when the query was made.

``free_low`` and ``free_spare`` are registered levels, updated every cycle and not tied to a
query. ``free_low`` is set while fewer than ``RESERVE`` buffers are free, and ``free_spare`` gives
the free buffers beyond ``RESERVE`` (0 while ``free_low`` is set). A cell accepted on ``enq`` in
cycle *t* is counted in both from cycle *t* + ``ADM_COUNT_LAG`` (3). ``afa_pkt_in`` takes the
cells that the levels do not yet count from ``free_spare`` itself (packet ingress guide,
Admission).

``RESERVE`` is never below 43, and a write of a lower value stores 43. A packet admitted at 43
free buffers, with every cell ahead of it counted, places 35 cells before its last, so its last
cell still finds the 8 free buffers that ``enq.ready`` needs.

Errors and injection
--------------------

Every data word and both pointer copies are checked on each read. An armed injection
(``CSR.INJECT``) corrupts the next write of its target only. It flips bit 0, and bit 1 as well for
a double error, of data word 0 (``INJECT_IBUF_DATA``) or of the chosen pointer copy
(``INJECT_IBUF_PTR_A``, ``INJECT_IBUF_PTR_B``). A pointer is written only when a cell is linked
behind another, so the first four cells of an empty queue write none.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Case
     - Event bit
     - Counter
   * - Single-bit error in a data row or a pointer copy
     - 0
     - ``ECC_CORRECTED``, once per row or pointer read
   * - Uncorrectable data word (cell sent poisoned)
     - 1
     - ``ECC_UNCORRECTABLE``
   * - Uncorrectable pointer copy repaired from the other
     - 2
     - ``POINTER_REPAIRED``
   * - Both pointer copies uncorrectable
     - 3
     - ``ECC_UNCORRECTABLE``

When both copies of a pointer are uncorrectable, the rest of that lane is lost and its buffers stay
taken until the next core reset. You should treat event bit 3 as fatal.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Offset
     - Register
     - Fields and reset value
   * - ``0x000``
     - ``FREE_BUFFERS``
     - RO, buffers in both free lists
   * - ``0x001``
     - ``RESERVE``
     - [15:0], default 43, a lower write stores 43
   * - ``0x002``
     - ``DEPTH_LIMIT``
     - [15:0] cells, default 1024 (reduced builds 448)
   * - ``0x010``
     - ``ECC_CORRECTED``
     - 32-bit counter
   * - ``0x011``
     - ``ECC_UNCORRECTABLE``
     - 32-bit counter
   * - ``0x012``
     - ``POINTER_REPAIRED``
     - 32-bit counter

Verification
------------

The unit testbench (``dv/unit/ibuf``) drives the reduced build against a Python model of the queues
written from this guide and the interface specification. The model checks every event's ``ahead``
flag and every announcement's length, group and number. The checker ``afa_ibuf_check`` is bound in
and checks buffer conservation (free + queued + walked + in flight = ``ibufs``), buffer ownership
on every pop, push and write, bank steering, the yield condition, and the handshakes. The following
tests were run, all passing. No test runs a flush across a read yield.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and checks
   * - ``random_traffic``
     - 5,000 cells in packets of 1 to 6 cells over 15 VOQs and 2 multicast queues, random sends,
       frees and flushes, phases of slow and full-rate dequeue, every output compared with the model
   * - ``back_to_back_one_voq``
     - 64 dequeues of one VOQ issued every cycle leave one cell a cycle
   * - ``bank_yield_nearly_full``
     - bank 0 with 20 free buffers and bank 1 with 40, one VOQ read from bank 1 while 36 cells
       arrive, the read yields and no cell is lost
   * - ``pointer_copy_repaired``
     - double-bit error in copy A and then copy B of a queued packet, every cell delivered, and a
       single-bit error corrected
   * - ``data_double_error_poisons``
     - double-bit data errors in a 256-byte and a 40-byte cell deliver each cell poisoned, as
       zeros whose ``zlib.crc32`` is its ``crc32``, and a single-bit error is corrected
   * - ``flush_frees_queue``
     - flush of a partly sent queue returns every buffer, and the queue works afterwards
   * - ``head_announcements``
     - only the head packet of a multicast queue is announced, the next one when the head
       packet's last cell leaves
   * - ``admission_answers``
     - depth answer two cycles after the query, ``free_low`` against ``RESERVE``
   * - ``admitted_packet_fits``
     - a 36-cell packet admitted at ``RESERVE`` free buffers, with an idle cycle before its last
       cell, never meets ``enq.ready`` low; refused one buffer below; writes of 0 and 42 read 43,
       50 reads 50, each admitted 3 buffers above with ``free_spare`` 3; sent anyway at 42 free
       it stalls
   * - ``free_levels_count_enqueues``
     - 30 single-cell packets in runs with gaps from 24 buffers above ``RESERVE`` to 6 below it,
       ``free_low`` and ``free_spare`` in every cycle against the cells driven 3 or more cycles
       earlier
   * - ``stream_one_voq``
     - 600 cells through one VOQ at one enqueue and one dequeue a cycle, 606 cycles in all
   * - ``head_announcements_back_to_back``
     - 40 single-cell packets and 6 three-cell packets of one VOQ sent one a cycle, the first 16
       packets told by ``ahead`` and the other 30 announced with length and number
   * - ``announcements_run_ahead``
     - 227 packets of one and two cells (300 cells) queued on one VOQ, exactly 16 told by
       ``ahead`` and none announced before any dequeue, then one dequeue a cycle, and every packet
       *n* + 16 announced exactly six cycles after the dequeue of the last cell of packet *n* is
       accepted
   * - ``announcements_keep_up``
     - 180 single-cell packets of one VOQ dequeued one a cycle while 180 single-cell packets
       arrive for twelve other VOQs and four multicast classes, every deep packet announced 6 to
       14 cycles after its dequeue (6 to 10 measured), and the queue never overflows
   * - ``flush_report_window``
     - eight runs of eight enqueues of one VOQ, one a cycle, each with a flush accepted in a
       different cycle of the run, ``deq.flushed`` two cycles after acceptance, E at the report equal to the model's
       E at the flush, exactly the cells with later events left and sent, and every buffer free
       afterwards
   * - ``multicast_walk_ahead``
     - two multicast queues walked ahead, the walked cells sent by buffer in reverse order beside
       further walks and two freed, every cell, link and announcement against the model and every
       buffer free at the end
   * - ``announcements_beside_walks``
     - twelve rounds in which a 200-packet VOQ announces one packet a cycle while a single-cell
       packet arrives for each of the eight empty multicast classes, then each class is walked
       empty with a send by buffer in every walk, every announcement against the model and every
       deep one at most 22 cycles after its dequeue (6 to 12 measured)
   * - ``flush_beside_walks``
     - four flushes of a VOQ that takes a cell every cycle, each between a walk that sends by
       buffer and a second such walk followed by a send or free by buffer, ``deq.flushed`` two
       cycles after acceptance, E at the report equal to the model's, and every buffer free at the
       end
   * - ``reset_mid_traffic``
     - core reset with 199 cells queued, both ready signals low in the first cycle after it, a
       register read in that cycle, then every buffer free and the queues working

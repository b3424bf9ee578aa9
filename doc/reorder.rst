Reordering and reachability
===========================

``afa_reorder`` restores the order of unicast cells per (source, class) context and decides for
every stored cell whether ``afa_ebuf`` delivers it, drops it or discards the packet it belongs to.
``afa_reach`` keeps the reachability table of the fabric links and the epoch and generation of every
peer. This guide gives what you need to drive and check both blocks beyond the interface
specification, which defines the sequence window and the timeouts.

Reorder engine
--------------

Descriptors arrive from ``afa_ebuf`` on ``rdesc`` with the cell already stored. The contexts are
split over two engine slices by the parity of the context number (``{source, class}``), so that
the classes of one source and the sources of one class both spread over the slices. Multicast
cells go to slice 0, which holds the reassembly table. Each slice has a 16-entry intake queue,
and ``rdesc.ready`` is high while both queues have room. Each slice has its own context RAM,
reorder store, timer scan and 64-entry release queue, and the two release queues are merged onto
``rel`` round robin. So the decisions of one context leave in the order they are made, while
decisions of contexts in different slices may pass each other.

In each slice, one operation a cycle passes through three stages:

#. The operation is selected and the context RAM and the four store banks are read.
#. The keys of the four looked-up sequence numbers are compared with the ways of both rows of each
   bank and with the stash. Writes that the RAM read missed are merged first.
#. The engine decides. Hits are corrected for the decision made one cycle earlier (an entry it
   removed, or the entry it inserted), and the context is taken from that decision when it touched
   the same context. The new context state and store rows are written back. Each looked-up cell
   leaves in its own lane (cell i of the lookup in lane i), with a flag for an abort ahead of it
   and one for an abort after the run. The lanes are registered and packed into the release queue
   in the next cycle, so the decision never works out queue positions.

So back-to-back operations on one context always see each other's results, with no stall. To keep
the forwarded context off the decision path, each slice decides twice in parallel, once from the
context read in stage 2 and once from the context written by the previous decision, and a select
registered in stage 2 picks one outcome. This adds no stage and no cycle of latency.
``GAP_TIMEOUT``, ``OPEN_TIMEOUT`` and ``SKEW_HOLD`` are registered at the input of each slice, so a
new setting applies one cycle after it reaches the core.

An operation is one of the following:

* an arrival from the intake queue (unicast or multicast), which can also carry a scan of its
  context,
* a scan of four consecutive sequence numbers of one context, which drains held cells or looks for
  the first held cell past a gap,
* a purge step, which drops held cells left over from a reset context,
* a timer expiry found by the timer scan.

Follow-on scans and purge steps wait in an eight-entry queue and go first, unless an arrival
carries the scan at the head. Timer expiries go before arrivals, and they also take a turn ahead
of the follow-on queue (see Timers). An arrival is taken only while the release queue has room for
the releases of every operation in flight and the stash has at least three free entries.

A cell that is next in sequence is released in the decision cycle. A later cell is held. When the
expected cell arrives and cells are held behind it, the same decision also releases the held cells
among the next three sequence numbers, which its own lookup has already read. Only when the run
goes past them is a scan queued, which releases up to four held cells in one cycle and queues the
next scan, so a long run of held cells drains at the ``rel`` rate of one cell a cycle. The release
queue is deep, so that such a drain, which fills it up to four cells a cycle while ``rel`` empties
it at one, seldom stops the arrivals of its slice.

Carried scans
~~~~~~~~~~~~~

A queued scan does not take an operation of its own while an arrival of the same context waits.
The arrival carries it. The arrival is looked up in the bank of its own sequence number, and the
scan uses the banks from its position up to that bank, which gives it one to three positions in
lanes 1 to 3. The engine decides the arrival first and then the scan, so the result is the same
as two operations in a row. Because each bank is read once and written once, the store needs no
second port. When the arrival needs the bank that the scan starts in, the arrival goes alone and a
later arrival carries the scan. After three such arrivals in a row the scan goes alone.

A scan queues the next one three cycles after it is selected, which is too slow for a context that
fills at one cell a cycle. Each slice therefore keeps a guess: the context of the last scan it
selected and the position just past that scan's lookup, where the next scan starts if the run goes
on. An arrival of that context carries the guessed scan when the follow-on queue has nothing to
go first. A decision that would queue a scan exactly where the carried scan one stage behind it
starts leaves the work to that scan and queues nothing. A scan whose context ends its walk drops
the guess. Every carried scan is checked against the walk position of its context like any other
scan, so a wrong guess only uses lanes that the arrival did not need.

A search for the first held cell past a gap (see Timers) is not carried by an arrival less than a
lookup behind it. Arrivals that fill the gap in order would each take the bank just past the
search and leave it one lane, so it would stay just ahead of them. In a cycle in which the slice
has no other operation, it takes the guessed step of a search on its own, and a decision leaves
its next scan to such a step as it does to a carried scan.

Held cells therefore cost no operation of their own in the common case. One context with most
cells out of order is taken at 1.000 arrivals a cycle, with no intake stall, in the
``single_context_rate`` unit test at both sizes, which offers one cell a cycle with each cell up to
60 cycles late (more than the path skew of the fabric model). Spread over eight contexts and both slices, the ``sustained_rate_spread`` test
measured 0.999 arrivals a cycle at ``SIZE_SMALL`` and 1.000 at ``SIZE_FULL``.

Per-cell outcome
~~~~~~~~~~~~~~~~

Every cell released in order is delivered or dropped by the rule below. ``open`` is set while a
packet of the context has delivered its start and not its end.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cell
     - Releases
   * - ``sop``, no packet open
     - ``REL_DELIVER``
   * - ``sop``, packet open
     - ``REL_ABORT``, then ``REL_DELIVER``
   * - not ``sop``, packet open
     - ``REL_DELIVER``
   * - not ``sop``, no packet open
     - ``REL_DROP``

So after a discarded packet the context drops cells until the next start of packet without any
extra state. Cells behind the window are dropped with ``REL_DROP`` and counted in ``DUPLICATES``.
A cell whose sequence number is already held is dropped and counted the same way.

Reorder store
-------------

Each slice keeps its held descriptors in a table of ``reorder_sets`` sets of ``reorder_ways`` ways,
so the two slices together hold twice that many. The table is split into four banks by the two low
sequence bits, so the four sequence numbers of one scan are in four different banks and are looked
up in one cycle. Each bank has two halves with a row index from a different hash of (context,
sequence). A new descriptor goes into the half whose row holds fewer entries. A descriptor that
finds both rows full goes into the stash (``stash_entries`` entries, searched in parallel).

``hold`` is raised while no more than a quarter of the stash of either slice (at least two entries)
is free, which makes every link assert XOFF. A slice takes no arrival while fewer than three of its
stash entries are free. No held cell is ever dropped for lack of room. The store is freed again by
the drain or by a gap timeout.

Each entry holds the context, the upper 14 sequence bits, a 4-bit incarnation tag of the context,
the buffer, the descriptor fields that are not implied by the context, and its arrival time.

Timers
------

The timer state of every context is copied into 16 lane RAMs of its slice, and the scanner of each
slice reads one row of 16 contexts a cycle. The expired contexts of a row are offered to the engine
one at a time, lowest lane first, and the scanner reads the next row once all of them were taken.
The engine checks the context again before it acts, so a copy that is a few cycles old never causes
a wrong decision. A scan that reads a row in the cycle one of its lanes is written gets the new
timer. The register-file macro leaves such a word undefined, and a false expiry would take an
operation ahead of the arrivals.

An offered expiry goes before arrivals. It also takes a turn ahead of the follow-on queue and of
carried scans, by the fourth counted cycle in which it is offered (``TIMER_TURN``, N = 4), so
neither arrivals nor follow-on operations can hold it off. A cycle is counted when the engine could
take a new operation, that is, the release queue has room for 16 releases and the follow-on queue
has an entry that no operation in flight has reserved. The multicast reassembly timer has its own
turn of the same length, and the unicast timer goes first when both are due.

With C contexts in the slice (``contexts`` / 2), R = C / 16 rows and M = min(C, 16) − 1 other
contexts in a row, the timer operation of a context is decided at most

   (C + M) × N + 2R + 3

counted cycles after its timer expired. Every other context can be offered ahead of it once, and
those of its own row once more after the scanner comes round, each within N counted cycles. The
scanner spends at most two cycles on a row, because a row read while expired lanes wait is read
again once they are taken, so a loaded row is never more than a cycle old. Three cycles pass from
the last row read to the decision. A context taken in the last three cycles is not loaded again,
because the engine writes its copy only after it has decided. The bound is 17 cycles for the two
contexts of the proof, 327 at ``SIZE_SMALL`` and 4,287 (10.1 us) at ``SIZE_FULL``, and it can
only be approached when every context of the slice expires at once. A context that expires alone
is decided within N + 2R + 3 counted cycles. A cycle without room in the release queue
stops the engine, so it is not counted. The follow-on queue is full only while eight scan or purge
walks run, and each of them ends within its walk.

In the ``timer_beside_drains`` unit test a gap timer expires while three other contexts of its
slice drain 99 held cells each. The gap timeout was decided about 8 cycles after the expiry. On a
copy of the RTL of the previous revision, where the drains went ahead of the timer, it took 251
cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Timer
     - Runs while
     - Measured from
   * - gap
     - a later cell is held, except while a drain releases held cells from the expected one and
       while a walk looks for the oldest held cell
     - the arrival of the oldest held cell
   * - open
     - a packet is open and nothing is held
     - the last release
   * - skew
     - the start of the context is unknown
     - the first arrival

On a gap timeout the open packet is discarded (``REL_ABORT``), ``GAP_TIMEOUTS`` counts one, and
the context continues at the first held cell. When the drain then stops at another gap while a
held cell is already older than ``GAP_TIMEOUT``, that gap is skipped in the same decision and
counted again, so every skipped gap counts one.

The oldest held cell of a context is always its lowest held run start. A run start is a cell that
was held past every other held cell of the context and not next to the highest of them, and its
entry in the store is marked. Run starts arrive in the order of their sequence numbers, and a cell
held below a run start arrived after it. The context records the lowest held cell while it is known, the run of
consecutive held cells that ends at the highest held cell (the far run), one more run of
consecutive held cells below it (the mid run), and the oldest arrival in each run. A held cell that
extends neither run starts the mid run when there is none, and a cell held past the far run starts
a new far run and turns the old one into the mid run.

Each context also keeps two maps of 256 bits, one bit per block of 16 sequence numbers of the
window: the blocks that hold a held cell and the blocks that hold a held run start. A bit is set
when a cell is held and cleared when the expected cell leaves its block, so the maps are exact for
every block past the one of the expected cell. The one exception is a cell held near the far edge
of the window whose block wraps onto that of the expected cell, whose bit is kept. A new tag starts
with both maps clear.

When a drain stops at a gap, the first held cell past the gap is the first one that its lookup
found, or the first cell of the lower tracked run when the held count equals the cells of the two
runs. Otherwise a walk looks it up: it finishes the block of the gap, then jumps to the next block
marked in the held map and steps through that block, so it looks up at most 32 sequence numbers,
eight steps of four. A step covers four sequence numbers, or one to three when an arrival of the
context carries it, and a slice with no other operation takes the next step at once rather than
wait for the step before to be decided. A step is queued three cycles after the step before it or
carried by an arrival, so a walk that no other operation of its slice holds up covers at least one
sequence number a cycle. The gap timer runs during this walk. When it expires before
the walk ends, the gap is counted, cells that arrive behind the walk are dropped as duplicates, and
the context skips to the first held cell as soon as the walk finds it.

When the drain released the oldest held cell, the timer takes the arrival of the first marked run
start past the gap from the same lookup, or of the lower tracked run when the runs hold every cell
left. Otherwise the timer stops, and a walk through the run start map finds that arrival within 32
more sequence numbers, after the first held cell past the gap is known. So the timer never runs from a
time later or earlier than the arrival of the oldest held cell. The skip repeats at once over every
further gap while the oldest held cell is still held and older than ``GAP_TIMEOUT``, because its
timer would expire again at once, and over a gap whose first held cell is itself that old.

A held cell is therefore decided at most ``GAP_TIMEOUT`` after the arrival of the oldest held cell
plus the timer bound above. The scan that releases it follows within a few cycles, and the held
cells released ahead of it leave at one a cycle. When the skip repeats over further gaps, each
further gap is skipped at most one walk after the skip before it, and in the same step when its
first held cell is in the lookup or in the tracked runs. When a drain stops at a gap less than one
walk before the timeout, or less than two when it released the oldest held cell, and the cells it
needs are neither in its lookup nor in the tracked runs, the decision waits for those walks to
end.

The unit tests below hold cells at places up to the far edge of the window while the gap below
them fills in order from cycle 20, one cell every 3 or 4 cycles, some with one early pair swapped.
The held cells arrive 3 cycles apart from cycle 0 unless the table gives their cycles in
parentheses. S is the last delivered sequence number and ``GAP_TIMEOUT`` is 1,700. Each held cell
must be released within 1,723 cycles at ``SIZE_SMALL`` and 1,843 at ``SIZE_FULL`` of the arrival
of the oldest cell still held, which adds the bound of a context that expires alone and 8 cycles
of pipeline, plus 32 cycles (a walk of 32 sequence numbers at one a cycle) for each held cell
released after the timeout before it. ``GAP_TIMEOUTS`` must match the model. The table gives the
last release.

.. list-table::
   :header-rows: 1

   * - Test
     - Held, in order of arrival
     - Fill
     - ``GAP_TIMEOUTS``
     - Released, ``SIZE_SMALL``
     - Released, ``SIZE_FULL``
   * - ``gap_timer_during_fill``
     - S + 4,096
     - 3 cycles, pair swapped
     - 1
     - 1,711
     - 1,740
   * - ``gap_timer_edge_pair``
     - S + 4,096, S + 4,095
     - 3 cycles, pair swapped
     - 1
     - 1,712
     - 1,740
   * - ``gap_skip_below_edge``
     - S + 4,096, S + 1,001
     - 3 cycles, pair swapped
     - 2
     - 1,716
     - 1,740
   * - ``gap_skip_below_edge_far``
     - S + 4,096, S + 3,001
     - 4 cycles, pair swapped
     - 2
     - 1,716
     - 1,742
   * - ``gap_skip_after_drain``
     - S + 3, S + 4,096
     - 3 cycles
     - 1
     - 1,715
     - 1,734
   * - ``gap_skip_after_drain_late``
     - S + 41, S + 4,096
     - 4 cycles, pair swapped
     - 1
     - 1,715
     - 1,735
   * - ``gap_skip_scattered``
     - S + 4,096, S + 3,001, S + 2,001
     - 3 cycles, pair swapped
     - 3
     - 1,719
     - 1,743
   * - ``gap_skip_scattered_far``
     - S + 4,096, S + 3,501, S + 3,001
     - 3 cycles, pair swapped
     - 3
     - 1,719
     - 1,743
   * - ``gap_skip_four_places``
     - S + 4,096, S + 3,001, S + 2,001, S + 1,001
     - 3 cycles, pair swapped
     - 4
     - 1,736
     - 1,752
   * - ``gap_skip_many_places``
     - S plus 3,167, 1,244, 2,871, 1,515, 3,994, 2,586, 1,988, 590, 308, 772, 3,479 and
       2,371
     - 4 cycles, pair swapped
     - 11
     - 1,814
     - 1,846
   * - ``gap_timer_oldest_untracked``
     - S + 20 (0), S + 1,001 (3), S + 2,001 (600), S + 3,001 (900), S + 4,096 (1,000)
     - 3 cycles
     - 4
     - 1,715
     - 1,762
   * - ``gap_timer_oldest_untracked_far``
     - S + 20 (0), S + 3,001 (3), S + 3,501 (600), S + 4,001 (900), S + 4,096 (1,000)
     - 3 cycles
     - 4
     - 1,715
     - 1,762
   * - ``gap_timer_oldest_in_middle``
     - S + 400 (0), S + 2,001 (3), S + 1,001 (600), S + 3,001 (900), S + 4,096 (1,000)
     - 3 cycles
     - 4
     - 1,728
     - 1,762
   * - ``gap_skip_far_after_drain``
     - S + 553, S + 2,001, S + 3,001, S + 4,096
     - 3 cycles
     - 3
     - 1,718
     - 1,734


On an open timeout the open packet is discarded and ``OPEN_TIMEOUTS`` counts one. The expected
sequence number is kept.

Resets and resynchronization
----------------------------

The engine compares the generation stored in each context with ``peer.generation`` of its source
whenever it touches the context. On a change the open packet is discarded, the context expects
sequence number 0 and moves to a new tag, and a purge walk drops the cells held under the old tag.
The new sequence space runs at once, because entries of the old tag never match a lookup.

``afa_reach`` changes the generation in the cycle after the cell is reported on ``peer.seen_*``,
and ``afa_reorder`` samples it in the cycle after a slice selects the descriptor, at least two
cycles after ``rdesc`` takes it. So the first cell of a new epoch must be reported no later than
its descriptor is offered on ``rdesc``, or that cell is judged against the old sequence space. In
the adapter the report comes one cycle ahead of the descriptor.

The purge walk looks up four sequence numbers a step over the window after the old expected cell,
so it takes at most 1,024 steps, and it ends as soon as it has found every cell that was held. A
step queues the next one three cycles after it is selected, so a walk alone in its slice takes at
most 3,072 cycles (7.2 us at 425 MHz) and one operation in three. Other operations in the follow-on
queue slow it to one step in up to eight cycles, and backpressure on ``rel`` stops it.

A peer reset never waits for a purge walk. ``afa_reach`` takes every cell with a changed epoch as a
peer reset, so two resets can be one cycle apart, and every operation that sees a new generation
moves its context to a new tag at once, also while walks of earlier tags of that context run. The
context records the tags whose walks run (``purging``, one bit per tag), and a new tag is the lowest
one that is neither current nor being purged. The follow-on queue holds at most eight operations,
counting those in the pipeline, so at most eight walks run in a slice and at most nine tags of a
context are in use. With 16 tags a free one always exists, whatever the reset rate and however
long a walk is held up. A tag with no held cells needs no walk. The fourth out-of-window cell in
a row moves its context to a new tag in the same way.

So the rule for a peer reset is the following:

* The operation of a context that first sees the new generation discards its open packet and held
  cells, and an arrival it carries is decided at once in the new sequence space.
* Every later cell of the new epoch is decided when it arrives, as in any other context, while the
  walk runs.
* No operation waits for a walk, so a reset takes no operation from other contexts beyond the
  steps of its walks. Each running walk takes at most one operation in three of its slice until it
  has found every cell of its tag, and arrivals of other contexts take the rest after the scans
  of the follow-on queue.

The ``peer_reset_burst`` unit test resets one peer eight times within a walk of 750 steps while
four other contexts of the slice are offered one cell every two cycles, which is the share of one
slice when both are loaded evenly at one descriptor a cycle. At both sizes the other contexts were
taken at 0.500 cells a cycle, each cell at most 16 cycles after its offer, and every counter
matched the model. The test fails when a cell of another context is taken more than 32 cycles late.
Run on a copy of the RTL of the previous revision, whose operations of the reset context went round
the follow-on queue until the walk ended, it failed with a cell taken 2,213 cycles late.

The start of a context is unknown after the adapter's own reset and after four out-of-window cells
in a row. The first three of those cells are dropped, the fourth is held as the first arrival, and
every arrival within half a window of it is held for ``SKEW_HOLD`` cycles. Arrivals further away
are dropped. The context then begins at the lowest held cell, drops held cells up to the lowest
held start of packet, skipping any gap before it at once, and counts one in ``RESYNCS``.

After a core reset the context RAMs, the stores and the timer lanes are cleared by a sweep of
``contexts`` / 2 cycles, during which ``rdesc.ready`` is low.

Multicast reassembly
--------------------

Multicast cells are not sequenced. They are reassembled in a 32-entry associative table keyed
by (source, class, packet tag), and ``context_id`` of their releases is the entry number. A start
of packet takes a free entry, and a start of packet that finds its own key discards the old packet
first. A cell with the next cell index is delivered, and the end of packet frees the entry. A cell
with another index discards the packet and is dropped. A cell with no entry is dropped. A start of
packet that finds no free entry is dropped and counted in ``MC_TABLE_DROPS``, one-cell packets
included, and the rest of its packet is then dropped for want of an entry. An entry that sees no
cell for ``GAP_TIMEOUT`` cycles discards its packet.

Reorder registers and events
----------------------------

Window ``WIN_REORDER`` (8). Writes are ignored.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Offset
     - Register
     - Content
   * - 0x000
     - ``RELEASED``
     - cells delivered with ``REL_DELIVER``, unicast and multicast
   * - 0x001
     - ``DUPLICATES``
     - cells behind the window, and cells whose sequence number was already held
   * - 0x002
     - ``GAP_TIMEOUTS``
     - gaps declared lost, one per skip
   * - 0x003
     - ``OPEN_TIMEOUTS``
     - open packets discarded with nothing held
   * - 0x004
     - ``STASH_USED``
     - stash entries in use, both slices
   * - 0x005
     - ``HOLD_CYCLES``
     - cycles with ``hold`` high
   * - 0x006
     - ``RESYNCS``
     - contexts that began after a skew hold
   * - 0x007
     - ``MC_TABLE_DROPS``
     - multicast packets discarded because their start found the table full
   * - 0x008
     - ``INTAKE_STALLS``
     - cycles a descriptor waited on ``rdesc`` for room in an intake queue, after the clearing
       sweep

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Event
     - Pulse
   * - 0
     - gap timeout
   * - 1
     - open timeout
   * - 2
     - resynchronized start
   * - 3
     - ``hold`` rising

Reachability table
------------------

``afa_reach`` keeps one 256-bit row register per present link. A reachability cell on ``reach_rx``
replaces the row of ``reach_rx.link`` whole in the cycle after it arrives. A cell with
``from_adapter`` set replaces the row with the single bit of ``sender``. A row that receives no cell
for ``REACH_TIMEOUT`` cycles is cleared. A cell and a timeout in the same cycle leave the new row.

The row of each present link *l* goes to ``afa_spray`` on lane ``route[l]``, one lane a link,
so a reduced build carries ``SZ.links`` rows. The link mask of destination *d* is the column of *d*
across the rows. ``reach.reachable[d]`` is registered and is set when a link in that mask is up and
set in ``ACTIVE_LINKS``.

Every good cell is reported on ``peer.seen_*``. The first cell from a peer after this adapter's
reset records its epoch. A later cell with a different epoch records the new epoch, increments the
peer's 3-bit ``generation`` and counts one in ``PEER_RESETS``, one cycle after it is reported.

In mesh mode, while ``running`` is set, a beacon naming this adapter is queued once per
``REFRESH_CYCLES`` cycles for every link that is present, up and active, and sent on
``reach_tx`` one link a cycle with ``reach_tx.link`` set. Its payload CRC-32 is computed here.

Window ``WIN_REACH`` (7):

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Offset
     - Register
     - Content
   * - 0x000
     - ``PEER_RESETS``
     - peer epoch changes seen
   * - 0x1000 + 8 *link* + *w*
     - ``REACH_ROW``
     - bits [32 *w* + 31 : 32 *w*] of the link's row

Events: bit 0 peer reset, bit 1 a row timed out, bit 2 a row changed.

Verification
------------

The testbench in ``dv/unit/reorder`` drives ``afa_reorder`` at ``SIZE_SMALL`` and checks every
release against a Python model written from the interface specification (``reorder_model.py``).
The model is timed by the cycle each descriptor was accepted. The testbench checks that every
buffer is released exactly once, that unicast cells are delivered in sequence order per context,
that the completed packets of every context equal the model's, and that the counters match. The
checker ``afa_reorder_check`` asserts the release handshake, the intake queue bounds, that every
buffer is taken in and released once, and the descriptor count over the intake queues and the
slices. The checker ``afa_reorder_slice_check`` asserts in each slice the queue and stash bounds,
an insert only with room, the descriptor count (taken in = released + held + in flight), that
every context is decided in its own slice, delivery in order per context, and, in simulation
only, that the mid and far runs of every context written lie at or past its expected cell, in that
order, and hold no more cells than the context. The checker
``afa_reorder_expiry_check`` asserts in each slice that an offered timer expiry is taken within
``TIMER_TURN`` counted cycles, and that the timer operation of an expired context is decided within
the bound of Timers. It follows four contexts at a time, each the next one of its share to start a
timer once the last was served. The checker ``afa_reorder_timer_check`` follows one context at a
time and asserts that, once its timer has expired, it is offered before the scanner has loaded
R + 2 rows. Rows are counted as they are loaded, not as they are read, because a read made while
expired lanes wait is dropped and the row is read again, so one round of the scanner can take up to
2R reads. The three cycles after the context is taken are not counted, because the scanner skips it
until the engine has written its copy.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Case
   * - ``random_skew``
     - eight contexts, packets of 1 to 6 cells, each cell up to 150 positions late, 80 percent
       release backpressure
   * - ``four_wide_drain``
     - 299 held cells drained when the gap fills, at most 1.1 cycles a cell
   * - ``stash_overflow_hold``
     - 559 cells held behind a lost cell overflow the sets into the stash, ``hold`` rises, arrivals
       wait, and everything is delivered after the gap timeout
   * - ``wrap_gap``
     - a gap across sequence wrap filled late, a lost gap, and a lost gap across wrap
   * - ``gap_skip_several``
     - five lost cells in four gaps wait for ``GAP_TIMEOUT`` once, and ``GAP_TIMEOUTS`` counts four
   * - ``gap_timer_during_fill``
     - a cell held at the window edge is decided within ``GAP_TIMEOUT`` plus the timer bound of a
       context that expires alone, with one gap timeout, while the gap fills one cell every 3
       cycles with one early pair swapped
   * - ``gap_timer_edge_pair``
     - the same with two consecutive cells held at the window edge
   * - ``gap_skip_below_edge``, ``gap_skip_below_edge_far``
     - a cell held at the window edge and one 1,001 or 3,001 cells ahead, while the gap fills in
       order, are decided within the same bound with two gap timeouts (see Timers)
   * - ``gap_skip_after_drain``, ``gap_skip_after_drain_late``
     - a cell held 3 or 41 cells ahead and one at the window edge, the fill releases the first and
       the edge cell is decided within the same bound with one gap timeout
   * - ``gap_skip_scattered``, ``gap_skip_scattered_far``
     - three cells held apart, the lowest outside the two tracked runs and found by a search while
       the gap fills in order, are decided within the same bound with three gap timeouts
   * - ``gap_skip_four_places``, ``gap_skip_many_places``
     - four cells, or twelve at random places over the window, held apart while the gap fills in
       order, are decided within the same bound, plus one walk for each further gap skipped, with
       the gap timeouts of the model
   * - ``gap_timer_oldest_untracked``, ``_far``, ``gap_timer_oldest_in_middle``
     - the fill releases the oldest held cell, and the oldest cell left was pushed out of the two
       tracked runs by later arrivals. It is decided within the same bound from its own arrival
   * - ``gap_skip_far_after_drain``
     - the fill releases the oldest held cell about 25 cycles before the next oldest, 1,448 cells
       further on and outside the runs, times out. That cell is decided within the same bound
   * - ``slow_open_packet``
     - a packet sent slower than the gap timeout is kept, a stalled packet times out and its late
       end is dropped
   * - ``peer_reset_overtake``
     - restart at 0 after a generation change with a later packet arriving first, and the same
       restart found by out-of-window cells
   * - ``duplicates_and_multicast``
     - duplicates behind the window, a whole, a broken and an unfinished multicast packet
   * - ``mc_table_full``
     - 32 open multicast packets fill the table, three later starts of one, three and five cells
       are dropped and counted in ``MC_TABLE_DROPS``, and a start after the table drains is taken
   * - ``random_loss``
     - six contexts with skew and 2 percent random loss
   * - ``hot_context``
     - one context taking a skewed cell every cycle, with 70 percent release backpressure
   * - ``reset_mid_traffic``
     - a core reset while descriptors are offered, a register read in the first cycle after it, and
       a fresh start of the context
   * - ``line_rate_skew``
     - sixteen contexts of 36-cell packets interleaved cell by cell, each cell overtaken by up to
       three later ones, offered one a cycle, must be taken at 0.99 arrivals a cycle or more
   * - ``sustained_rate_spread``
     - eight contexts of packets of 1 to 12 cells offered one cell a cycle, each cell moved up to 60
       cycles later, must be taken at 0.98 arrivals a cycle or more
   * - ``single_context_rate``
     - the same with one context, in ``reorder_rate_tests.py``, must be taken at 0.98 arrivals a
       cycle or more
   * - ``peer_reset_burst``
     - eight peer resets of one source, nine cycles apart, inside the purge walk of the first,
       while four other contexts of the slice are offered one cell every two cycles. No cell of the
       old epoch is delivered, the last epoch is delivered whole, every counter matches the model,
       and the other contexts are taken at 0.495 cells a cycle or more, each cell within 32 cycles
       of its offer
   * - ``timer_beside_drains``
     - a gap timer expires while three other contexts of its slice drain 99 held cells each, and
       the gap timeout and every packet match the model
   * - ``multicast_timer_beside_drains``
     - the same with an open multicast packet whose entry times out beside three drains in slice
       0, which takes the turn of the multicast timer
   * - ``timer_scan_full_rows``
     - all 64 contexts of slice 1 lose a cell in eight rounds at 10 percent release readiness, so
       expired contexts wait in every row while the followed gap timer expires, and the scanner
       reads most rows twice in one round

The ``afa_reach`` tests check row replacement, the row timeout, the reachable bits, the generation
bump and ``PEER_RESETS``, the beacon links, spacing, payload and CRC-32 against ``zlib.crc32``,
and what a core reset clears.
The checker ``afa_reach_check`` asserts whole-row replacement, the reachable bits, a generation
step only with a changed epoch, and a stable beacon while it waits.

``random_skew``, ``four_wide_drain``, the ``gap_timer`` and ``gap_skip`` tests,
``peer_reset_overtake``, ``peer_reset_burst``, ``hot_context``, ``line_rate_skew``,
``sustained_rate_spread`` and ``single_context_rate`` also run at ``SIZE_FULL``. Run everything with ``python -m pytest -q dv/unit/reorder``. All tests passed at the
time of writing.

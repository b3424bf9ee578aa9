Credit protocol
---------------

A unicast packet leaves its VOQ only against credit granted by the destination adapter. The
source keeps three cumulative counts per VOQ and the destination keeps two per flow. Status cells
carry the source's counts to the destination, and credit cells carry the destination's grant back.
Every message carries whole counts rather than increments, so a lost, repeated or reordered cell
costs only the wait for the next one.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Count
     - Held by
     - Meaning
   * - E
     - ``afa_req``, per VOQ
     - units enqueued, advanced by ``cell_units`` of each enqueued cell
   * - Q
     - ``afa_isched``, per VOQ
     - units dequeued, advanced by ``cell_units`` of each picked cell
   * - C
     - ``afa_isched`` and ``afa_req``, per VOQ
     - the newest G accepted from a credit cell
   * - R
     - ``afa_esched``, per flow
     - the newest E seen in a status cell, the flow's request
   * - G
     - ``afa_esched``, per flow
     - units granted to the flow

Counts are in units of 64 bytes and are ``COUNT_W`` (24) bits wide. They wrap, so they are only
ever compared by serial arithmetic: a is newer than b when (a − b) mod 2\ :sup:`24` is neither 0
nor 2\ :sup:`23` or more (``afa_pkg::count_newer``). Where this section writes a difference such as
C − Q, it is the signed serial difference. A count never moves backwards. A message whose count is
not newer than the one held is ignored.

Sessions
~~~~~~~~

``SESSION`` is an 8-bit number in the APB domain. It is incremented each time the core leaves
reset, and the core samples it (``cfg.session``) only at that moment. Bit 0 is the epoch bit of
every cell header, which ``afa_reach`` and ``afa_reorder`` use. The credit protocol uses the whole
number: a status cell carries the source's session, and a credit cell echoes it back.

An APB reset alone must not change ``SESSION``. When ``presetn`` rises, ``SESSION`` is loaded from
``cfg.session``, so it reads the session in use and the next core reset moves to a number that the
peers have not seen. If ``SESSION`` were cleared instead, a later core reset could reuse the session
in use, and a credit meant for the previous session would be accepted (case
``credit_apb_reset_session``).

Two core resets that a peer never sees are harmless, because the session still differs from the
one the peer stored. Only 256 unseen resets would wrap it. After a power-up the count restarts, so
if a peer may still hold state from before the power-up, write ``SESSION`` with a number not used
before it (for example one kept by software across power cycles) before you release ``rst_n``.

Status cells
~~~~~~~~~~~~

``afa_req`` sends a status cell for an aligned group of eight VOQs with (E, C) of each VOQ and the
source's session. A group is sent by the paced scanner once per refresh period while one of its
VOQs changed or has credit outstanding (E newer than C), at a visit where one of its VOQs is
dormant (see `Idle credit reclaim`_), at once through the priority queue when one of its VOQs
goes from idle to backlogged, and early when it has grown by ``STATUS_STEP`` units since its last
status (see `Status pacing`_).

At the destination each entry applies to flow ``first_flow`` + *i*. The flow adopts the status
(R := E, G := C, and the status session is stored) when one of these holds:

* the flow has not been synchronized since reset or since its ``FLOW`` entry was written;
* the status session differs from the stored session;
* C is newer than G.

Otherwise R := E when E is newer, and the resend rule below is checked. A C behind G is not a
reason to adopt. A status can trail the credits in flight by as many grants as the destination
makes in one round trip, which at 800 Gb/s and 1 us of fabric delay is about 100 credits, so
adopting on a lag of a few credits would roll G back in normal operation (case
``credit_behind_rollback``). A C behind G is what a lost credit looks like, and the resend rule
handles it. Every reset of the source changes the session, so no consistency test on C is needed to
detect one.

C can be ahead of G in the stored session only after the destination was reset and adopted a
status taken before the source received credits still in flight, or after an age-out flush at the
source raised C to E. The adoption corrects G in both cases.

Status pacing
~~~~~~~~~~~~~

The destination grants only what a status has requested. With one status per refresh period, the
request of a VOQ that fills steadily trails its arrivals by up to a period, and its port's shaper
runs out of requested backlog for part of each period while cells wait at the source. A group is
therefore also sent as soon as it has grown by ``STATUS_STEP`` units, so the request trails the
arrivals by one step instead of one period.

``afa_req`` counts, per group, the units of every enqueue (``cell_units``) since the group's
status was last built, saturating at 127. When the last cell of a packet takes the count to
``STATUS_STEP`` or more, the group is queued for an early status in the priority queue, unless an
entry is already queued for it. The count is checked only at the end of a packet, so a jumbo
packet is reported once and not once per step. Every status build of the group, by the scanner or
from the priority queue, clears the count, because the status includes an enqueue made in the
cycle the build reads its counts. An early entry whose group was built after it was queued is
dropped when it reaches the head, so every early status carries at least ``STATUS_STEP`` units of
growth.

A group is also sent early at most once per ``STATUS_GAP`` cycles. Every build marks its group, a
tick every ``STATUS_GAP`` cycles clears every mark, and a marked group is not queued early.
Without this, a VOQ that fills at line rate with small packets reaches the step every few cycles
and its statuses take link words from its own data.

Early statuses take at most three of the four places in the priority queue, so an idle start
finds a place unless other idle starts fill the queue. An early status that finds no place is
asked for again at the group's next packet end, because its count stays at or above the step. The
scanner still visits every group once per refresh period, and ``STATUS_STEP`` = 0 leaves the
scanner and idle starts alone.

The default step is 16 units (1 KiB, half a credit) and the default gap is 32 cycles. A status
cell takes 5 link words, and a group is sent early at most once per step of growth, once per
packet and once per gap, whichever is fewest. A group that the scanner sends before it grows by a
step is never sent early, so the extra load falls where a few groups carry a steady stream and
not where traffic is spread thinly over many groups. Under uniform traffic at 256 adapters a group
grows by about 6 units per refresh period, and only a packet of 1 KiB or more sends one early
status. A group that fills at line rate sends one status per gap, 0.16 link words a cycle. On the
reduced build's 8 links (top ``one_voq_line_rate``) 490 of 16,000 link words in the measured
window carry control cells, against 1,360 with no gap.

The two top-level tests below failed with one status per refresh period and pass with the
defaults (``make test``, top ``multicast_beside_unicast`` and ``egress_small_packet_rate``).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - ``STATUS_STEP`` 0
     - ``STATUS_STEP`` 16, ``STATUS_GAP`` 32
   * - unicast at 0.95 of the shaped rate of four ports, one VOQ each, cycles 1,000 to 6,000
     - 0.976 of the offered rate
     - 1.00 of the offered rate (74.8 against 74.5 bytes a cycle)
   * - one stream of 200-byte packets at 0.514 packets a cycle from a model peer, cycles 1,000 to
       3,000
     - 0.507 packets a cycle (0.509 required)
     - 0.513 packets a cycle

The control share of link words, measured by ``make perf`` over a window of about 20,270 cycles
(A's sent and received words, the model peers configured alike), is:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - ``STATUS_STEP`` 0
     - ``STATUS_STEP`` 16, ``STATUS_GAP`` 32
   * - ``uniform-mix-up``, 16 adapters, all links up
     - 0.092 and 0.080
     - 0.099 and 0.087
   * - ``control-64-spread``, 64 adapters, four links down
     - 0.218 and 0.176
     - 0.221 and 0.174

In ``control-256-spread``, run once each after the merge of ``main``, the share moves from 0.218
and 0.225 to 0.226 and 0.230, while A and B deliver 88 and 231 Gb/s without early statuses and 70
and 91 Gb/s with them, both far below the offered load. ``control-64-spread`` already counts
reorder gap timeouts. In one run each they were 19 at A and 83 at B without early statuses and 239 and 149
with them, so early statuses may add to them.

Early statuses can also slow a port down. In top ``skew_and_gap_hold`` three sources offer B
exactly its shaped rate over paths 2 us apart, and with early statuses from the two model peers B
carries 70.7 bytes a cycle over cycles 2,500 to 4,500 against 82.4 without them, just above the
70.6 that the test requires. Its output catches up after the offered load ends. The cause was not
isolated.

That window falls while the credit loop still fills under 2 us of skew, so its figure moves with
the phase of a few grants and not with the rate a rule allows. Before the link assembly read
ahead (Links, spray and receive arbiter, section Link receiver), the shaper charge carried 63.3
bytes a cycle there and the whole-credit rule 81.2. B's port shapers were traced over the window
with the charge before that change and with the whole-credit rule after it. They made 74 and 75
grants of 32 units, spread alike over the 12 flows, with no cut grant, both cut tokens held at
every pick, no port waiting and every port picking as soon as its balance reached one credit.
Without the change, B's output over cycles 1,000 to 14,000 differed by 0.5 percent between the
two rules, so the charge delays part of the output of the first 5,000 cycles and loses none of
it. With the link assembly that reads ahead, the shaper charge carries 78.6 bytes a cycle in the
window and the test passes.

A status carries whole counts, so an early one is an ordinary status to the destination and no
protocol rule changes. The message model already lets the source send a status at any time while
a VOQ changed or has credit outstanding, which includes every early status, so ``make model`` was
not run again for this rule. The ``req`` unit tests ``early_status_step``,
``early_status_random`` and ``early_status_leaves_room`` check the step, the packet-end rule, the
gap, the place kept for idle starts and that early statuses never outnumber the steps of growth.

Status intake
~~~~~~~~~~~~~

``afa_esched`` takes a status cell from ``status_rx`` in every cycle in which its intake queue
has room, and cells of any other type are taken and dropped. The queue holds
``STATUS_QUEUE_DEPTH`` (8) cells. The flow table applies the cell at the head of the queue, all
eight entries at once, in any cycle, beside a grant pick, decision or write. The head waits only
while one of these holds:

* a lane of the backlog lists has fewer than two free places. A status entry that makes a flow
  backlogged puts the flow into the lane of its bank (eight places each), and the lists take one
  flow a cycle from the lanes, after the flows that grants put back;
* the resend queue has fewer than three free places (see below), which needs the credit cell queue
  to stay full while resends wait.

``status_rx.ready`` is therefore low only while the intake queue is full, which needs more than
eight cells to arrive while the head waits. The lanes drain at one flow a cycle at most, so a
stream of statuses that each make all eight of their flows backlogged is taken at about one cell
every eight cycles once the lanes and the queue are full (``esched`` unit
``status_intake_backlog``: 30 such cells in 216 cycles). A flow stays listed until a grant leaves
it with R not newer than G, so only a status of a flow that had no backlog adds to the lanes.

The flow table is split into eight banks by the low three bits of the flow number, so the eight
entries of a status cell fall into eight banks. Every bank has a read port and a write port for
the status entries and a read port and a write port for the grant. Each bank is built from four
``afa_ram_1r1w`` copies, one for each writer and reader, and a flag per row names the writer that
holds the newest word. A word written in the cycle of a read of its row is forwarded to the
reader. The ``FLOW`` configuration has one copy for the status entries and one for the grant pick
and the register port, so a ``FLOW`` register access waits only for a cycle without a pick.

Order of a status and a grant
'''''''''''''''''''''''''''''

A status entry is applied to its flow in the cycle after it leaves the queue. A grant is picked
in one cycle (p), decided in the next (p + 1) and written to its flow in the cycle after that
(p + 2). The grant takes its place in the order of events at its write. It is decided on the
flow's state after every status applied up to and including cycle p + 1, and a status applied in
cycle p + 2 or later sees the granted state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Status applied to the flow in
     - Outcome
   * - cycle p or earlier
     - The status is applied first. The pick reads the state it wrote.
   * - cycle p + 1, the grant's decision
     - The status is applied first. The decision uses R and G as the status leaves them,
       including an adoption with its session, which the grant's credit entry then echoes. The
       grant writes its G, its grant time and, when no credit is awaited, its probe over the
       status's word, with every other field as the status left it.
   * - cycle p + 2, the grant's write
     - The grant comes first, as the interface specification gives for a status and a grant in one
       cycle. The status is applied to the granted word, so an adoption replaces the new G, a
       status that shows the grant's credit ends its probe, and the status charges against the new
       G.
   * - cycle p + 3 or later
     - The grant comes first. The status reads the granted word.

In every row the flow ends in the state that applying the two one after the other gives, and the
two charges add up to the advance of the charged point. A grant that takes a flow off its list in
the cycle in which a status raises its request is followed by that status, which lists the flow
again. The ``esched`` unit test ``status_and_grant_same_cycle`` moves an adoption and a raise of R
from six cycles before a decision to five after it and checks every credit entry, with its
session, against a reference that replays the decisions and the status in this order.

Resends and the round-trip estimate
'''''''''''''''''''''''''''''''''''

The resends decided by one status wait in a queue of ``RESEND_QUEUE_DEPTH`` (6) entries for a cycle
without a grant entry and with room in the credit cell queue, because a grant and a resend can use
the same position of a credit cell. A held pick or one that grants nothing leaves the cycle free.
While two or more entries wait, no grant is picked, so a cycle without a grant entry follows
within two cycles and a run of grants cannot hold resends back (``esched`` unit
``resends_beside_grant_run``: 16 resends, each sent within 40 cycles of its status, beside 590 grant
decisions in 600 cycles). The round-trip estimate of a source is written two cycles after
the status that gave a sample, so a status of the same source one or two cycles later reads an
estimate without that sample. Such a status also waits longer than each sample still being
written and than the estimate that a sample two cycles ahead replaces. An update raises the
estimate to its longest sample at most and lowers it below the old one, so the status never
resends earlier than it would with the finished estimate. It can wait one step longer, or for
``RESEND_WAIT`` when its source had no estimate yet, and a resend so held back comes with the
next status of the flow.

Load
''''

In ``make perf`` case ``control-256-spread`` (256 adapters, 240 of them with low-rate flows of
200-byte packets, four links of A failed), run once at 17f92ce with the receive arbiter that
passes one status cell a cycle, the checker counted 22,666 status cells at A and 22,195 at B over
93,416 cycles, and at most 64 in one aligned window of 64 cycles, so the intake took one cell a
cycle for whole windows. The intake queue never held more than the cell being taken
(high-water 1 of 8) and the status output of ``afa_rxarb`` never waited for ``afa_esched``. The
case delivered 0.904 (0.802 toward A and 0.815 toward B), against 0.652 before. The checker
``afa_esched_check`` prints these counts at the end of every simulation.

Grants and the idle budget
~~~~~~~~~~~~~~~~~~~~~~~~~~

A port may grant while its shaper holds at least one credit (32 units). A grant goes to a flow of
that port whose R is newer than its G, and raises G by 32, so G ends at most 31 units ahead of R.
Credit granted beyond R is idle credit, which the source may spend at any time, so the destination
limits it. Idle credit is the sum, over the flows whose G is newer than R, of (G − R + 144). The 144
covers the overdraft of an idle start. A grant that would make G newer than R and the sum larger
than ``IDLE_BUDGET`` is cut: it sets G to R instead. A grant never raises the sum above the budget,
including grants decided in consecutive cycles: the check counts every grant already decided, and
a status can only lower the sum. The one exception is adoption. After a destination reset, or
after a ``FLOW`` entry is written, adoption can restore idle credit that the destination had
forgotten, so the sum can exceed the budget until it drains, and no further idle credit is granted
meanwhile. Outside those cases the data that sources may send beyond their requests is bounded by
``IDLE_BUDGET`` itself, which the egress buffer must hold (3,072 units, 192 KiB, by default,
against 1.5 MiB).

A cut grant also needs a cut token of its port. Each port earns four cut tokens for every credit
its shaper earns (one for each 512 bytes) and holds at most eight. A pick whose grant would be cut
while its port holds no token grants nothing and returns its credit to the shaper. The flow goes
to the back of its list, and the port makes no further pick until it holds a token again, which
takes at most a quarter of a credit period. The held flows of a port take its tokens in list
order, and a flow that keeps asking for a few units cannot starve another one (``esched`` unit
``held_flow_takes_its_turn``). While a port waits it grants nothing to its other flows either, and
what it earns beyond two credits is lost. The port does not pick held flows again at a full
balance, because such picks bounce every few cycles and take the one pick a cycle that every port
shares. A first form that did so stopped the status intake in ``make perf``, which picks then
still held off. Cut grants are never more frequent than four a credit, however many flows ask for
a few units each. The tokens are kept while ``STATUS.running`` is 0, so a cut grant decided as the
port stops still finds its token.

Four tokens a credit let a port's grants follow requests of 8 units (512 bytes) or more each, as
cut grants, at its full rate. With one token a credit, cut grants of a few units were limited to
one a credit, and the hot spot of ``hotspot-200-up``, whose grants were 71 percent cut, was
granted 862 bytes a credit and received 0.755 of its offered load.

``IDLE_TOTAL`` reads the sum and ``IDLE_PEAK`` the highest sum since reset.

Shaper charge
~~~~~~~~~~~~~

A port's shaper pays for the units that are both requested and granted, and not for idle credit
until it is spent. The charged point of a flow is the older of R and G, and the shaper is charged
whenever that point moves forward, by the distance it moves:

* A grant to a flow with R newer than G charges R − G, at most 32. A grant to a flow that asked
  for 4 units charges 4, and its other 28 units are idle credit.
* A cut grant charges R − G.
* A status that moves R forward while G is ahead of R charges the part of the move that lies at or
  below G, which is the idle credit the source has spent since the last status. The rest of the
  move is an ordinary request.
* An adoption charges nothing. It sets R and G from the source and moves the charged point with
  them. This holds for every adoption, whether it is the first status of a flow, a status of a new
  session or a status whose C is newer than G.

The shaper is a balance in steps of 1/65,536 of a credit (2,048 steps a unit, 32 a byte). It earns
``SHAPER_RATE`` steps a cycle, up to two credits, and earns nothing while ``port_full`` is set.
While ``STATUS.running`` is 0 the balance is held at 0, so a port that was in debt starts again
from 0. A pick takes one credit. The part that its grant does not charge is returned with the
grant, three cycles after the pick, and a later pick of the port can use it five cycles after the
pick. A pick that
grants nothing returns the whole credit, as does a pick of a flow whose R is not newer than its G.
Status charges can take the balance below zero, and the port then grants nothing until it has
earned one credit again. The balance stops at −1,024 credits, which only an adoption that restored
far more idle credit than any budget allows can reach, and charges below that are dropped.

A grant charges R − G as it was decided, and a status charges against the G it is applied to,
in the order given in `Status intake`_. The two charges then add up to the advance of the charged
point in either order (``esched`` unit ``charge_status_beside_grant``).

A flow with many small requests therefore costs its port the units it sends. An empty VOQ still
holds up to 31 units of idle credit and still starts at once. Idle credit that a VOQ forfeits (see
`Idle credit reclaim`_) is charged as if it had been sent, because the status that shows the
forfeit moves R up to G. This costs a port at most 31 units each time one of its VOQs goes dormant.

Counts are in units of 64 bytes, so a packet of *n* bytes is requested and charged as
64 ⌈\ *n*/64⌉ bytes. The difference is returned when the packet leaves. For every unicast packet
that leaves on ``m_axis`` and is longer than 192 bytes or takes more than one beat, the port's
shaper gets back (−\ *n*) mod 64 bytes. A packet of 192 bytes or fewer may have shared its cell
with other packets, so it returns nothing and stays charged by its cell's units. A port that is
full takes no returns, so the balance of a full port never grows. The returns never lift the
balance above two credits. A return goes to the port that ``m_axis_tuser`` names, while grants
and status charges go to the port of the ``FLOW`` entry, so the ``FLOW`` entry of a flow must name
the port that the source's ``SYSPORT`` entry gives its packets.

Credit entries
~~~~~~~~~~~~~~

Every grant is one entry in a credit cell, so the number of grants is the control load that the
shaper puts on the links. It is bounded by the port's credits:

* A grant that raises G by 32 is charged 32 units in all, its requested part at once and its idle
  part when a status shows it spent or forfeited. Over an interval these grants number at most the
  credits the port earned and got back from returns, plus two for the balance at the start, plus
  twice ``IDLE_BUDGET`` / 32 for idle credit granted before the interval and spent in it or
  granted in it and not yet spent.
* Cut grants number at most the cut tokens earned, four a credit, plus the eight held at the
  start. A cut is never decided against a token that a cut grant one stage ahead is taking.

Over a long interval a port therefore issues at most five entries for each credit it earns, plus
one for each 2,048 bytes of rounding returned (0.28 of a credit per credit with 200-byte packets,
and at most 0.33 with 193-byte packets). Resends come on top and are rare. A credit cell carries
the entries of one source, so in the worst case every entry takes a cell of its own. With 200-byte
packets a credit carries 10.24 data cells and a port issues at most 5.28 entries for it (four cut
grants, one whole grant and 0.28 from returns), so it puts at most 5.2 credit cells beside each ten
data cells on the links, against 2.2 with one cut token a credit. The ``esched`` unit test
``credit_entries_follow_credits`` checks the bound on entries.

The cut token is what keeps this bound. Without it a cut grant costs only its R − G, and a port
whose flows ask for a few units at a time makes many cut grants for each credit. In ``make perf``
that rule made 95 percent of the grants cut grants, raised control cells to 0.144 of the link words
with links in XOFF for 43 percent of the cycles, and lost packets to reorder gap timeouts
(``uniform-200-up`` 0.931 with 8 timeouts, 15 packets lost in ``hotspot-200-up``).

With four cut tokens a credit and a status cell taken in every cycle, the cases below were run once
each with ``make perf PERF_CASES=...`` at 17f92ce, still with the receive arbiter that stops a link
behind a control cell it cannot take. The one-token figures in brackets are from the same cases
run one at a time before the status intake changed.

.. list-table::
   :header-rows: 1
   :widths: 20 18 18 14 14 16

   * - Case
     - Delivered over offered (A, B)
     - Control share of A's link words (sent, received)
     - Cut grants of A in the window
     - A's and B's links in XOFF
     - Loss
   * - ``uniform-200-up``
     - 0.994 (0.989, 0.988) [0.989 (0.985, 0.984)]
     - 0.161, 0.115 [0.114, 0.110]
     - 9,051 of 9,495 [2,526 of 3,888]
     - 36 and 38 percent [23 percent at A]
     - none
   * - ``hotspot-200-up``
     - 0.992 (0.980, 0.999) [0.902 (0.755, 1.005)]
     - 0.148, 0.114 [0.110, 0.115]
     - 7,278 of 8,223 [2,561 of 3,604]
     - 36 and 0 percent [0 percent at A]
     - none
   * - ``hotspot-200-plane``
     - 0.997 (0.992, 1.006)
     - 0.185, 0.134
     - 7,839 of 8,776
     - 22 and 0 percent
     - none
   * - ``hotspot-200-spread``
     - 0.995 (0.988, 1.000)
     - 0.179, 0.135
     - 7,539 of 8,404
     - 22 and 0 percent
     - none
   * - ``credit-16-lowflows``
     - 0.982 (0.949, 0.946) [0.974 (0.935, 0.948)]
     - 0.124, 0.118 [0.115, 0.115]
     - 2,983 of 4,790 [2,312 of 4,142]
     - 11 and 30 percent [14 percent at A]
     - none
   * - ``permutation-200-up``
     - 0.990 (0.982, 0.989) [0.868 (0.976, 0.814)]
     - 0.051, 0.063 [0.051, 0.062]
     - 0 of 2,563 [0 of 2,569]
     - 43 and 14 percent [47 percent at A]
     - none
   * - ``uniform-mix-up``
     - 1.030 (1.035, 1.027) [1.025 (1.032, 1.028)]
     - 0.069, 0.077 [0.069, 0.077]
     - 699 of 2,851 [716 of 2,840]
     - 8 and 17 percent [12 percent at A]
     - none

In every case no packet was lost, and no fault, loss or drop counter of the RTL adapters or the
peers (gap timeouts included) moved.
The hot spot A now receives 0.980 to 0.992 of what is offered toward it, against 0.755 with one
token, because 89 percent of its grants are cut grants that now follow the requests, 465 to 491
bytes each. The sent control share of A rises from 0.110 to 0.148 in ``hotspot-200-up`` and from
0.114 to 0.161 in ``uniform-200-up``, where the links spend more of the window in XOFF (36 and 38
percent against 23) and the case still delivers more. What the hot spot still misses is held at
its receive side: A holds its links in XOFF for 22 to 36 percent of the window, while the status
output of ``afa_rxarb`` never waited for ``afa_esched``. ``uniform-200-up`` and
``credit-16-lowflows`` miss 0.99 toward each adapter, and ``permutation-200-up`` toward A.

With one token a credit, ``uniform-mix-up`` passed where the whole-credit rule gave 0.957 and 0.972
toward A and B, because a 2,048-byte credit carried about 1,830 bytes of mixed packets. The
whole-credit rule gave 0.841 overall in ``hotspot-200-up`` and 0.56 toward each adapter in
``credit-16-lowflows``. In ``permutation-200-up`` no grant is cut, and with one token A's VOQs
toward B held 212 to 2,508 units of unused credit at the end of the window, so that shortfall lay
at the source. A first form of the waiting port, which let a port pick held flows again whenever
its balance was full, bounced those picks every few cycles on every port. The picks held off the
status intake, the adapters held their links in XOFF for 94 percent of the window, and the case
delivered 0.169 with 260 gap timeouts at A.

Setting the shaper
~~~~~~~~~~~~~~~~~~

Set each port's ``SHAPER_RATE`` to 32 times the rate at which the port drains, in bytes per core
clock cycle, rounded up. This is the number of 2,048-byte credits the port earns in 65,536 cycles.
A port of 800 Gb/s at 425 MHz (235.29 bytes a cycle) takes 7,530, the reset value. Ports that share
``m_axis`` in equal parts take 8,192 divided by the number of ports, rounded up, which is the
interface's 256 bytes a cycle shared out. ``sw/afa_regs.h`` gives both rules as
``AFA_SHAPER_RATE_FOR(gbps, mhz)`` and ``AFA_SHAPER_RATE_SHARED(ports)``. A port set so is charged for the bytes its unicast packets carry, so it
carries its rate with packets of any size from 193 bytes, less the idle credit forfeited by its
dormant VOQs.

Whether ``m_axis`` drains that rate depends on the packet sizes, as the interface specification
gives under Port shaping. Where it does not, ``port_full`` holds the port back.

Credit cells and the session echo
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A credit cell carries up to eight (VOQ, G) entries for one source and one session. Each entry
echoes the session stored in its own flow, and entries of flows whose stored sessions differ are
never packed into one cell. After a source reset some flows of that source have adopted the new
session while others still hold the old one and keep granting against the old R. Their credits must
echo the old session so the source ignores them. An echo taken from the last status adopted for the
source would give those credits the new session (case ``credit_echo_per_flow``).

``afa_isched`` accepts an entry when the cell's session equals ``cfg.session`` and G is newer than
C. It then sets C := G, counts ``CREDITS_ACCEPTED`` and passes the new C to ``afa_req`` on
``cevt``. Any other entry is counted in ``CREDITS_IGNORED``. The session check is what stops a
credit of the previous session from giving a VOQ emptied by a reset a credit far beyond its
backlog (case ``credit_stale_after_source_reset``).

``afa_isched`` checks one entry a cycle, accepted or ignored, and takes the next credit cell in the
cycle the last entry of the previous one is checked. A credit cell of n entries therefore occupies
the intake for n cycles (unit test ``credit_intake_rate``). Credit cells that wait for the intake
wait in the credit queue of ``afa_rxarb``, not on their links, so data cells behind them keep
moving. A credit cell that finds that queue full is dropped and counted in ``CREDIT_QUEUE_DROPS``,
and its flows see the credit missing from a later status and resend it as a lost credit (see
Resend). A status cell dropped at a full status queue is counted in ``STATUS_QUEUE_DROPS`` and
costs the destination only the wait for the next status of its group. One entry a cycle is enough for the
credit load of ``make perf``. In ``control-64-200-spread`` A accepted 0.16 credit entries a cycle
over the window, and the credit queue held at most 12 cells with the status intake that takes a
status every cycle merged in. Without it, one run of the same case filled the credit queue to its
16 cells and dropped 5 and 13 credit cells over the run (``doc/performance.rst``, 200-byte packets
at 64 adapters).

Start rule
~~~~~~~~~~

The head packet of a unicast VOQ may start when one of these holds:

a. it is complete (announced on ``afa_head_if``) and C − Q is at least its ``pkt_units``;
b. it is still arriving and C − Q is at least a maximum packet (144 units);
c. its first cell arrived while the VOQ held nothing queued or in flight (E equal to Q) and
   C − Q is above 0 when the rule is checked, not only when that cell arrived. This is the idle
   start.

A started packet runs to its end as its cells arrive and never waits for credit in mid-flight. The
next packet of the VOQ again needs (a), (b) or (c). After an idle start Q can pass C, by less than
one maximum packet.

Stream turns
~~~~~~~~~~~~

The cells of one (destination, class) stream reach the destination one packet after another, so
only one VOQ of a stream sends at a time. That VOQ owns the stream. When another VOQ of the stream
meets the start rule while the owner sends, it is started into a standby slot, which holds its
counts and packet lengths but sends nothing. The owner keeps the stream until it has sent
``TURN_CELLS`` cells (16, in ``afa_isched_pkg``) and hands it to the standby slot at the end of its
next packet, or earlier at the end of a packet after which it cannot start its next packet at
once. The first cell of the standby VOQ leaves in the cycle after the owner's last cell. The owner
then goes back to the start rule and can take the next standby slot.

You can therefore expect a source to send one cell a cycle toward one destination while several of
its VOQs toward it are backlogged. The unit tests ``one_destination_200_bytes``,
``one_destination_257_bytes`` and ``one_destination_mixed_sizes`` keep four VOQs of one stream, and
then 16 VOQs in four streams, backlogged with ample credit. Each must send at least 0.99 cells a
cycle over 2,000 cycles, and each VOQ must send within two turns (2 x (``TURN_CELLS`` + cells of
the longest packet)) of an even share of the window.

The start pipeline takes the VOQs of a class round robin by group. Starts of a stream that follow
its standby start through the pipeline are refused, and the class's pointer is set back to the
first of them, so the VOQs of a stream get their standby slots in group order. A stream holds at
most one standby slot.

A standby start needs two free slots of the 16, so that one is left for a new stream. While fewer
are free, no standby slot is started, and an owner gives way at its next packet boundary to a VOQ
that waits for its stream. The stream is then idle for the few cycles of that VOQ's start.

When a destination becomes unreachable, a packet that holds a slot but has sent no cell has not
started. Its slot is withdrawn without freeing a cell, and the packet stays queued. This covers a
standby packet and a packet that the owner has chained but not begun. A started packet is
abandoned (Unreachable destinations in ``doc/interface.rst``), and at age-out every slot of the
destination is killed before its VOQs are flushed (unit tests ``standby_voq_runs_empty``, ``standby_destination_unreachable`` and
``standby_destination_aged``).

Reachable sources
~~~~~~~~~~~~~~~~~

The destination grants credit only to a source that ``afa_reach`` reports as reachable (in mesh
mode the adapter itself is always reachable), so every credit it counts can leave. A flow whose
source is unreachable is not put on its port's list, and a pick that finds its source gone grants
nothing. Credit cells wait in a short queue before the control lane. A cell whose source has become
unreachable by the time it reaches the head of that queue is dropped there and counted in
``CREDIT_DROPS``, and is never handed to the control lane. Its flows still await the credit, so it
is resent as a lost credit once the source is reachable again and a status shows it missing.

Resend
~~~~~~

The destination cannot tell when a status it receives was built. It therefore learns, per source,
how long a credit takes to show in a status, and counts a credit as lost only when it is missing
from a status that arrives later than that.

Each flow keeps a probe: the oldest credit that no status has shown yet, as the G it carried and
the time its grant was decided. Time is counted in steps of one eighth of ``REFRESH_CYCLES``,
rounded up.

* A grant to a flow with no probe becomes the probe.
* A status whose C is not older than the probe's G ends the probe. The time from the probe's grant
  to this status is a round-trip sample of the source. If the status is still older than the
  current G, the newest grant becomes the probe, with its own grant time.
* A status whose C is older than the probe's G, and which arrives more than the source's resend
  wait after the probe's grant, makes the flow send its current G again. ``RESENDS`` counts it, and
  the resend becomes the probe.
* An adoption ends the probe.

The resend wait of a source is the longest round-trip sample it has given, but at least one refresh
period. The estimate follows a longer sample at once and drops by one step for each sample that is
more than one refresh period shorter than it. Until a source has given a sample, its wait is
``RESEND_WAIT`` (72 steps, nine refresh periods, by default).

A sample covers the flight of the credit, the wait for the next scanner visit of its group at the
source (up to one refresh period) and the flight of the status. A status that arrives later than
the longest sample after a grant was built after that credit had reached the source, unless the
credit's round trip is longer than any measured, so a C older than the credit means that it was
lost. This holds for any fabric delay. Because the samples also include the wait for the scanner,
the estimate normally lies above the round trip itself by up to a refresh period, which absorbs
small differences between paths, and a slower path is learned as soon as a credit over it is shown.
In loss-free operation a resend can only follow a credit whose round trip is longer than every
sample so far from its source. Before the first sample the wait of ``RESEND_WAIT`` covers a round
trip of twice the default quiet time (4 us, longer than any fabric path) plus one refresh period.

A lost credit is resent by the first status that arrives after the wait, so it costs its VOQ at
most the wait plus one status interval, which is about two refresh periods plus the round trip
from the grant. In the top test ``credit_resent_after_loss`` (20 to 68 cycles each way) the burst
behind a lost credit was delivered 887 cycles after the loss, and in the ``control_loss`` tests a
lost credit cost no bytes and a lost status 2,048 bytes, against 8,269 for one refresh period of
the VOQ's rate. Only the
probe's age matters, so a lost credit is resent on its own age however many credits follow it, and
a loss of any later credit is covered by the next grant or, at the end of a burst, by the probe
handed over to the newest grant.

The probe stores the time in 16 bits, so an age wraps after 65,536 steps (about 8 ms at a refresh
period of 1 us). A flow that sees no status for that long while a credit is missing waits up to
one more resend wait.

Idle credit reclaim
~~~~~~~~~~~~~~~~~~~

A VOQ that stops sending keeps the idle credit it was last granted, and the destination keeps
charging it against ``IDLE_BUDGET``. Without a way back, enough short-lived flows would use up the
budget, after which no empty VOQ holds credit and the idle start never applies. The source
therefore gives idle credit back once a VOQ has stayed quiet for ``IDLE_FORFEIT`` refresh periods
(N below). N = 0 disables the rule.

``afa_req`` keeps a dormancy count per VOQ. Every enqueue of the VOQ clears it, and every visit of
its group by the paced scanner advances it. The VOQ is dormant at the visit where the count reaches
N, and the count then starts again, so a VOQ that stays quiet is dormant again every N visits. At
a dormant visit the source forfeits the surplus C − E when C is newer than E and no packet of the
VOQ is open (its last enqueued cell ended a packet). Forfeiting advances E and Q together by C − E.
Afterwards E equals C, and C − Q equals the backlog E − Q, which is 0 for an empty VOQ. Counts
still only move forwards, and a forfeit never moves E past the C the source holds.

A group with a dormant VOQ is sent at that visit, and a group whose VOQ forfeited is sent at the
next visit, so the destination sees E equal to C within one refresh period of the forfeit. It then
applies the status as any other: R := E, so G − R falls to the credit still in flight (normally 0)
and the flow's idle credit leaves the sum. Only one VOQ of a group forfeits at one visit. Another
dormant VOQ of the same group stays dormant and forfeits at the next visit.

The destination needs no new rule. It grants only to a flow whose R is newer than its G, and after
a forfeit R equals G, so the flow gets nothing until its VOQ is enqueued again, which ends the
dormancy. The grant that answers that request leaves at most 31 units of idle credit, which is
forfeited again N periods after the VOQ goes quiet. Idle credit is therefore only ever held by flows
that were enqueued or credited within the reclaim time below, and flows that stay dormant cannot use
up the budget again. The price is that the first packet after a forfeit waits for a status round
trip instead of starting idle, so the ingress latency target applies to a VOQ that was last enqueued
less than N refresh periods earlier.

These cases meet on the forfeit:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - enqueue up to the point where ``afa_isched`` applies the forfeit
     - The forfeit of that VOQ is cancelled and the VOQ keeps its credit. Its count was cleared by
       the enqueue.
   * - enqueue after the forfeit is applied
     - The packet finds C − Q at 0 (or at its backlog) and waits for a grant. The status it
       triggers shows E newer than C, which is an ordinary request.
   * - credit in flight when the forfeit happens
     - It is accepted as usual (G newer than C) and raises C above E again. That surplus is
       forfeited at the next dormant visit, N periods later.
   * - status after the forfeit lost
     - The next dormant visit, N periods later, sends the group again with E equal to C.
   * - a packet open for N periods (a stalled packet)
     - No forfeit. The started packet may still need its credit, and the overdraft bound must hold.
   * - source core reset
     - E, Q, C, the forfeited amount and the counts restart at 0. A VOQ that stays empty sends its
       group at its first dormant visit, and the flow adopts (E, C) = (0, 0) of the new session, which
       frees idle credit of the previous session as well.
   * - destination core reset
     - Each flow adopts the next status, as before. A dormant VOQ sends one every N periods, so even a
       quiet flow is synchronized again.

The session rule is untouched, because a forfeit changes no session and never moves E past the G of
the same session. The overdraft bound is untouched, because no packet is open and C − Q stays at the
backlog.

The idle credit of a VOQ that stays empty returns to the budget within (N + 9) refresh periods after
the later of its last enqueue and its last accepted credit, plus the one-way fabric delay of the
status. Each lost status adds N periods. The 9 periods are: one until the first visit after the
enqueue, up to seven for the other VOQs of its group, and one to send the group after the forfeit.
With the default N of 8 and a refresh period of 1 us that is 17 us.

In the RTL the forfeited total F of each VOQ is held by ``afa_isched`` beside C. The start rule uses
C − F wherever it uses C, and ``afa_req`` reports E + F in status cells, which is the same as
advancing E and Q by F. C stays the cumulative grant, so credit cells are compared with it as
before. ``afa_req`` asks for a forfeit with the E it read for the dormant visit, and ``afa_isched``
writes it in its credit lane two cycles after the decision, ahead of flushes and credit entries.
Any enqueue of the VOQ from the cycle after the one whose E was read up to that write cancels it,
so every start decided before the write only used cells already counted in that E, and those are
covered by C − F afterwards as well. A start of a later cell is decided at least six cycles after
its enqueue and reads C − F after the write. ``afa_isched`` returns the new F to ``afa_req`` with
the C of the VOQ on ``cevt``.

Resets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Effect on the protocol
   * - source core reset
     - E, Q and C of every VOQ restart at 0 and the session moves on. The source sends nothing
       until the quiet timer expires, so its cells of the previous session arrive before any of the
       new one. Each flow adopts the next status of the new session.
   * - destination core reset
     - Every flow becomes unsynchronized and grants nothing until it adopts a status. Credits
       already in flight are still accepted, and the next status that shows C ahead of G corrects
       G. The egress admission leaves each flow unchecked until that adoption (Egress buffer and
       credit scheduler, Admission by flow credit).
   * - APB reset alone
     - No effect. ``SESSION`` keeps the session in use.
   * - APB reset while the core is in reset
     - As after a power-up. ``SESSION`` restarts at 0 and the core leaves reset with session 1, so
       write ``SESSION`` before you release ``rst_n`` if a peer may hold an earlier session.

Bounds
~~~~~~

The bounds below assume that every source keeps to the start rule. A source that sends beyond its
credit is charged for the data only when a status shows it, after the data has arrived. The egress
buffer admits a flow's packets only up to its grants and ``POLICE_START`` and refuses the rest, as
the interface specification (Data beyond credit) gives.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Bound
     - Reason
   * - C − Q is at most (E − Q) + 32
     - G stays within 31 units of R, R never passes E, and the session check keeps credits of a
       previous session out
   * - Q − C is below 144
     - only an idle start can overdraw, by less than one maximum packet
   * - idle credit at or below ``IDLE_BUDGET``
     - grants are cut at the budget against a sum that counts every grant already decided, except
       after adoption as described above
   * - idle credit of a VOQ that stays empty returned within (N + 9) refresh periods
     - see `Idle credit reclaim`_
   * - cut grants of a port at most its cut tokens plus eight
     - a cut grant takes a token, and a port earns four tokens for each credit
   * - cells at the egress at most the buffers above ``RESERVE``
     - every port stops earning at ``FULL_LEVEL``, which must cover the credit granted and not yet
       arrived, as ``doc/egress.rst`` (Sizing the buffer level) gives

Both bounds on C − Q are assertions of ``afa_isched_bound_check``, which runs in the ``afa_isched``
unit tests and the top-level tests, and both are proven with SymbiYosys on the credit intake to
depth 9, the lower bound with the start rule assumed and packets scaled down to 4 units
(Verification environment, Formal proofs).

``afa_isched`` state pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The per-VOQ tables of ``afa_isched`` are RAMs behind ``afa_ram_1r1w``. An operation issues the
read of its VOQ's entry in one cycle (read), uses the data in the next (compute) and writes the
result in the cycle after that (write). A read in the cycle of a write to the same address returns
the old word. Each table has a single writer.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Table
     - Written by
     - Read by
   * - C
     - credit path
     - credit path, pick path
   * - Q, started, cells sent, packets done
     - pick path
     - pick path, enqueue path (idle flag)
   * - arrival: E, packet lengths, complete and idle flags
     - enqueue and head events
     - pick path
   * - stream lock
     - pick path, in its compute stage
     - pick path

A path that reads a table and writes it back must see its own two newest writes to the same VOQ.
The read of a value written one cycle earlier is not yet in the RAM, and the read of a value
written in the same cycle returns the old word. These bypasses are required:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Bypass
     - Without it
   * - pick path, write stage to compute stage (same VOQ one cycle apart)
     - a pick one cycle after a pick of the same VOQ reads the old Q and takes the same cell again
   * - pick path, last cycle's write to compute stage (same VOQ two cycles apart)
     - the same, for picks two cycles apart
   * - credit path, write stage to compute stage
     - an older G arriving in the next cycle is compared with the old C, accepted, and lowers C
   * - credit path, last cycle's write to compute stage
     - the same, for credits two cycles apart

The stream lock is a flop set and cleared in the compute stage of the pick that starts or ends a
packet, so the next cycle's pick sees it. Updated in the write stage, it lets the other VOQ of the
stream start a packet in between (case ``credit_pipe_stream_lock``).

The other cross reads need no bypass, because every value they read only grows and an older value
only makes the decision more cautious. The pick path may read C from the RAM without the credit
path's writes, which delays a start by at most two cycles after a credit. It may read the arrival
table one cycle old, which hides a cell for one cycle. The enqueue path may compute the idle flag
from a Q that lags picks in flight, which can only miss an idle start, never grant a false one.

Model checking
~~~~~~~~~~~~~~

Two rumur models in ``model/`` check these rules. ``make model`` generates, compiles and runs each
configuration through ``model/check.sh`` and fails on a violation, a deadlock or a run that does not
finish within 600 seconds (``MODEL_LIMIT``).

``credit_msg.m`` is the message model. One source with one or two VOQs sends status cells to one
destination with one flow per VOQ, and the destination sends credit cells back. It models the
enqueue of packets cell by cell, the start rule with the idle start, dequeue, the status triggers,
adoption, grants with the idle budget, packing with the session echo, the resend rule with its
probe and hand-over, the shaper charge of each grant and status, the forfeit of idle credit with
its repeated status, core resets of either adapter with the quiet period, and an APB reset. The
fabric holds a bounded number of cells, and can lose, delay and reorder them until losses and
resets stop.

``isched_pipe.m`` is the pipeline model. It clocks the read, compute and write stages of the pick
path and the credit path cycle by cycle, with the tables above and exactly the bypasses listed.
Any VOQ may be proposed for a pick in any cycle, and a credit from a pool of grants, resends and
reordered credits may arrive in the same cycle. Enqueue events arrive between cycles.

The models check:

* C − Q never above the backlog plus one credit, and Q − C below one maximum packet;
* idle credit within the budget while the destination has not been reset, and no grant that
  passes it;
* the destination's G never below the C that the source holds or will receive in the same session,
  so no credit is ever used that the destination does not count;
* the shaper charge of each flow, added up grant by grant and status by status from an adoption
  on, always at the older of R and G, and never ahead of the E of the source in the same session,
  so no unit is charged twice and none that was not enqueued;
* no message that its receiver does not expect: a credit that would carry C past the backlog plus
  one credit, and a status of the stored session with C ahead of G before any destination reset;
* no deadlock (rumur's stuck-state check, with an explicit rest state once everything drained);
* no starvation: in the message model, from every reachable state, once losses and resets stop,
  a state with every VOQ drained is reachable (rumur ``liveness``); in the pipeline model every VOQ
  drains within 24 cycles under a fair schedule once losses and new packets stop;
* idle credit returns: in the message model, from every reachable state, once losses and resets
  stop, a state is reachable with every VOQ drained and no idle credit charged against the budget;
* in the pipeline, no second pick of a cell already taken, no pick of a cell not yet enqueued, no
  start without credit outside the idle start, no interleaving of two packets in a stream, and no
  C that moves backwards.

Each configuration and its run time as measured by ``make model`` (rumur 2025.02.02, 2 threads,
``cc -O2 -mcx16``, on a shared 8-core machine with a load average between 30 and 45). The run
times include the liveness proofs. At that load ``msg_one`` is the run closest to the 600-second
limit.

.. list-table::
   :header-rows: 1
   :widths: 14 56 15 15

   * - Run
     - Configuration
     - States
     - Time
   * - ``msg_one``
     - 1 VOQ, 4-bit counts, credit 2 units, maximum packet 2, backlog 2, 1 status and 2 credit
       cells in the fabric, 2 source resets, 1 destination reset, 1 APB reset, budget 4
     - 2,493,348
     - 328 s
   * - ``msg_pair``
     - 2 VOQs in separate groups of one port, 3-bit counts, backlog 1, 1 status and 1 credit cell
       in the fabric, 1 source reset, 1 destination reset, budget 4 (less than two idle flows)
     - 1,029,962
     - 308 s
   * - ``pipe_one``
     - 1 VOQ, 4-bit counts, backlog 3, 3 credits in flight
     - 238,540
     - 36 s
   * - ``pipe_pair``
     - 2 VOQs in one stream, backlog 2 each, 1 credit in flight
     - 1,690,993
     - 309 s

``make model`` was run again after the status intake took a cell in every cycle and a port earned
four cut tokens a credit, neither of which the models describe (see `What the models leave out`_).
The four configurations passed with the same state counts (``msg_one`` 134 s, ``msg_pair`` 58 s,
``pipe_one`` 5 s, ``pipe_pair`` 43 s), and the thirteen variants below failed as listed, about six
minutes in all at a load average of 8 to 11.

``make model`` then runs thirteen variants that must fail, each with one rule or one bypass taken
back to its earlier form. Each fails with the counterexample listed below, ``cx_behind_adoption``
after 48 seconds and the others within 8 seconds. The two forfeit variants, the probe variant and
the whole-credit charge variant run with one VOQ and no resets. All 17 runs took about 24 minutes
including compilation, at the load given above.

With the forfeit the message model passes every property above, so forfeiting C − E by advancing E
and Q breaks none of the bounds, the budget, the session rule or the overdraft rule, under loss,
reordering and resets. It found two things. Without the forfeit, idle credit that a drained VOQ
holds is never returned (``cx_no_forfeit``), which is the defect the rule removes. With the forfeit
but no repeated status, a single lost status after the forfeit leaves the flow charged for good
(``cx_forfeit_no_repeat``), which is why a dormant VOQ sends its group every ``IDLE_FORFEIT``
periods.

With the probe the model passes every property as well, with resends allowed at any status that
lacks the awaited credit. If a status that shows the awaited credit simply ended the wait, a newer
credit lost behind it would never be resent once the grants stop, and the backlog could not drain
(``cx_probe_no_handover``). That is why the newest grant takes over the wait.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* One source, one destination and one port: no class weights, shaper rates, ``port_full``,
  multicast, reachability, link slots, abandon or flush, and no ``FLOW`` table writes. The shaper
  charge is checked as a count per flow, without the shaper's balance, its two-credit limit or
  the rounding returned at the output.
* Cut tokens are not modelled. A grant may fire at any time, and one over the budget is always
  cut, which covers every cut that a token allows. A pick held for want of a token is a grant that
  has not fired yet. The held flows of a port compete for its tokens, which one flow per port
  cannot show, so their order is checked by simulation: a held flow stays on its list and the
  port's tokens go to its flows in list order (``esched`` unit ``held_flow_takes_its_turn``, model
  self-test ``test_held_cut_grants_take_tokens_in_turn``).
* Status groups of one VOQ, and credit cells of at most two entries.
* The pipelines of ``afa_esched`` are not modelled. The destination applies each status and each
  grant whole, one at a time and in any order, which covers the order of `Status intake`_ for a
  status and a grant that meet on one flow.
* Time and the round-trip estimate are not modelled. Any status that arrives while the probe is
  missing may count as late and cause a resend, which covers every wait the RTL can choose, and
  the model checks that a resend at any such moment is safe and that the hand-over of the probe
  keeps every backlog able to drain. That no resend happens in loss-free operation is shown by
  the top tests, not by the model.
* The idle sum is exact, as the RTL's is for grants. The RTL adds a status change to the sum six
  cycles late, which only lowers it except by adoption, and this delay is not modelled.
* Dormancy is not counted. A VOQ with no open packet may forfeit at any time, and may send its
  status at any time, which covers every forfeit and repeat the RTL can make. The request from
  ``afa_req`` to ``afa_isched`` and its cancellation by an enqueue are not modelled. The argument in
  `Idle credit reclaim`_ and the ``isched`` case ``forfeit_enqueue_race`` cover them, and the
  pipeline model has no forfeit write.
* Counts of 3 and 4 bits with bounded fabric delay: no message falls more than 2 units (1 in
  ``msg_pair``) behind Q, which stands for the 24-bit counts that no real delay can wrap.
* Sessions are abstract values. A reset takes a session that no cell, flow or adapter still holds,
  except after an APB reset in the variant that clears ``SESSION``. Wrap after 256 unseen resets
  and software writes to ``SESSION`` are not covered.
* ``msg_pair`` has no APB reset and only one source reset, and ``pipe_pair`` only one credit in
  flight. Both were cut down to stay within the time limit. ``msg_one`` and ``pipe_one`` cover those
  cases for one VOQ.
* The pipeline model proposes any VOQ instead of modelling the weighted round robin and the ready
  flops, reads the arrival table in the compute stage (one cycle later than the RTL may, which the
  argument above shows is safe), and has one stream.

Decisions made for the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A core reset clears E, Q and C to 0, and ``afa_req`` starts with no changed group. A VOQ that
  stays empty sends its group only at its dormant visits. Until then its flow keeps the old state,
  and its credits echo the old session and are ignored. With ``IDLE_FORFEIT`` at 0 it sends none.
* The forfeit takes C − E, not C − Q. For an empty VOQ the two are equal, and a VOQ that still holds
  a backlog it cannot send (its destination unreachable, say) keeps exactly the credit for it.
* A VOQ with an open packet never forfeits, so a started packet never loses the credit it was
  started on. The ingress has at most one packet open, so ``afa_req`` keeps one register for it.
* The repeated status is what makes idle credit return under loss. Without it, one lost status
  after a forfeit leaves the flow charged for good, which ``cx_forfeit_no_repeat`` shows.
* The quiet period is taken as: an adapter that was reset sends nothing until every cell it sent
  before the reset has been delivered or lost.
* The bound checked is the one stated, the backlog plus one credit. The grant rule alone would
  allow 31 units, which the models do not check.
* The budget invariant is checked only before any destination reset, because adoption after one
  restores idle credit that was granted before it. The grant assertion is checked always.
* Counts are shifted after every step so that Q is 0. Every rule compares counts only by
  difference, so this loses nothing and removes the absolute offset from the state.

Counterexamples and tests
~~~~~~~~~~~~~~~~~~~~~~~~~

The earlier rules that the models rejected, and the missing bypasses, are written as directed
cases in ``dv/tests/cases/``. Each lists the messages in order and the expected outcome, and each
is replayed by the directed test named in the table, through the unit testbench. The scheduler
tests drive legal cells, so a cell that is not the last of its packet is full (4 units) where the
case writes 1 unit, and two credits one cycle apart travel as two entries of one credit cell. The
stream case uses VOQ 0 and VOQ 8 of two groups with one destination, because VOQ 1 has another
class.
``test_isched_credit_cases`` and ``test_esched_credit_cases`` are the pytest entries.

.. list-table::
   :header-rows: 1
   :widths: 30 24 22 24

   * - Case
     - Variant that fails
     - Property that fails first
     - Replayed by
   * - ``credit_stale_after_source_reset``
     - ``cx_no_session``
     - destination G covers the source
     - ``dv/unit/isched/credit_case_tests.py``, test ``credit_stale_after_source_reset``
   * - ``credit_apb_reset_session``
     - ``cx_apb_clears_session``
     - destination G covers the source
     - ``dv/unit/csr/csr_tests.py``, test ``test_apb_reset_keeps_session``
   * - ``credit_echo_per_flow``
     - ``cx_echo_per_source``
     - destination G covers the source
     - ``dv/unit/ebuf/esched_credit_case_tests.py``, test ``credit_echo_per_flow``
   * - ``credit_behind_rollback``
     - ``cx_behind_adoption``
     - destination G covers the source
     - ``dv/unit/ebuf/esched_credit_case_tests.py``, test ``credit_behind_rollback``
   * - ``credit_pipe_back_to_back``
     - ``cx_no_pick_bypass_write``
     - second pick of a cell already taken
     - ``dv/unit/isched/credit_case_tests.py``, test ``credit_pipe_back_to_back``
   * - ``credit_pipe_pick_gap``
     - ``cx_no_pick_bypass_written``
     - second pick of a cell already taken
     - ``dv/unit/isched/credit_case_tests.py``, test ``credit_pipe_pick_gap``
   * - ``credit_pipe_credit_reorder``
     - ``cx_no_credit_bypass_write``, ``cx_no_credit_bypass_written``
     - credit count moved backwards
     - ``dv/unit/isched/credit_case_tests.py``, test ``credit_pipe_credit_reorder``
   * - ``credit_pipe_stream_lock``
     - ``cx_lock_in_write``
     - two packets interleave in a stream
     - ``dv/unit/isched/credit_case_tests.py``, test ``credit_pipe_stream_lock``
   * - ``credit_idle_never_returned``
     - ``cx_no_forfeit``
     - idle credit returns (liveness)
     - ``dv/unit/ebuf/esched_credit_case_tests.py``, test ``credit_idle_never_returned``; the
       source side in ``dv/unit/req/req_tests.py``, test ``dormancy_boundary``
   * - ``credit_forfeit_status_lost``
     - ``cx_forfeit_no_repeat``
     - idle credit returns (liveness)
     - ``dv/unit/ebuf/esched_credit_case_tests.py``, test ``credit_forfeit_status_lost``; the
       repeat in ``dv/unit/req/req_tests.py``, test ``forfeit_status_repeated``
   * - ``credit_probe_handover``
     - ``cx_probe_no_handover``
     - backlog drains (liveness)
     - ``dv/unit/ebuf/esched_credit_case_tests.py``, test ``credit_probe_handover``
   * - ``credit_whole_credit_charge``
     - ``cx_whole_credit_charge``
     - grant charge differs from the advance of the older of R and G
     - ``dv/unit/ebuf/esched_charge_tests.py``, tests ``charge_request_one_unit`` to
       ``charge_idle_spent_at_budget``

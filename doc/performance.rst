Performance
===========

Throughput is measured on two full-size adapters (``afa_pkg::SIZE_FULL``, 24 links and full
buffers) joined by the Python model of the three-stage Clos fabric, with reference-model adapters
as the other peers. A testbench link adapter in SystemVerilog (``dv/perf/afa_tb_cell_link.sv``)
collects the link words of each adapter into whole cells and sends whole cells back word by word,
so Python handles one object per cell. Packets enter through a testbench source that builds the
beats from a descriptor, and leave through a sink that compares every byte with the same pattern
and reports one record per packet. The fabric model keeps its behaviour: stacked planes of
ingress, middle and egress elements, a fixed delay per path with jitter, link failure, cell
corruption and drop, and XOFF in both directions. It also keeps its checks of every cell an RTL
adapter sends (framing and XOFF in the link adapter, header CRC-16, payload CRC-32 against
``zlib.crc32``, padding and control-cell length in Python).

Running the cases
-----------------

.. code-block:: sh

   make perf                                      # every case, two at a time
   make perf PERF_CASES="uniform-mix-up"          # one case
   python3 dv/perf/run_perf.py --window 3000 uniform-mix-up

The first run builds ``build/top_full`` with Verilator (about 5 minutes on the shared 8-core
machine) and later runs reuse it until a source changes. A 16-adapter case takes about one minute
and prints a table. The cases, their seeds and windows are in ``dv/tests/cases/perf_cases.json``,
and each case leaves its log and a JSON result in ``build/perf``.

To repeat a case with some of its fields changed, set ``AFA_PERF_OVERRIDE`` to a JSON object,
for example ``AFA_PERF_OVERRIDE='{"shaper_rate": 7526}'`` or
``AFA_PERF_OVERRIDE='{"fabric": {"min_delay": 40, "max_delay": 40, "jitter": 0}}'``.

``make test`` runs the entries of ``dv/perf/test_perf.py`` on the same build: the full-size top
tests (``single_packets``, ``checks_catch_faults``, ``short_random``), and ``uniform-mix-up``,
``uniform-200-up`` and ``control-256-spread`` with a 3,000-cycle window as expected failures.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Adapters
     - 16: RTL adapters A (0) and B (1), reference peers 2 to 15
   * - Links and planes
     - 24 links, 4 planes, link *l* in plane *l* mod 4
   * - Fabric elements
     - 6 adapter links per element, 3 middle elements per plane, path delay 20 to 60 cycles plus 0
       to 8 cycles of jitter, XOFF at 24 waiting cells from one link
   * - Ports, classes
     - 4 ports per adapter, classes 0 to 3, ports taken in turn per (source, destination)
   * - Shaper
     - 2,048 credits per 65,536 cycles per port, so the four ports earn 256 bytes a cycle, the
       egress interface's maximum
   * - Warm-up and window
     - 6,000 cycles of traffic, then a window of at least 20,000 cycles
   * - Timers
     - ``LINK_UP_CYCLES`` and ``QUIET_CYCLES`` 300, the rest at reset values

The traffic meets the admissible-traffic condition (1) of *Load-Balanced Multipath Self-routing
Switching Structure by Concentrators* (Section IV): no row and no column of the rate matrix is above
line rate, which the testbench checks before it starts. Line rate is 800 Gb/s (235.3 bytes a
cycle). For fixed 200-byte packets it is the interface maximum instead, one packet a cycle or 680
Gb/s, because a packet of *n* bytes takes ceil(*n*/256) beats. Packets of 200 to 9,216 bytes
(``mix``, uniform in length) and fixed 9,216-byte packets are offered at 800 Gb/s. Only the pairs
that touch an RTL adapter are simulated, because traffic between two peers never reaches A or B.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Pattern
     - Rates, as fractions of line rate
   * - ``uniform``
     - A and B send 1/15 to each other adapter, and every peer sends 1/15 to A and to B
   * - ``permutation``
     - A to B, B to peer 2 and peer 3 to A, each at 1
   * - ``hotspot``
     - A is the hot destination: B sends 1/2 to A and 1/2 spread over the peers, each peer sends
       1/28 to A and 1/392 to B, and A sends 1/15 to each other adapter

Each case runs with all links up (``up``), with links 0, 4, 8 and 12 of A failed, all in plane 0
(``plane``), and with links 0, 5, 10 and 15 of A failed, one per plane (``spread``). A link fails
in both directions before the traffic starts.

Results
-------

A case passes when at least 0.99 of the bytes offered during the window are delivered during the
window, no packet is lost, and no drop, gap timeout or fabric loss is counted. The ratio counts
every destination, peers included. "In" is the rate ``s_axis`` accepted, "out" the rate offered
toward the adapter and the rate its ``m_axis`` delivered, all in Gb/s over the window. Every window
started at cycle 19,052 and ran 20,267 cycles, except that of ``uniform-mix-oneport`` (one port per
adapter, shorter bring-up), which started at cycle 9,831 and ran 20,269 cycles. The figures were
measured with ``make perf``.

.. list-table::
   :header-rows: 1
   :widths: 24 12 14 14 9 27

   * - Case
     - In A / B
     - Out A
     - Out B
     - Ratio
     - First problem
   * - ``uniform-mix-up``
     - 798 / 800
     - 803 / 664
     - 797 / 664
     - 0.884
     - short of 0.99
   * - ``uniform-mix-plane``
     - 800 / 801
     - 797 / 641
     - 799 / 649
     - 0.875
     - 69 gap timeouts at A
   * - ``uniform-mix-spread``
     - 800 / 802
     - 800 / 664
     - 800 / 665
     - 0.878
     - short of 0.99
   * - ``uniform-200-up``
     - 680 / 680
     - 680 / 558
     - 680 / 557
     - 0.873
     - short of 0.99
   * - ``uniform-200-plane``
     - 680 / 680
     - 680 / 523
     - 680 / 478
     - 0.820
     - 328 gap timeouts at A
   * - ``uniform-200-spread``
     - 680 / 680
     - 680 / 559
     - 680 / 559
     - 0.874
     - short of 0.99
   * - ``uniform-9216-up``
     - 801 / 800
     - 802 / 663
     - 801 / 661
     - 0.863
     - short of 0.99
   * - ``uniform-9216-plane``
     - 801 / 801
     - 796 / 614
     - 798 / 668
     - 0.860
     - 20 gap timeouts at A
   * - ``uniform-9216-spread``
     - 800 / 801
     - 802 / 652
     - 798 / 661
     - 0.862
     - short of 0.99
   * - ``permutation-mix-up``
     - 800 / 800
     - 800 / 654
     - 800 / 650
     - 0.746
     - short of 0.99
   * - ``permutation-mix-plane``
     - 800 / 800
     - 801 / 663
     - 800 / 636
     - 0.788
     - short of 0.99
   * - ``permutation-mix-spread``
     - 800 / 800
     - 800 / 658
     - 800 / 653
     - 0.744
     - short of 0.99
   * - ``permutation-200-up``
     - 680 / 680
     - 680 / 519
     - 680 / 554
     - 0.797
     - short of 0.99
   * - ``permutation-200-plane``
     - 680 / 680
     - 680 / 530
     - 680 / 516
     - 0.784
     - 1 gap timeout at B
   * - ``permutation-200-spread``
     - 680 / 680
     - 680 / 528
     - 680 / 538
     - 0.794
     - short of 0.99
   * - ``permutation-9216-up``
     - 800 / 800
     - 801 / 661
     - 799 / 658
     - 0.737
     - short of 0.99
   * - ``permutation-9216-plane``
     - 800 / 800
     - 799 / 676
     - 801 / 657
     - 0.787
     - short of 0.99
   * - ``permutation-9216-spread``
     - 800 / 800
     - 799 / 681
     - 799 / 669
     - 0.780
     - short of 0.99
   * - ``hotspot-mix-up``
     - 797 / 798
     - 804 / 662
     - 76 / 78
     - 0.914
     - short of 0.99
   * - ``hotspot-mix-plane``
     - 800 / 799
     - 798 / 655
     - 82 / 79
     - 0.913
     - short of 0.99
   * - ``hotspot-mix-spread``
     - 800 / 798
     - 803 / 653
     - 78 / 79
     - 0.902
     - short of 0.99
   * - ``hotspot-200-up``
     - 680 / 680
     - 680 / 405
     - 70 / 69
     - 0.839
     - short of 0.99
   * - ``hotspot-200-plane``
     - 680 / 680
     - 680 / 405
     - 70 / 69
     - 0.839
     - short of 0.99
   * - ``hotspot-200-spread``
     - 680 / 680
     - 680 / 404
     - 70 / 69
     - 0.839
     - short of 0.99
   * - ``hotspot-9216-up``
     - 801 / 800
     - 802 / 653
     - 80 / 76
     - 0.903
     - short of 0.99
   * - ``hotspot-9216-plane``
     - 799 / 802
     - 796 / 649
     - 76 / 72
     - 0.909
     - short of 0.99
   * - ``hotspot-9216-spread``
     - 801 / 798
     - 799 / 654
     - 90 / 79
     - 0.894
     - short of 0.99
   * - ``uniform-mix-oneport``
     - 800 / 799
     - 804 / 558
     - 801 / 549
     - 0.850
     - 21 gap timeouts at A

No case meets the throughput target. Every adapter accepts the full offered rate on ``s_axis``,
but no adapter delivers more than 681 Gb/s on ``m_axis``, and at most 559 Gb/s with 200-byte
packets. In the ``up`` cases the receiving adapter sends XOFF on 45 to 63 percent of its link
cycles, while its reorder store never holds (``HOLD_CYCLES`` stays 0). It releases 0.75 to 0.82
cells a cycle whether the cells carry 200 or 256 bytes, so the limit is a cell rate, and it lies
between the link receive FIFOs and the egress buffer write. Before the receive path was last changed
it was 0.72 to 0.76 cells a cycle, and it did not move with the shaper rate (2,048 to 7,526), with
the path skew (every path 40 cycles without jitter), with the number of sources, with 2 or 8 ports
instead of 4, or with a system of 32 or 64 adapters. The backlog builds in the sender's ingress
buffer and in the fabric model. In ``hotspot-200-up`` A sends no XOFF and delivers 405 Gb/s,
because 200-byte packets at one a cycle need all of the 256 bytes a cycle of credit that its ports
earn. With one port per adapter (``uniform-mix-oneport``) an adapter delivers 549 to 558 Gb/s.

With four links failed in one plane, each source finds A named on two of its six links in that
plane (spraying by plane capacity in ``doc/interface.rst``). It then sends A one cell in ten through
that plane, and A's 20 working links carry equal shares. The nine ``plane`` rows above were measured
with these rows. With every plane-0 link still naming A, A received 51 to 521 Gb/s in the same
cases, with up to 3,311 gap timeouts. The permutation and hot-spot cases now deliver within 3
percent of their ``up`` cases, except B in ``permutation-200-plane`` (516 against 554 Gb/s, one gap
timeout). Four failures spread over the planes cost nothing beyond the shortfall above.

The uniform ``plane`` cases still deliver 523 to 641 Gb/s into A and count gap timeouts at both
adapters (20 to 328 at A, 222 to 2,482 at B). In them both RTL adapters receive less than is
offered, so the fabric holds a backlog toward each of them, and its XOFF at 24 waiting cells from
one link stops the sources' links that carry cells for A. A source's cells for B then move to its
links that do not name A, which are all in plane 0, so B's plane-0 links take more than their share
and the planes' delays toward B drift apart by more than the gap timeout. Below the receive limit
the failure costs nothing. At 0.75 of line rate every uniform ``plane`` case delivers all it is
offered with no gap timeout, as ``uniform-mix-up`` does, while ``uniform-mix-plane`` with the
earlier rows delivered 50 Gb/s into A with 3,042 gap timeouts.

.. list-table::
   :header-rows: 1
   :widths: 24 12 14 14 9 27

   * - Case at 0.75 of line rate
     - In A / B
     - Out A
     - Out B
     - Ratio
     - First problem
   * - ``uniform-mix-up``
     - 598 / 599
     - 600 / 622
     - 602 / 621
     - 1.021
     - none
   * - ``uniform-mix-plane``
     - 604 / 602
     - 601 / 623
     - 601 / 617
     - 1.017
     - none
   * - ``uniform-200-plane``
     - 510 / 510
     - 510 / 510
     - 510 / 510
     - 1.000
     - none
   * - ``uniform-9216-plane``
     - 599 / 599
     - 603 / 620
     - 598 / 616
     - 1.023
     - none

These four were run with ``AFA_PERF_OVERRIDE='{"load": 0.75}' make perf PERF_CASES=...``. A ratio
above 1 means that the window delivered some of the backlog built during the warm-up.

Control load
------------

The control share is the fraction of link word slots that carry status, credit and reachability
cells (header and payload words), averaged over A's working links and the window. Design review row
B4 asks for it at 16 and at 256 adapters with 4 links down.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Case
     - A sends
     - A receives
     - Window (cycles)
   * - ``uniform-mix-spread``, 16 adapters
     - 0.110
     - 0.106
     - 20,267 from 19,052
   * - ``control-64-spread``, 64 adapters
     - 0.216
     - 0.172
     - 20,268 from 55,636
   * - ``control-256-spread``, 256 adapters
     - 0.210
     - 0.241
     - 20,267 from 55,268

In every row links 0, 5, 10 and 15 of A are down and the data traffic is uniform with 200 to 9,216
bytes at 800 Gb/s between the adapters of the system. At 256 adapters 0.9 of line rate is offered
among the first 16, and 240 further peers exchange 200-byte packets with A and B at 1/2,400 of line
rate each way, so that A and B keep status and credit state for every peer. At 64 adapters A's 20
working links also carry 0.666 of their word slots as data words, so they are busy in 88 percent of
cycles while A delivers 566 Gb/s.

The 256-adapter figure was taken while A and B delivered only 209 and 202 Gb/s, with XOFF on half
of their link cycles and 0.26 cells a cycle released. Before the receive path was last changed the
same case delivered 234 and 236 Gb/s with XOFF on 4 percent of link cycles, while the peers' VOQs
toward A and B waited for credit. Each of the 240 low-rate flows needs 4 credit units for a
200-byte packet, but every grant spends one of the port's earned credits, and together they took
nearly all of them. With the low-rate peers silent (``AFA_PERF_OVERRIDE='{"low_rate": 1e-7}'``, a
4,269-cycle window, same earlier receive path) A delivered 621 Gb/s and control cells took 0.048
of the sent and 0.055 of the received link words.

Link faults and control-message loss
------------------------------------

The link-fault and control-loss targets are measured on the same full-size pair, with 24 links,
4 planes and 16 adapters. ``make perf-faults`` runs the cases of
``dv/tests/cases/fault_full_cases.json`` two at a time and prints a table, and each case leaves its
log and a JSON result in ``build/perf_faults``. A link case takes about one minute and the
control-loss runs together about five.

.. code-block:: sh

   make perf-faults                                        # every case
   make perf-faults FAULT_CASES="link-pcs control-loss"    # some of them
   AFA_FAULT_OVERRIDE='{"load": 0.7}' python3 dv/perf/run_faults.py --out build/faults_07 link-pcs

``make test`` runs ``link-pcs`` and ``link-pcs-light`` (``dv/perf/test_fault_full.py``), the
first as an expected failure for the reason given below.

Link faults
~~~~~~~~~~~

In a link case every adapter offers uniform traffic of 200 to 9,216 bytes at 0.8 of 800 Gb/s (at
0.6 in the ``-light`` cases). After 3,000 cycles one link of A or B fails. A failure of the line
is held for the gap timeout, 1 us and 400 cycles, and the link then sends idle words again and
returns to the fabric 64 cycles after the adapter may take it back (``LINK_UP_CYCLES`` 300).
``GAP_TIMEOUT`` keeps its reset value of 1,700 cycles, so a stream must resume within 2,125
cycles. When the traffic stops, one 300-byte packet is offered on every (source, destination,
class) stream, so every stream has a packet behind any gap. The figures are taken as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Figure
     - How it is measured
   * - Indication
     - the cycle in which ``link_pcs_ok`` falls at the adapter's port, the cycle after the 64th
       cycle without ``link_rx_valid``, or the cycle of the last word of the fourth corrupt cell
   * - Exclusion
     - cycles from the indication to the start of the last cell on the failed link, from the
       testbench's record of every header the adapter starts (0 when none starts after it)
   * - Resume
     - for each (source, destination, class) stream that lost a packet, the delivery of the first
       packet whose cells all follow the lost ones, counted from the later of the failure and the
       arrival of the first cell behind the last lost cell, which starts the gap timer. A packet
       whose last cell arrives after the timer expires is owed 1 us after that cell instead.
   * - Loss
     - every lost packet had a cell that was lost on the failed link or crossed it from 300
       cycles before the failure on, in the fabric model's record of the links each cell used,
       and cells that never reached a link are no more than ``DROPPED_LINK_DOWN`` plus
       ``ABANDONED_CELLS`` plus one cell cut before its first payload word
   * - Rejoin
     - the first cell on the link after ``LINK_UP_CYCLES`` of idle words, and the cells the
       link starts in the next 700 cycles against the mean of all 24 links
   * - Delivery latency
     - cycles from a packet's last cell on a link of an RTL adapter to the packet's record at the
       output, median and 99th percentile over every packet of the run

Every case failed at cycle 15,765. ``link-pcs`` and ``link-pcs-light`` drop ``link_pcs_ok`` of link
5 of A, ``link-lost-words`` stops the words into link 14 of B with ``link_pcs_ok`` high, and
``link-corrupt`` corrupts four cells into link 9 of A while the fabric keeps the link working.

.. list-table::
   :header-rows: 1
   :widths: 22 7 10 11 12 16 22

   * - Case
     - Load
     - Exclusion
     - Slowest resume
     - Streams, packets lost
     - Rejoin: first cell, cells (mean)
     - Delivery latency, median / 99th
   * - ``link-pcs``
     - 0.8
     - 0
     - 2,495
     - 6, 6
     - 59, 32 (30.9)
     - 451 / 1,447
   * - ``link-lost-words``
     - 0.8
     - 0
     - 2,323
     - 6, 6
     - 37, 33 (31.5)
     - 458 / 1,386
   * - ``link-corrupt``
     - 0.8
     - 0
     - 2,355
     - 6, 6
     - 16, 23 (22.1)
     - 468 / 1,429
   * - ``link-pcs-light``
     - 0.6
     - 0
     - 1,716
     - 1, 1
     - 23, 17 (18.5)
     - 191 / 1,222
   * - ``link-lost-words-light``
     - 0.6
     - 0
     - 2,014
     - 3, 3
     - 31, 21 (22.4)
     - 171 / 1,222
   * - ``link-corrupt-light``
     - 0.6
     - 0
     - 2,051
     - 3, 3
     - 38, 21 (21.7)
     - 159 / 1,261

In every case no cell started on the failed link at or after the indication, every lost packet
had a cell on that link, ``DOWN_COUNT`` rose by one, the link came back and took its share of the
cells, and nothing else was lost or counted as dropped. The corrupt cases counted four CRC errors.
The three cases at 0.6 meet the resume target. The three at 0.8 miss it by 198 to 370 cycles, in
3, 1 and 3 streams of the six that lost packets. At 0.8 the receiving adapter already takes a median
of about 450 cycles from a packet's last cell to its output, against under 200 at 0.6, because its
receive side runs close to the limit of about 0.8 cells a cycle described under Results. That
delay comes on top of the gap timeout, and 1 us does not cover it. The 99th percentile includes
the packets held behind each gap.

In ``multicast-pinned`` A sends a multicast flow (group 5, class 7, reaching B and peers 2 and 3,
1,200 to 1,903 bytes every 50 cycles) beside uniform traffic at 0.5 of 800 Gb/s, and
``link_pcs_ok`` of the flow's link falls 18 cycles after the flow starts a packet on it. The checks
are those of the reduced ``multicast_pinned_link`` test: no cell of the flow on the failed link
from the indication on, the first cell on the new link between ``SKEW_HOLD`` and ``SKEW_HOLD`` +
64 cycles after the indication, ``MC_BUCKET`` moved as the spreading rule gives, exactly the
packet started on the failed link lost, and the later packets in order. The flow left link 1 with
no cell after the indication, started on link 3 868 cycles after it (``SKEW_HOLD`` 850), lost only
that packet at its three members and resumed within 375 cycles by the measure above.

Control-message loss
~~~~~~~~~~~~~~~~~~~~

One VOQ of A (toward port 3 of B, class 2, 1,024-byte packets) is offered 1.1 times its port's
shaped rate of 64 bytes a cycle, beside uniform traffic at 0.4 of 800 Gb/s on ports 0 to 2, so it
stays backlogged and has its port to itself. From cycle 3,000 of the traffic the first status cell
of the VOQ's group, or the first credit cell that carries the VOQ, is dropped in the fabric or
corrupted on the way into the receiving adapter. The VOQ's bytes delivered by cycle 7,000 are
compared with the same run without loss, with the same seeds in the same simulation. One refresh
period at the VOQ's rate, measured over cycles 2,500 to 7,000 of the run without loss, is allowed.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Run
     - Deficit (bytes)
     - Allowed (bytes)
     - Lost cell
   * - ``status_lost``
     - 6,144
     - 28,433
     - status from A, dropped at cycle 3,041 after link 10 of A
   * - ``credit_lost``
     - -2,048
     - 28,433
     - credit from B, dropped at cycle 3,008 after link 11 of B
   * - ``status_corrupted``
     - 7,168
     - 28,433
     - status into link 22 of B at cycle 3,064, one CRC error counted
   * - ``credit_corrupted``
     - 4,096
     - 28,433
     - credit into link 7 of A at cycle 3,024, one CRC error counted

Every run passes. The VOQ delivered 66.90 bytes a cycle without loss over the window, against
64.00 from its port's shaper, and 133,120 bytes were still queued at the end. A negative deficit
means that the run with the loss delivered more by cycle 7,000.

Link flaps, a failed middle element and more than one failed link at a time are tested only on the
reduced build (``dv/top/fault_tests.py``).

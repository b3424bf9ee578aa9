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
machine) and later runs reuse it until a source changes. A 16-adapter case takes one to three
minutes and a 256-adapter case about 25, most of it spent writing the tables over APB. The run
prints a table and exits with a non-zero status when any case fails or leaves no result. A case run
with a window shorter than 20,000 cycles is marked ``short``, never ``pass``. The cases, their
seeds and windows are in ``dv/tests/cases/perf_cases.json``, and each case leaves its log and a
JSON result in ``build/perf``.

To repeat a case with some of its fields changed, set ``AFA_PERF_OVERRIDE`` to a JSON object,
for example ``AFA_PERF_OVERRIDE='{"shaper_rate": 7526}'`` or
``AFA_PERF_OVERRIDE='{"fabric": {"min_delay": 40, "max_delay": 40, "jitter": 0}}'``. Use
``--out`` to keep the logs and results of such a run apart from those of ``make perf``:

.. code-block:: sh

   AFA_PERF_OVERRIDE='{"window": 100000}' python3 dv/perf/run_perf.py --out build/w100 uniform-mix-up
   AFA_PERF_OVERRIDE='{"diagnose": true}' python3 dv/perf/run_perf.py --out build/diag control-64-spread

With ``"diagnose": true`` the fabric model keeps the links and times of every data cell, and the
result gains ``lost_cells``. Every result also holds the figures below, named here for A (``_0``)
and likewise for B (``_1``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Meaning
   * - ``in_flight_begin_0``, ``in_flight_end_0``
     - bytes owed toward the adapter at the window's edges: still at their sources, in the fabric,
       and handed to the adapter but not yet delivered
   * - ``ratio_edge_0``
     - ratio toward the adapter with the bytes in transit counted alike at both edges (see Pass
       criteria)
   * - ``queue_most_0``, ``queue_wait_0``
     - most cells that the fabric held toward one working link of the adapter, sampled every
       2,000 cycles, and the longest wait of a cell ready to leave
   * - ``link_waits_0``
     - for each link, the share of window cycles in which the fabric had a cell ready for it, then
       the shares held by the adapter's XOFF, by a link not ready and by the four testbench slots
   * - ``rx_arbiter_0``
     - counters of ``afa_rxarb`` kept by the testbench adapter, per window cycle: the share of
       cycles in which a data cell was taken or an output stage waited for its unit, the mean
       number of links presenting a data cell that was not taken, of control cells presented and
       taken, and of links whose assembly holds a second control cell. Names ending in ``_peak``
       or ``_total`` are values at the window's end since reset: the most control cells presented
       in one cycle, the highest level of each control queue, the drops at full queues and the
       cycles of the first and last drop (``RX_PROBES`` in ``dv/perf/perf_env.py``).
       ``control_drops_in_window`` counts the drops in the window
   * - ``rx_stages_0``
     - the share of window cycles in which ``afa_reorder`` took a cell, in which a cell waited at
       its intake, a release waited for ``afa_ebuf``, the reorder store held the links, the output
       waited for ``m_axis_tready``, and no link presented a data cell (``STAGE_PROBES``)
   * - ``mc_cells_per_cycle_0``, ``mc_link_cells_0``, ``mc_link_flows_0``
     - multicast cells a cycle that the adapter sent in the window, and its multicast cells and
       (group, class) flows on each link
   * - ``copies_offered``, ``copies_delivered``
     - multicast copies owed and delivered over the run
   * - ``lost_cells``
     - with ``diagnose``, for each RTL adapter: the (source, class) contexts of the lost packets,
       the links their cells took, the fabric transit of every unicast cell by the link it arrived
       on, and the status, credit and reachability cells that each working link received over
       the run

``make test`` runs the entries of ``dv/perf/test_perf.py`` on the same build: the full-size top
tests (``single_packets``, ``checks_catch_faults``, ``short_random``), ``multicast_copies``
(``multicast-mix-up`` over a 3,000-cycle window, judged on its copies only), the latency tests
described at the end of this page, and three throughput cases over a short window. The warm-up of
a short case is as long as its window. A short case must deliver 0.99 of what is offered over its
window, overall and toward A and B with the bytes in transit at the window's edges, and any lost,
damaged or dropped packet fails it. The two cases that still miss a target are strict expected
failures, which fail CI when they pass or when they lose or damage data.

.. list-table::
   :header-rows: 1
   :widths: 22 12 34 32

   * - Case
     - Window
     - Delivered (toward A / B with edges)
     - Entry
   * - ``uniform-mix-up``
     - 6,000
     - 1.032 (1.056 / 1.063)
     - must pass
   * - ``uniform-200-up``
     - 3,000
     - 0.985 (0.981 / 0.972), no loss
     - expected failure on the rate
   * - ``control-256-spread``
     - 3,000
     - 0.993 (1.026 / 1.032), no loss
     - expected failure on 20 and 5 status cells dropped by ``afa_rxarb`` at A and B

The figures were measured on the RTL of revision 30d3f92 with ``python3 dv/perf/run_perf.py
--window``, and the register reads of the two counter snapshots add about 540 cycles to each
window. Over 3,000 cycles ``uniform-mix-up`` delivered 1.050, but only 1.010 toward A with the
edges, too close to 0.99 for a check in every CI run, so it runs with 6,000 cycles.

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
   * - Multicast groups
     - in the ``multicast`` cases, 32 groups sent by A (16 to 47) and 32 by B (48 to 79), each
       with four members: the other RTL adapter and three peers drawn by the case's seed, all on
       port *g* mod 4 of group *g*. Each packet takes a class from 0 to 7 at random, so each
       adapter has 256 (group, class) flows.

The traffic meets the admissible-traffic condition (1) of *Load-Balanced Multipath Self-routing
Switching Structure by Concentrators* (Section IV): no row and no column of the rate matrix is above
line rate, and no egress port is offered more than its shaper earns. The testbench checks both
before it starts. Line rate is 800 Gb/s (235.3 bytes a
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

Pass criteria
-------------

A case passes when every one of these holds:

* at least 0.99 of the bytes offered during the window are delivered during the window, counted
  over every destination and again toward each RTL adapter alone. Toward one adapter the bytes in
  transit (in the fabric, or handed to the adapter and not yet delivered) at the end of the
  window beyond those at its start count as delivered, at least one largest packet and at most
  one largest packet per source, so that packets in transit count the same way at both edges.
  Bytes still at their sources never count. The table printed by ``make perf`` gives this ratio
  as ``A edge`` and ``B edge`` beside the plain ratios ``to A`` and ``to B``;
* the bytes offered during the window, by each RTL adapter and toward it, are at least 0.97 of the
  configured rate less one largest packet per stream, so a case cannot pass by offering less;
* the window is at least 20,000 cycles and starts at least 6,000 cycles after the traffic;
* every packet offered is delivered once, in order per (source, port, class), with its length and
  every byte checked, and nothing is owed after the drain;
* every multicast copy reaches every member of its group once, in order per (source, group,
  class) flow, with its length and every byte checked;
* no RTL adapter sends a unicast cell on a link whose last two reachability rows from the fabric
  both leave its destination out;
* no drop or loss is counted anywhere, as listed below.

A case with ``fail_during`` fails one link of an RTL adapter in the middle of the window, by
``link_pcs_ok``. Packets and multicast copies may then be lost, but only those that had a cell on
that link, which the fabric model's record of every data cell must show, as in the link-fault
cases below. The counters that the failure moves are not judged in such a case: ``GAP_TIMEOUTS``,
``ABANDONED_CELLS``, ``DROPPED_LINK_DOWN``, ``DOWN_COUNT`` and ``CRC_ERRORS`` of the RTL
adapters, the multicast discards, gap timeouts, open packets discarded with a gap timeout and
dropped cells of the peers, and the fabric's cells lost on the failed link.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Where
     - Counters that must not count
   * - RTL adapters, from reset
     - ``DROP_UNMAPPED``, ``DROP_AGED``, ``DROP_CLASS``, ``DROP_DEPTH``, ``DROP_RESERVE``,
       ``TRUNCATED``, ``ABORTED``, ``ECC_UNCORRECTABLE`` (ingress), ``ABANDONED_CELLS``,
       ``DUPLICATES``, ``GAP_TIMEOUTS``, ``OPEN_TIMEOUTS``, ``MC_TABLE_DROPS``, ``POISON_DROPS``,
       ``ECC_DROPS``, ``ADMIT_DROPS``, ``MC_UNMAPPED_DROPS``, ``FLUSHES``. At 64 and 256
       adapters writing the tables over APB takes about 50,000 cycles, longer than ``AGE_OUT``,
       but age-out is timed only while ``STATUS.running`` is 1, so no VOQ may be flushed.
   * - RTL adapters, from the start of traffic
     - ``DROPPED_LINK_DOWN``, ``PEER_RESETS``, and ``CRC_ERRORS`` and ``DOWN_COUNT`` of every
       link, because the failed links move them before the traffic starts
   * - RTL adapters, ``RESYNCS``
     - no more than one for each (source, class) context that carried traffic, which is the
       start of that context after reset
   * - Reference peers
     - the packet drops of the ingress, duplicate, out-of-window, resynchronized, timed-out,
       poisoned and discarded cells and packets, and peer resets
   * - Fabric model
     - unreachable, dropped, corrupted and cut cells, and, from the start of traffic, cells sent
       on a failed link by an RTL adapter or a peer and cells lost on a link that fails
   * - Link checks
     - framing, XOFF, header CRC-16 and payload CRC-32 of every cell an RTL adapter sends

Results
-------

Every row below comes from one ``make perf`` run, two cases at a time, on a copy of revision
5d98d9d, the first revision with the control queues of ``afa_rxarb``, the status intake of every
cycle and four cut tokens a credit in ``afa_esched``, the four-bank ``afa_ebuf`` and its full-size
reset values of ``FULL_LEVEL`` (4,648) and ``IDLE_BUDGET`` (3,072). "In" is the rate ``s_axis``
accepted, "out" the rate offered toward the adapter and the rate its ``m_axis`` delivered, all in
Gb/s over the window. "Ratio" is delivered over offered bytes for every destination, and the first
problem is the first counted drop or loss, or else the first shortfall. In that run
``uniform-200-spread`` stopped on a bound checker of the reorder timer scan that counted the rows
read instead of the rows loaded, so it has no row. On a copy of revision 3876a89, which corrects
only the checker, the same case delivered 0.991 (0.983 and 0.984 toward A and B) with no loss.

.. list-table::
   :header-rows: 1
   :widths: 22 10 14 14 8 12 20

   * - Case
     - In A / B
     - Out A
     - Out B
     - Ratio
     - Window
     - First problem
   * - ``uniform-mix-up``
     - 799 / 802
     - 803 / 825
     - 801 / 827
     - 1.026
     - 20,573 from 22,571
     - none
   * - ``uniform-mix-plane``
     - 802 / 800
     - 801 / 835
     - 801 / 835
     - 1.035
     - 20,592 from 23,064
     - none
   * - ``uniform-mix-spread``
     - 799 / 801
     - 802 / 831
     - 802 / 831
     - 1.029
     - 20,592 from 23,064
     - none
   * - ``uniform-200-up``
     - 680 / 680
     - 680 / 669
     - 680 / 672
     - 0.992
     - 20,573 from 22,571
     - adapter 0 delivered 0.9835 of the bytes offered toward it, 0.9842 with the bytes in transit at the window's edges
   * - ``uniform-200-plane``
     - 680 / 680
     - 680 / 674
     - 680 / 666
     - 0.993
     - 20,592 from 23,064
     - adapter 1 delivered 0.9798 of the bytes offered toward it, 0.9805 with the bytes in transit at the window's edges
   * - ``uniform-9216-up``
     - 800 / 800
     - 800 / 845
     - 800 / 848
     - 1.044
     - 20,573 from 22,571
     - none
   * - ``uniform-9216-plane``
     - 800 / 800
     - 799 / 846
     - 799 / 834
     - 1.039
     - 20,592 from 23,064
     - none
   * - ``uniform-9216-spread``
     - 799 / 800
     - 799 / 844
     - 800 / 840
     - 1.046
     - 20,592 from 23,064
     - none
   * - ``permutation-mix-up``
     - 800 / 800
     - 800 / 835
     - 801 / 836
     - 1.035
     - 20,573 from 22,571
     - none
   * - ``permutation-mix-plane``
     - 800 / 800
     - 800 / 832
     - 800 / 837
     - 1.030
     - 20,592 from 23,064
     - none
   * - ``permutation-mix-spread``
     - 800 / 800
     - 800 / 835
     - 800 / 839
     - 1.034
     - 20,592 from 23,064
     - none
   * - ``permutation-200-up``
     - 680 / 680
     - 680 / 668
     - 680 / 680
     - 0.994
     - 20,573 from 22,571
     - adapter 0 delivered 0.9824 of the bytes offered toward it, 0.9824 with the bytes in transit at the window's edges
   * - ``permutation-200-plane``
     - 680 / 680
     - 680 / 662
     - 680 / 666
     - 0.984
     - 20,592 from 23,064
     - delivered 0.9843 of the bytes offered
   * - ``permutation-200-spread``
     - 680 / 680
     - 680 / 658
     - 680 / 633
     - 0.965
     - 20,592 from 23,064
     - delivered 0.9645 of the bytes offered
   * - ``permutation-9216-up``
     - 800 / 800
     - 800 / 838
     - 801 / 831
     - 1.034
     - 20,573 from 22,571
     - none
   * - ``permutation-9216-plane``
     - 800 / 800
     - 800 / 835
     - 799 / 832
     - 1.026
     - 20,592 from 23,064
     - none
   * - ``permutation-9216-spread``
     - 800 / 800
     - 800 / 834
     - 800 / 834
     - 1.030
     - 20,592 from 23,064
     - none
   * - ``hotspot-mix-up``
     - 801 / 800
     - 800 / 834
     - 76 / 81
     - 1.027
     - 20,573 from 22,571
     - none
   * - ``hotspot-mix-plane``
     - 802 / 798
     - 806 / 841
     - 82 / 82
     - 1.028
     - 20,592 from 23,064
     - none
   * - ``hotspot-mix-spread``
     - 799 / 800
     - 800 / 840
     - 79 / 81
     - 1.029
     - 20,592 from 23,064
     - none
   * - ``hotspot-200-up``
     - 680 / 680
     - 680 / 661
     - 70 / 70
     - 0.989
     - 20,573 from 22,571
     - delivered 0.9885 of the bytes offered
   * - ``hotspot-200-plane``
     - 680 / 680
     - 680 / 667
     - 70 / 70
     - 0.993
     - 20,592 from 23,064
     - adapter 0 delivered 0.9812 of the bytes offered toward it, 0.9819 with the bytes in transit at the window's edges
   * - ``hotspot-200-spread``
     - 680 / 680
     - 680 / 667
     - 70 / 69
     - 0.992
     - 20,592 from 23,064
     - adapter 0 delivered 0.9805 of the bytes offered toward it, 0.9813 with the bytes in transit at the window's edges
   * - ``hotspot-9216-up``
     - 800 / 799
     - 800 / 830
     - 79 / 81
     - 1.028
     - 20,573 from 22,571
     - none
   * - ``hotspot-9216-plane``
     - 800 / 799
     - 800 / 824
     - 78 / 79
     - 1.026
     - 20,592 from 23,064
     - none
   * - ``hotspot-9216-spread``
     - 800 / 800
     - 802 / 828
     - 88 / 84
     - 1.013
     - 20,592 from 23,064
     - none
   * - ``uniform-mix-oneport``
     - 799 / 800
     - 799 / 824
     - 800 / 828
     - 1.025
     - 20,575 from 13,345
     - none
   * - ``credit-16-lowflows``
     - 800 / 800
     - 803 / 797
     - 799 / 787
     - 1.002
     - 20,592 from 23,064
     - none
   * - ``credit-16-wideflows``
     - 799 / 799
     - 800 / 843
     - 800 / 836
     - 1.037
     - 20,592 from 23,064
     - none
   * - ``control-64-spread``
     - 798 / 801
     - 801 / 820
     - 805 / 818
     - 1.033
     - 20,575 from 59,646
     - none
   * - ``control-256-spread``
     - 801 / 799
     - 801 / 783
     - 802 / 785
     - 0.986
     - 20,575 from 59,280
     - adapter 0 dropped 14 control cells at full receive queues in the window
   * - ``control-256-quiet``
     - 721 / 720
     - 718 / 746
     - 722 / 746
     - 1.022
     - 20,575 from 59,280
     - none
   * - ``control-256-wide``
     - 800 / 803
     - 799 / 823
     - 801 / 828
     - 1.024
     - 20,575 from 59,280
     - none
   * - ``onecontext-mix-up``
     - 800 / 800
     - 801 / 830
     - 800 / 830
     - 1.026
     - 20,573 from 22,571
     - none
   * - ``onecontext-mix-spread``
     - 800 / 800
     - 801 / 830
     - 800 / 832
     - 1.030
     - 20,592 from 23,064
     - none
   * - ``onecontext-200-up``
     - 680 / 680
     - 680 / 680
     - 680 / 680
     - 0.999
     - 20,573 from 22,571
     - none
   * - ``onecontext-200-spread``
     - 680 / 680
     - 680 / 664
     - 680 / 667
     - 0.982
     - 20,592 from 23,064
     - delivered 0.9821 of the bytes offered
   * - ``control-64-200-spread``
     - 680 / 680
     - 680 / 678
     - 680 / 678
     - 0.998
     - 20,575 from 59,646
     - adapter 0 dropped 82 control cells at full receive queues in the window
   * - ``control-64-plane``
     - 801 / 798
     - 802 / 822
     - 804 / 806
     - 1.020
     - 20,575 from 59,646
     - adapter 0 dropped 3 control cells at full receive queues in the window
   * - ``control-64-200-plane``
     - 680 / 680
     - 680 / 676
     - 680 / 677
     - 0.997
     - 20,575 from 59,646
     - adapter 0 dropped 85 control cells at full receive queues in the window
   * - ``multicast-mix-up``
     - 801 / 800
     - 799 / 798
     - 800 / 790
     - 0.994
     - 20,575 from 23,183
     - adapter 1 delivered 0.9867 of the bytes offered toward it, 0.9886 with the bytes in transit at the window's edges
   * - ``multicast-200-up``
     - 680 / 680
     - 680 / 680
     - 680 / 680
     - 1.000
     - 20,575 from 23,183
     - none
   * - ``multicast-mix-fail``
     - 801 / 800
     - 803 / 800
     - 801 / 804
     - 0.993
     - 20,575 from 23,183
     - none

29 of the 43 cases in the table meet the target, every 9,216-byte and mixed-packet case among
them. ``control-256-spread``, which lost 91 packets at afd65c8, loses none, counts no gap timeout
and delivers 0.986 (0.978 toward A and B). It fails only because the status queue of ``afa_rxarb``
was full in bursts and dropped status cells, 14 at A and 32 at B in the window (95 and 115 in the
whole run, with the queue at 31 of its 32 cells), which the case counts as a problem. The other
cases that miss are these:

* The 200-byte hot-spot cases deliver 0.989 to 0.993, and 0.972 (``-up``), 0.981 (``-plane``) and
  0.981 (``-spread``) toward the hot spot A, against 0.75 with one cut token a credit.
* The 200-byte uniform cases deliver 0.991 to 0.993, and 0.980 to 0.991 toward one adapter.
* The 200-byte permutation cases deliver 0.994 (``-up``, 0.982 toward A), 0.984 (``-plane``) and
  0.965 (``-spread``, 0.931 toward B), against 0.984 to 0.991 at afd65c8. Which change of this
  revision costs ``permutation-200-spread`` the rest was not measured.
* ``onecontext-200-spread`` delivers 0.982 (0.976 toward A), and ``multicast-mix-up`` 0.994
  (0.987 toward B).
* ``control-64-200-spread``, ``control-64-200-plane`` and ``control-64-plane`` deliver 0.998, 0.997
  and 1.020 (0.880, 0.882 and 0.978 toward A at afd65c8) and fail only on control cells dropped at
  full receive queues in the window (82 and 803, 85 and 566, and 3 at A).

No case of the table loses a packet, except ``multicast-mix-fail`` (6 packets) where the specification allows it
for packets with a cell on the failed link.

Earlier runs
~~~~~~~~~~~~

Run at afd65c8
^^^^^^^^^^^^^^

The rows below come from one ``make perf`` run of all 44 cases at revision afd65c8, two at a
time, which took 79 minutes on the shared 8-core machine. "In" is the rate ``s_axis``
accepted, "out" the rate offered toward the adapter and the rate its ``m_axis`` delivered, all in
Gb/s over the window. "Ratio" is delivered over offered bytes for every destination, and the first
problem is the first counted drop or loss, or else the first shortfall.

.. list-table::
   :header-rows: 1
   :widths: 22 10 14 14 8 12 20

   * - Case
     - In A / B
     - Out A
     - Out B
     - Ratio
     - Window
     - First problem
   * - ``uniform-mix-up``
     - 799 / 802
     - 802 / 830
     - 801 / 826
     - 1.027
     - 20,575 from 22,467
     - none
   * - ``uniform-mix-plane``
     - 802 / 800
     - 802 / 838
     - 801 / 835
     - 1.033
     - 20,590 from 22,962
     - none
   * - ``uniform-mix-spread``
     - 799 / 801
     - 802 / 842
     - 802 / 819
     - 1.030
     - 20,590 from 22,962
     - none
   * - ``uniform-200-up``
     - 680 / 680
     - 680 / 674
     - 680 / 668
     - 0.993
     - 20,575 from 22,467
     - adapter 1 delivered 0.9829 of the bytes offered toward it, 0.9837 with the bytes in transit at the window's edges
   * - ``uniform-200-plane``
     - 680 / 680
     - 680 / 676
     - 680 / 675
     - 0.996
     - 20,590 from 22,962
     - none
   * - ``uniform-200-spread``
     - 680 / 680
     - 680 / 676
     - 680 / 673
     - 0.995
     - 20,590 from 22,962
     - none
   * - ``uniform-9216-up``
     - 800 / 800
     - 800 / 840
     - 800 / 842
     - 1.038
     - 20,575 from 22,467
     - none
   * - ``uniform-9216-plane``
     - 800 / 800
     - 799 / 848
     - 799 / 844
     - 1.045
     - 20,590 from 22,962
     - none
   * - ``uniform-9216-spread``
     - 799 / 800
     - 799 / 847
     - 800 / 846
     - 1.043
     - 20,590 from 22,962
     - none
   * - ``permutation-mix-up``
     - 800 / 800
     - 800 / 834
     - 801 / 837
     - 1.038
     - 20,575 from 22,467
     - none
   * - ``permutation-mix-plane``
     - 800 / 800
     - 800 / 833
     - 800 / 836
     - 1.034
     - 20,590 from 22,962
     - none
   * - ``permutation-mix-spread``
     - 800 / 800
     - 800 / 838
     - 800 / 839
     - 1.033
     - 20,590 from 22,962
     - none
   * - ``permutation-200-up``
     - 680 / 680
     - 680 / 662
     - 680 / 680
     - 0.991
     - 20,575 from 22,467
     - adapter 0 delivered 0.9740 of the bytes offered toward it, 0.9740 with the bytes in transit at the window's edges
   * - ``permutation-200-plane``
     - 680 / 680
     - 680 / 665
     - 680 / 671
     - 0.988
     - 20,590 from 22,962
     - delivered 0.9881 of the bytes offered
   * - ``permutation-200-spread``
     - 680 / 680
     - 680 / 663
     - 680 / 665
     - 0.984
     - 20,590 from 22,962
     - delivered 0.9843 of the bytes offered
   * - ``permutation-9216-up``
     - 800 / 800
     - 800 / 836
     - 801 / 842
     - 1.035
     - 20,575 from 22,467
     - none
   * - ``permutation-9216-plane``
     - 800 / 800
     - 800 / 836
     - 799 / 833
     - 1.028
     - 20,590 from 22,962
     - none
   * - ``permutation-9216-spread``
     - 800 / 800
     - 800 / 835
     - 800 / 836
     - 1.030
     - 20,590 from 22,962
     - none
   * - ``hotspot-mix-up``
     - 801 / 800
     - 800 / 818
     - 76 / 81
     - 1.020
     - 20,575 from 22,467
     - none
   * - ``hotspot-mix-plane``
     - 802 / 798
     - 806 / 842
     - 82 / 82
     - 1.029
     - 20,590 from 22,962
     - none
   * - ``hotspot-mix-spread``
     - 799 / 800
     - 800 / 836
     - 79 / 82
     - 1.030
     - 20,590 from 22,962
     - none
   * - ``hotspot-200-up``
     - 680 / 680
     - 680 / 517
     - 70 / 70
     - 0.906
     - 20,575 from 22,467
     - delivered 0.9059 of the bytes offered
   * - ``hotspot-200-plane``
     - 680 / 680
     - 680 / 509
     - 70 / 70
     - 0.901
     - 20,590 from 22,962
     - delivered 0.9010 of the bytes offered
   * - ``hotspot-200-spread``
     - 680 / 680
     - 680 / 512
     - 70 / 70
     - 0.902
     - 20,590 from 22,962
     - delivered 0.9021 of the bytes offered
   * - ``hotspot-9216-up``
     - 800 / 799
     - 800 / 832
     - 79 / 79
     - 1.023
     - 20,575 from 22,467
     - none
   * - ``hotspot-9216-plane``
     - 800 / 799
     - 800 / 831
     - 78 / 76
     - 1.027
     - 20,590 from 22,962
     - none
   * - ``hotspot-9216-spread``
     - 800 / 800
     - 802 / 831
     - 88 / 87
     - 1.022
     - 20,590 from 22,962
     - none
   * - ``uniform-mix-oneport``
     - 799 / 800
     - 799 / 835
     - 799 / 837
     - 1.034
     - 20,592 from 13,243
     - none
   * - ``credit-16-lowflows``
     - 800 / 800
     - 803 / 770
     - 799 / 764
     - 0.983
     - 20,590 from 22,962
     - delivered 0.9830 of the bytes offered
   * - ``credit-16-wideflows``
     - 799 / 799
     - 800 / 837
     - 800 / 832
     - 1.035
     - 20,590 from 22,962
     - none
   * - ``control-64-spread``
     - 798 / 801
     - 801 / 802
     - 804 / 806
     - 1.018
     - 20,592 from 59,544
     - none
   * - ``control-256-spread``
     - 801 / 799
     - 801 / 468
     - 802 / 434
     - 0.652
     - 20,590 from 59,178
     - adapter 0 counted duplicates 14
   * - ``control-256-quiet``
     - 722 / 720
     - 718 / 755
     - 721 / 757
     - 1.029
     - 20,590 from 59,178
     - none
   * - ``control-256-wide``
     - 801 / 803
     - 800 / 822
     - 801 / 824
     - 1.020
     - 20,590 from 59,178
     - none
   * - ``onecontext-mix-up``
     - 800 / 800
     - 801 / 830
     - 800 / 827
     - 1.027
     - 20,575 from 22,467
     - none
   * - ``onecontext-mix-spread``
     - 800 / 800
     - 801 / 830
     - 800 / 828
     - 1.027
     - 20,590 from 22,962
     - none
   * - ``onecontext-200-up``
     - 680 / 680
     - 680 / 680
     - 680 / 680
     - 0.998
     - 20,575 from 22,467
     - none
   * - ``onecontext-200-spread``
     - 680 / 680
     - 680 / 659
     - 680 / 666
     - 0.981
     - 20,590 from 22,962
     - delivered 0.9806 of the bytes offered
   * - ``control-64-200-spread``
     - 680 / 680
     - 680 / 532
     - 680 / 547
     - 0.880
     - 20,592 from 59,544
     - delivered 0.8796 of the bytes offered
   * - ``control-64-plane``
     - 801 / 798
     - 801 / 784
     - 803 / 801
     - 0.999
     - 20,592 from 59,544
     - none
   * - ``control-64-200-plane``
     - 680 / 680
     - 680 / 540
     - 680 / 548
     - 0.882
     - 20,592 from 59,544
     - delivered 0.8822 of the bytes offered
   * - ``multicast-mix-up``
     - 801 / 800
     - 798 / 796
     - 800 / 790
     - 0.994
     - 20,592 from 23,081
     - adapter 1 delivered 0.9869 of the bytes offered toward it, 0.9888 with the bytes in transit at the window's edges
   * - ``multicast-200-up``
     - 680 / 680
     - 680 / 680
     - 680 / 680
     - 1.000
     - 20,592 from 23,081
     - none
   * - ``multicast-mix-fail``
     - 801 / 800
     - 802 / 807
     - 800 / 805
     - 0.998
     - 20,592 from 23,081
     - none

31 of the 44 cases meet the target, every 9,216-byte, permutation mixed, uniform mixed and
hot-spot mixed case among them, and the shaper charge with cut tokens brings the 200-byte uniform
cases to 0.993 to 0.996 overall. The cases that miss are these:

* The 200-byte hot-spot cases deliver 0.90, and 0.75 toward the hot spot A. A's ports earn 256
  bytes a cycle of credit, and 71 percent of the credits A sends are cut grants, which are limited
  to one cut token a credit, so a credit carries far less than 2,048 bytes.
* The 200-byte permutation cases deliver 0.984 to 0.991 and 0.974 to 0.978 toward A, and
  ``uniform-200-up`` 0.983 toward B. In the permutation cases A holds its links in XOFF for 29 to
  44 percent of link cycles, so the limit is on A's receive side.
* ``credit-16-lowflows`` delivers 0.983 (0.959 and 0.955 toward A and B).
* ``control-64-200-spread`` and ``control-64-200-plane`` deliver 0.880 and 0.882 with no loss. Links
  stall while they present a status cell that ``afa_esched`` cannot take yet ("200-byte packets at
  64 adapters" below). ``control-64-plane`` delivers 0.978 toward A.
* ``control-256-spread`` loses 91 packets, with 96 gap timeouts and 99 duplicates counted at the
  two RTL adapters, and delivers 0.652. Status cells that wait at the head of the links hold the
  data behind them, and the cells of one stream reach the adapter further apart than the gap
  timeout ("Loss at 256 adapters" below). This is loss in normal
  operation and a defect of the block, not a limit.
* ``hotspot-9216-plane`` and ``hotspot-9216-spread`` deliver 0.980 and 0.983 toward B,
  ``onecontext-200-spread`` 0.981 and ``multicast-mix-up`` 0.987 toward B. ``multicast-mix-fail``
  loses 6 packets with a cell on the failed link, as the specification allows.


The paragraphs below describe runs at earlier revisions, with the whole-credit rule, and are kept
for the causes they found.

No case meets the throughput target. Every adapter accepts the full offered rate on ``s_axis``, but
no adapter delivers more than 683 Gb/s on ``m_axis``, 658 to 669 Gb/s in the uniform ``up`` cases,
and 526 to 562 Gb/s with 200-byte packets offered at 680 Gb/s. In the ``up`` cases the receiving
adapter sends XOFF on 47 to 55 percent of its link cycles while its reorder store never holds
(``HOLD_CYCLES`` stays 0), and it releases 0.78 to 0.83 cells a cycle whether the cells carry 200
or 256 bytes. The limit is therefore a cell rate on the receive side, and it did not move with the
shaper rate (2,048 to 7,526), with the path skew, with the number of sources, or with 2 or 8 ports
instead of 4. The backlog builds at the sources. In the ``permutation-mix`` cases peer 3, which
sends A the full line rate, drops 1 to 6 packets at its VOQ depth limit. In ``hotspot-200-up`` A
sends no XOFF and delivers 405 Gb/s, because 200-byte packets at one a cycle need all of the 256
bytes a cycle of credit that its ports earn. With one port per adapter (``uniform-mix-oneport``) an
adapter delivers 662 to 669 Gb/s.

With four links failed, the permutation and hot-spot cases deliver within 4 percent of their ``up``
cases, but one 9,216-byte packet toward A is lost, with one duplicate counted, in
``uniform-9216-spread`` and ``hotspot-9216-spread``. The uniform ``spread`` cases count 85 and 156
gap timeouts at A with mixed and 200-byte packets, and ``uniform-mix-spread`` delivers 612 Gb/s into
A against 658 with every link up. Before the plane-capacity rows described below were added, the
same case delivered 665 Gb/s with no gap timeout (``uniform-mix-spread`` in the next section).

With four links failed in one plane, each source finds A named on two of its six links in that
plane (spraying by plane capacity in ``doc/interface.rst``). It then sends A one cell in ten through
that plane, and A's 20 working links carry equal shares. The nine ``plane`` rows above were measured
with these rows. With every plane-0 link still naming A, A received 51 to 521 Gb/s in the same
cases, with up to 3,311 gap timeouts. The permutation and hot-spot ``plane`` cases now deliver
within 2 percent of their ``up`` cases.

The uniform ``plane`` cases still deliver 523 to 656 Gb/s into A and count gap timeouts at both
adapters (23 to 346 at A, 207 to 2,288 at B). In them both RTL adapters receive less than is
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

Shortfall toward one adapter
----------------------------

The uniform and hot-spot cases with mixed packets deliver 0.986 to 0.992 of what is offered
overall but less toward one RTL adapter. To tell a window edge from a rate deficit,
``uniform-mix-up`` was run with windows of 20,000, 50,000 and 100,000 cycles after the same
warm-up, for example with ``AFA_PERF_OVERRIDE='{"window": 50000}' python3 dv/perf/run_perf.py
--out build/perf_w50 uniform-mix-up``. Each result gives the bytes owed toward the adapter at both
edges of the window, split into bytes that have not yet left their source (peer VOQs, and the
descriptor queue and ingress buffer of the other RTL adapter), bytes in the fabric, and bytes
handed to the adapter but not yet delivered (reorder store, egress buffer and packets still
arriving). The split comes from the fabric model's byte counts of the data cells it takes toward
the adapter and hands to it.

.. list-table::
   :header-rows: 1
   :widths: 12 8 10 24 24 10 12

   * - Window (cycles)
     - Toward
     - Ratio
     - Owed at start: sources / fabric / adapter (bytes)
     - Owed at end: sources / fabric / adapter (bytes)
     - Credits a cycle
     - Bytes per credit
   * - 20,575
     - A
     - 0.962
     - 139,382 / 10,768 / 141,222
     - 381,734 / 13,025 / 81,019
     - 0.125
     - 1,816
   * - 50,541
     - A
     - 0.971
     - 139,382 / 10,768 / 141,222
     - 572,003 / 17,420 / 45,294
     - 0.125
     - 1,829
   * - 100,541
     - A
     - 0.973
     - 139,382 / 10,768 / 141,222
     - 914,790 / 0 / 14,040
     - 0.125
     - 1,832
   * - 20,575
     - B
     - 0.979
     - 194,149 / 0 / 108,985
     - 332,624 / 24,398 / 48,332
     - 0.125
     - 1,845
   * - 50,541
     - B
     - 0.971
     - 194,149 / 0 / 108,985
     - 569,378 / 6,061 / 74,122
     - 0.125
     - 1,828
   * - 100,541
     - B
     - 0.974
     - 194,149 / 0 / 108,985
     - 788,805 / 27,409 / 114,263
     - 0.125
     - 1,833

The ratio stays near 0.97 as the window grows, and the backlog at the sources grows by 6 to 8
bytes a cycle, so the shortfall is a rate deficit and not a window edge. The bytes in the fabric
and in the adapter stay below 150 KB and do not grow. The backlog builds in the source VOQs,
which wait for credit. Each adapter grants 0.125 credits a cycle, the full rate of its four
shapers (2,048 credits per 65,536 cycles each), but a 2,048-byte credit carries only 1,816 to
1,845 bytes of these packets, because a flow that runs dry forfeits its idle credit and a grant
at the idle budget is cut to R − G. So at most 0.125 x 1,830 = 229 bytes a cycle (778 Gb/s) can
flow toward each adapter, against 235.3 offered, which is the 0.97 measured.

With each port's shaper at 2,200 credits per 65,536 cycles instead of 2,048
(``AFA_PERF_OVERRIDE='{"shaper_rate": 2200}' python3 dv/perf/run_perf.py --out build/perf_shaper
uniform-mix-up``), A and B grant 0.133 and 0.134 credits a cycle at 1,773 and 1,778 bytes a
credit, deliver 0.998 and 1.014 of what is offered toward them, the bytes owed stay level, and the
case passes. With credits of 2,048 bytes and these packets, the shapers must therefore earn about
1.12 times the rate offered toward a port, while the testbench sets them to the egress
interface's 256 bytes a cycle, 1.09 times the line rate.

A shortfall toward a destination that receives few packets behaves differently. In
``hotspot-9216-spread`` B is offered 84 to 88 Gb/s of 9,216-byte packets, about 54 packets in
20,000 cycles, and delivered 0.966 of them over 20,000 cycles and 0.993 over 50,000. The bytes
owed toward B grew by two packets over the shorter window and by one over the longer. Over the
shorter window the growth was in transit, in packets whose first cells had reached B, and none
was at the sources. That is a window edge, and the rule under Pass criteria counts those bytes
the same way at both edges. With it the case passes, and ``make perf
PERF_CASES=hotspot-9216-spread`` prints 0.966 ``to B`` and 1.000 ``B edge``, with 1.007 overall.
The uniform case does not pass by the same rule (0.959 ``A edge`` in ``make perf
PERF_CASES=uniform-mix-up``), because its backlog is at the sources.

Multicast
---------

The ``multicast`` cases measure the multicast rate at the top. A and B each send to their own 32
groups (see Configuration), so every multicast cell of A is copied to B and to three peers, and the
reverse. Each adapter's 256 (group, class) flows use all 64 buckets of ``MC_BUCKET``, and so all 24
links (11 or 12 flows on each of links 0 to 15 and 8 on each of links 16 to 23, as the reset value
of ``MC_BUCKET``, bucket *b* on link *b* mod 24, gives). The cells a cycle are the multicast cells
that the adapter sent on its links over the window, from the fabric model's record. Packets of 200
to 9,216 bytes at 800 Gb/s need 0.944 cells a cycle (18.9 cells for a mean packet of 4,708 bytes),
so each of links 0 to 15 is offered 0.044 cells a cycle, 0.75 of its rate of one cell in 17 cycles.

You run the cases with ``make perf PERF_CASES="multicast-mix-up multicast-mix-fail"``. The rows
for ``multicast-mix-up`` and ``multicast-mix-fail`` below were measured at this revision with
``python3 dv/perf/run_perf.py --jobs 1 multicast-mix-up`` and the same for ``multicast-mix-fail``,
each case run alone. The ``multicast-200-up`` row is from the earlier ``make perf`` run and was not
run again.

.. list-table::
   :header-rows: 1
   :widths: 20 24 14 14 12 16

   * - Case
     - Traffic
     - Multicast cells a cycle, A / B
     - Out A, B (offered / delivered)
     - Ratio
     - Copies delivered of offered
   * - ``multicast-mix-up``
     - multicast alone at 800 Gb/s from A and from B, 200 to 9,216 bytes
     - 0.933 / 0.947
     - 798 / 796, 800 / 784
     - 0.993
     - 11,368 of 11,368
   * - ``multicast-200-up``
     - as above with 200-byte packets at one a cycle
     - 1.000 / 1.000
     - 680 / 680, 680 / 680
     - 1.000
     - 223,928 of 223,928
   * - ``multicast-mix-fail``
     - multicast at 400 Gb/s and uniform unicast at 400 Gb/s from A and from B, link 9 of A
       failed 5,000 cycles into the window
     - 0.464 / 0.461
     - 802 / 799, 801 / 799
     - 0.989
     - 5,696 of 5,700

Multicast rate with long packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler moves the next packet of a class to its link's queue only while that queue has room,
so a full link queue stops every class whose next packet is bound for that link. A 9,216-byte
packet is 36 cells, and a link offered 0.75 of its rate by flows of such packets often has several
of them waiting. With 32 cells a link, the earlier ``make perf`` run gave 0.718 and 0.733 cells a
cycle, and the backlog grew in the ingress buffers until A and B counted 45 and 7 packets in
``DROP_DEPTH``. The ``isched`` unit entry ``test_isched_multicast_rate_mixed_full_size`` offers
such packets at one cell a cycle and measured 0.898 cells a cycle with 128 cells a link and 0.929
with 256. The link queues now hold 256 cells each.

In ``multicast-mix-up`` each adapter now sends what it is offered. Every copy arrives once, in
order and with every byte right, and no drop is counted. The ingress buffers held between 400 and
800 cells over the run with no growing trend, and the fabric held A's and B's links in XOFF for
3.5 and 4.6 percent of link cycles. The case still misses the 0.99 rule toward B (0.980, and 0.982
with the bytes in transit counted at both edges). The bytes owed toward B grew by 98.5 KB over
the window. Of these, 55 KB more waited at A, where bytes never count, and 43 KB more were in the
fabric and in B, where the edge rule counts only one largest packet for A. A multicast source has
a packet in progress on each of its 24 links, so that rule undercounts multicast in transit.
Over a window of 100,541 cycles (``AFA_PERF_OVERRIDE='{"window": 100000}' python3
dv/perf/run_perf.py --out build/w100 multicast-mix-up``) the case passes. A and B send 0.941 and
0.943 cells a cycle, 0.998 and 0.997 of the bytes offered toward them are delivered, and all 43,664
copies arrive. The ingress buffers held between about 400 and 900 cells throughout the window.

Link failure beside unicast
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``multicast-mix-fail`` link 9 of A fails 5,000 cycles into the window. Six packets are lost in
six streams, and every one had a cell on the failed link. Four are the copies at B and peers 2, 10
and 13 of one class-4 multicast packet of A, which had sent 24 of its 36 cells on link 9. Its other
cells were freed unsent and counted in ``ABANDONED_CELLS`` (10) and ``DROPPED_LINK_DOWN`` (2). The
other two are a unicast packet of peer 9 toward A and one of A toward peer 6. A counted one gap
timeout and B none. The slowest stream resumed 2,078 cycles after its gap timer started,
within the 2,125 allowed, and no unicast cell toward A or B spent longer than 1,166 cycles in the
fabric. The case still fails on the ratio over every destination (0.989). Toward A and B it
delivered 0.994 and 0.997 (0.996 and 0.999 with the edge rule). The same case with ``fail_during``
removed (``AFA_PERF_OVERRIDE='{"fail_during": null}'``) passes, at 0.994 overall and 0.994 and
1.006 toward A and B, with every copy delivered. The failed run therefore delivered 163 KB less over
the window (27 Gb/s), mostly toward the peers. The six lost packets account for at most
49 KB of it. At the 2,000-cycle samples after the failure, the failed run had delivered between
one packet more and 20 fewer than the run without it, with no growing trend, and it owed 18 more at
the end of the window. The ratio over every destination counts no bytes in transit at the window's
edges, so the rest is packets still on their way at the end (at their sources, in the fabric or in
the receivers), not a lower rate after the failure.

In the earlier run of this case, 36 packets were lost in 34 streams and about 26 of them had no
cell on the failed link. They were lost by the fabric model, not by the adapters. When one link of a
member failed, the model took the member's link for every multicast flow in that plane from the
position of the entering link modulo the working links, so every flow of the plane moved. Some of
them then shared a link of A with the flows of another link of B, and the cells behind them
waited up to 1,625 cycles, past the gap timeout. The specification names the flows of the failed
link as the ones that move (interface specification, Multicast cells). The model now keeps each
flow on its member link while that link is up, and spreads the flows of a failed link over the
working links left in its plane (``test_member_link_failure_moves_only_its_flows`` in
``dv/model/test_model_fabric.py``).

Backpressured and lost links
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two further limits are required by the specification (interface specification, Multicast cells),
and are kept as they are:

* A packet waiting for a link in XOFF holds back the packets behind it on that link, and the rest
  of its class once 256 cells wait for that link. A link that carries 12 of the 256 flows at the
  load of ``multicast-mix-up`` is offered 0.044 cells a cycle, so its queue fills about 5,800
  cycles after the link stops. In that case the longest wait of a ready cell in the fabric,
  sampled every 2,000 cycles, was 377 cycles toward A and 359 toward B.
* A link that takes over a bucket sends no multicast cell for ``SKEW_HOLD`` cycles (1,275 by
  default), so the cells of a moved flow still in the fabric on the old path arrive first. The
  hold covers the flows that the link already carried as well. In ``multicast-pinned``, run at
  this revision with ``python3 dv/perf/run_faults.py --jobs 1 multicast-pinned`` (the case of
  ``make perf-faults``), the flow's first cell on its new link left 1,300 cycles after the failure
  with ``SKEW_HOLD`` at its default, and the flow lost only the packet it had started on the
  failed link.

Several VOQs toward one destination
-----------------------------------

A source sends the VOQs of one (destination, class) stream in turns, with the next VOQ waiting in a
standby slot (Stream turns in ``doc/credit.rst``). The cases below were run one at a time with
``make perf PERF_CASES=<case>`` after the standby slots were added. The other tables of this guide
come from earlier runs. "C − Q toward B" is the credit that A's 16 VOQs toward B held unsent at the
end of the window.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 14 25

   * - Case
     - Out A (offered / delivered)
     - Out B (offered / delivered)
     - Ratio (to A / to B)
     - C − Q toward B (units)
     - First problem
   * - ``permutation-200-up``
     - 680 / 667
     - 680 / 680
     - 0.993 (0.981 / 0.999)
     - 0 to 152
     - A delivered 0.9806 of the bytes offered toward it
   * - ``onecontext-200-up``
     - 680 / 677
     - 680 / 680
     - 0.997 (0.996 / 1.000)
     - 140 to 396 in class 0
     - none (pass)
   * - ``onecontext-mix-up``
     - 801 / 831
     - 800 / 827
     - 1.026 (1.038 / 1.035)
     - 60 to 106 in class 0
     - peer 3 counted ``drop_depth`` 1, and that packet is not delivered
   * - ``onecontext-200-spread``
     - 680 / 659
     - 680 / 667
     - 0.981 (0.969 / 0.980)
     - 120 to 260 in class 0
     - delivered 0.9806 of the bytes offered
   * - ``onecontext-mix-spread``
     - 801 / 827
     - 800 / 831
     - 1.026 (1.032 / 1.039)
     - 13 to 151 in class 0
     - none (pass)

The ``onecontext-200-spread`` row was measured again alone at 8b86536 with
``AFA_PERF_OVERRIDE='{"diagnose": true}' python3 dv/perf/run_perf.py onecontext-200-spread``, the
script behind ``make perf``.

With every link up, B now receives from A what it is offered. Before the standby slots, A sent B
0.81 cells a cycle in ``permutation-200-up`` (B delivered 553 Gb/s) while every VOQ toward B held
560 to 1,764 units of unused credit. The ``onecontext`` cases delivered 0.68 to 0.84 when they
were last run, which was also before the reorder engine took one context at one cell a cycle. Two
cases pass. ``onecontext-mix-up`` delivers everything but the one packet that the reference peer 3
dropped at its own VOQ depth limit, a drop outside the RTL adapters.

Toward A the shortfall is on the receive side. A's traffic comes from peer 3, and in
``permutation-200-up`` A holds its links in XOFF for 34 percent of link cycles against none at B,
and the fabric holds up to 38 cells for one link of A.

The receive arbiter is the stage that limits. A 200-byte packet does not pack, so at 680 Gb/s A is
offered one data cell a cycle, the most that ``afa_rxarb`` takes. In a run at 90432bc with the
receive stage counters (``python3 dv/perf/run_perf.py permutation-200-up``), A's arbiter took a
data cell in 0.992 of the window cycles, and on average 18.9 links held a data cell that waited for
it. Behind the arbiter nothing waited for long: the reorder intake held the data output in 0.008
of the cycles, and no release, store hold or output stall was counted. A held its links in XOFF
for 43.5 percent of link cycles and delivered 0.974 of what was offered toward it, and B, with the
arbiter busy in 0.999 of the cycles, 1.000.

With links 0, 5, 10 and 15 of A failed, A sends B only 0.980 of what is offered, and the limit is
on A's sending side, not B's XOFF. The figures below are from the run at 8b86536.

* The bytes toward B that are still at A grew from 144,000 to 222,600 over the window, which is the
  whole shortfall, while those in the fabric stayed between 10,000 and 22,600 and those handed to
  B fell from 158,600 to 149,600.
* The fabric never held A's links in XOFF, and A's 20 working links carried 0.76 words a link and
  cycle (0.69 data, 0.07 control), so the links had room.
* A's four class-0 VOQs toward B held 120 to 260 units of unused credit at the window's end.
* B held its links in XOFF for 15 percent of link cycles overall. The fabric spread A's cells
  unevenly over B's links, and links 14 and 16 had a cell ready in 0.90 of the cycles and were held
  in 0.43, while links 4 and 12 had one in 0.05 and were never held. The fabric queue toward one
  link of B never passed 21 cells, and no cell waited more than 380 cycles.

A sent 0.98 cells a cycle toward its one destination, which needs 1.00 at this packet size. With
every link up it sends 1.00 (``onecontext-200-up``), so the loss of four links costs the sender
that margin. Which stage of A's sending side loses it was not measured.

Toward A the shortfall of ``onecontext-200-spread`` is also on A's receive side. A held its links
in XOFF for 31 percent of link cycles, the bytes still at peer 3 grew from 108,800 to 196,000 over
the window, and the fabric held up to 52 cells for one link of A.

One reorder context
-------------------

The ``onecontext`` cases offer permutation traffic (A to B, B to peer 2, peer 3 to A) in class 0
only, so each receiver has exactly one busy (source, class) context and each sender one busy
stream, carried by the class-0 VOQs of its four ports. They run with every link up and with links
0, 5, 10 and 15 of A failed, with mixed and with 200-byte packets. The table below is from the run
before the reorder change and the standby slots, and the figures after both are under Several VOQs
toward one destination.

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 14 8 26

   * - Case
     - Out A (offered / delivered)
     - Out B (offered / delivered)
     - Cells a cycle released by A / B
     - Ratio
     - First problem
   * - ``onecontext-mix-up``
     - 801 / 677
     - 800 / 677
     - 0.799 / 0.799
     - 0.844
     - adapter 0 counted drop_depth 33
   * - ``onecontext-mix-spread``
     - 801 / 666
     - 800 / 676
     - 0.783 / 0.797
     - 0.842
     - adapter 0 counted drop_depth 37
   * - ``onecontext-200-up``
     - 680 / 544
     - 680 / 425
     - 0.797 / 0.625
     - 0.683
     - adapter 0 counted drop_depth 6,520
   * - ``onecontext-200-spread``
     - 680 / 541
     - 680 / 425
     - 0.793 / 0.625
     - 0.682
     - adapter 0 counted drop_depth 6,523

No case meets the target. A receives peer 3's one context at 0.78 to 0.80 cells a cycle whatever the
packet size, and holds its links in XOFF for 37 to 58 percent of link cycles, so the limit of one
context is on the receive side. B, whose one context comes from A, never sends XOFF and releases
what A sends. A sends its one stream toward B at 0.80 cells a cycle with mixed packets and at 0.625
cells a cycle with 200-byte packets (one packet in 1.6 cycles, 425 Gb/s), although B grants more
credit than A uses (0.114 credits a cycle, or 233 bytes, with mixed packets, and 0.090 with 200-byte
packets). The sending side therefore had a limit of its own toward one stream. The backlog builds in the
senders' ingress buffers, which reach their VOQ depth limit and count ``DROP_DEPTH`` at A, at B and
at peer 3.

Failed links at 64 adapters
---------------------------

In ``control-64-spread`` A delivered 0.657 of what was offered toward it, with 565 gap timeouts
and 650 duplicates, and B 0.958 (``AFA_PERF_OVERRIDE='{"diagnose": true}'``). The contexts that
timed out were spread over many sources and all four classes, with at most five lost packets in
any one (source, class) context, so no single context was at fault. The cells that missed the
timeout all arrived on links of A in planes 0 and 1 (4, 8, 9, 12, 13, 16, 17, 20 and 21), and
they had been sent on every one of the sources' links 0 to 19. The fabric carried the unicast
cells toward A in a mean of 1,260 to 1,807 cycles over the plane-0 links and 857 to 1,044 over
links 9, 13, 17 and 21, against 99 to 543 over A's other links, and 35 to 680 cells on each of
those nine links took longer than the timeout. The links of B, which had none failed, carried
every cell within 752 cycles.

Most of this loss came from the reference model. No cell was sent on a link whose row did not name
its destination, and the rows follow the rule of ``doc/interface.rst``, which
``test_rows_name_each_destination_by_plane_capacity`` checks. But the reference peers did not
spread their cells for A evenly over the links that name A. A peer walked its links from a start
that moved by one each tick and put the cell for a destination on the first link whose row named
it. At 64 adapters each source has six links in a plane and A has five, so every source finds A
named on its links 0 to 19 and not on 20 to 23, and a walk that started on link 20, 21, 22 or 23
put A's cell on link 0. A peer that had one cell for A in a tick thus put it in plane 0 in 9 of 24
ticks instead of 6. A was the only adapter that could not take its cells at the offered rate, so
the extra cells waited in front of its plane-0 links, and the skew passed the gap timeout. Over
the run A's plane-0 links received 2 to 6 percent more cells than its plane-3 links (1,445
against 1,359 a link in ``control-64-200-spread``). With one row for each plane every link named
A and the walk was fair, which fits the 0.907 measured with those rows.

The reference adapter now keeps a pointer for each destination and puts the next cell on the
first link at or after it that names the destination and has a free slot, as the interface
specification requires (``test_unicast_spreads_evenly_over_named_links``).

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 14 8 10 18

   * - Case, peers
     - In A / B
     - Out A
     - Out B
     - Ratio
     - Gap timeouts at A
     - Longest fabric transit toward A (cycles)
   * - ``control-64-spread``, first-link peers
     - 798 / 801
     - 801 / 526
     - 804 / 771
     - 0.897
     - 565
     - 3,481
   * - ``control-64-spread``, even peers
     - 798 / 801
     - 801 / 719
     - 804 / 779
     - 0.968
     - 51
     - 2,145
   * - ``control-64-200-spread``, first-link peers
     - 680 / 680
     - 680 / 461
     - 680 / 580
     - 0.874
     - 4,014
     - 5,358
   * - ``control-64-200-spread``, even peers
     - 680 / 680
     - 680 / 548
     - 680 / 623
     - 0.927
     - 2,074
     - not recorded

Every row was measured with ``python3 dv/perf/run_perf.py`` on the case named, all but the last
with ``AFA_PERF_OVERRIDE='{"diagnose": true}'``, and the even-peer rows into
``build/perf_c64_fixed``.
``control-64-200-spread`` is new and offers 200-byte packets at the interface maximum. With even
peers A delivers 0.899 of what is offered toward it in ``control-64-spread`` instead of 0.657, but
the case still fails. Each link of A now receives the same number of cells (1,302 to 1,346 over
the run), yet the plane-0 links (4, 8, 12, 16 and 20) still hold cells in the fabric for a mean of
917 to 1,170 cycles against 137 to 702 on the others, and 63 to 365 cells on each of them take
longer than the gap timeout. The cells arrive evenly, and A holds those five links in XOFF for 16
to 17 percent of the window against 6 to 16 percent for its other links. That small difference is
enough, because A's working links carry data and control cells in 0.89 of their word slots (0.72
and 0.17), so a link that is held a little longer falls behind and stays behind. Why A holds its
plane-0 links longer cannot be seen from outside the RTL, and it is handed back as an RTL case.
With 200-byte packets the even peers halve the gap timeouts at A (2,074 against 4,014), and A
receives 548 of 680 Gb/s, with 2,076 packets lost toward it.

After the merge of ``main`` (5c2cbf4), which brought the reorder store's forwarding of a written
row, one ``control-64-spread`` run with ``diagnose`` lost nothing. No context timed out, no packet
was lost, and ``cells_on_unnamed_links`` was empty, so neither RTL adapter sent a unicast cell on a
link whose last two rows left its destination out. A still received only 742 of 801 Gb/s (0.927,
0.935 with the bytes in transit counted at both edges), and B 0.984. The plane-0 links no longer
stood out, and the figures below were alike on all 20 working links of A.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Per working link of A, over the window
     - 5c2cbf4
     - 8b86536
   * - Cycles with a cell ready for the link in the fabric
     - 1.00
     - 1.00
   * - Of them, held by A's XOFF
     - 0.158 to 0.175
     - 0.085 to 0.110
   * - Of them, link busy with an earlier cell
     - 0.747 to 0.765
     - 0.813 to 0.837
   * - Mean and largest fabric transit of a unicast cell (cycles)
     - 515 to 951, at most 1,640
     - 388 to 947, at most 1,403
   * - Status, credit and reachability cells received over the run
     - 1,008 to 1,035, 135 to 181, 213
     - 800 to 829, 177 to 207, 205

Every link of A had a cell waiting in the fabric for the whole window and was held by A's own XOFF
for a sixth of it, while ``afa_reorder`` never raised ``hold``. The limit is therefore the rate at
which A empties its receive FIFOs. Data and control took 0.713 and 0.168 of A's received words, so
the offered load needs about 0.94 of them. The cell assembly of each link held a whole cell in its
register until ``afa_rxarb`` took it and read no word of the next cell meanwhile, so each cycle
that a cell waited for the arbiter cost that link a word slot. The assembly now moves the cell to
an output register and reads on (Link receiver in ``doc/link.rst``).

At 8b86536, with that change, ``control-64-spread`` passes. A receives 1.002 of what is offered
toward it (1.004 with the bytes in transit counted at both edges) and B 1.001, with no loss, no gap
timeout, no duplicate and an empty stash at both window edges. The XOFF share of A's links fell
from 0.158 to 0.175 to 0.085 to 0.110 (second column above), and B held its 24 links in XOFF for
0.18 to 0.30 of the window.

At 16 adapters the change shows in ``uniform-mix-spread`` (``make perf
PERF_CASES=uniform-mix-spread``), run once on each side of it.

.. list-table::
   :header-rows: 1
   :widths: 28 18 27 27

   * - Commit
     - Ratio
     - Toward A, B (with the window edges)
     - XOFF share at A, B
   * - 5c2cbf4
     - 0.999
     - 0.979, 0.985 (0.981, 0.987)
     - 0.045, 0.042
   * - 6e1b8c2, assembly reads ahead
     - 1.005
     - 0.989, 0.988 (0.990, 0.989)
     - 0.015, 0.024

The case still fails on B, 0.011 short of the target with the window edges counted.

The run was made with ``AFA_PERF_OVERRIDE='{"diagnose": true}' python3 dv/perf/run_perf.py --out
build/diag control-64-spread``, the script behind ``make perf``.

200-byte packets at 64 adapters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``control-64-200-spread`` offers each RTL adapter 200-byte packets at 680 Gb/s, one data cell a
cycle, which is the most that ``afa_rxarb`` takes, beside about 0.86 control cells a cycle. Before
the control queues, a link whose next cell was a status that ``afa_esched`` could not take stopped
reading, so its receive FIFO filled and held the link in XOFF. On average 7.9 of A's 20 working
links waited that way, and the case delivered 0.880 (0.787 toward A). A copy with a 32-cell status
queue in front of the old single control grant delivered 0.929.

With the control cells moved to their own outputs and queues (receiving control cells in the
interface specification) the links no longer wait on a reader. The figures below are from
``python3 dv/perf/run_perf.py --jobs 1 --out build/perf_ctlq CASE``, the script behind ``make
perf``, on the branch with the control queues alone, and for the last column on a throwaway copy
with the status intake of ``afa_esched`` that takes a status every cycle merged in.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Over the window, A (B)
     - ``control-64-200-spread``
     - ``control-64-spread``
     - ``control-64-200-spread``, status intake every cycle
   * - Delivered over offered
     - 0.991
     - 1.032
     - 0.998
   * - Toward A (toward B)
     - 0.983 (0.981)
     - 1.023 (1.018)
     - 0.998 (0.995)
   * - Link cycles held by the adapter's XOFF
     - 0.070 (0.169)
     - 0.071 (0.263)
     - 0.036 (0.153)
   * - Control cells received a cycle
     - 0.86 (0.87)
     - 0.60 (0.63)
     - 1.02 (1.03)
   * - Data cells taken a cycle
     - 0.989 (0.989)
     - 0.957 (0.959)
     - 0.999 (1.000)
   * - Cycles in which the status output waited for ``afa_esched``
     - 0.376 (0.376)
     - 0.176 (0.180)
     - 0.000 (0.000)
   * - Links holding a second control cell in their assembly, mean
     - 0.09 (0.16)
     - 0.00 (0.00)
     - 0.01 (0.01)
   * - Most control cells presented in one cycle, and most links holding a second one
     - 24, 16
     - 24, 16
     - 24, 16
   * - Highest level of the status, credit and reachability queues
     - 32, 16, 14
     - 32, 4, 14
     - 32, 9 (12), 14
   * - Status cells dropped, whole run
     - 6,930 (7,126)
     - 284 (475)
     - 2,197 (2,721)
   * - Of them in the window
     - 5,032 (5,240)
     - 262 (325)
     - 158 (148)
   * - Credit cells dropped, whole run
     - 5 (13)
     - 0 (0)
     - 0 (0)
   * - Gap timeouts, lost packets
     - 0, 0
     - 0, 0
     - 0, 0

No case lost a packet or counted a gap timeout. With the control queues alone, the status intake
of ``afa_esched`` stays the limit, and the status queue drops what it cannot take, so the drops
fall in the window. With the status intake that takes a status every cycle, the status output
never waits and the remaining drops come from bursts. In that run A's first status drop came in
cycle 51,066, before the window began in cycle 59,634, and of its 2,197 drops 1,945 fell before
the window, 158 in it and 94 in the drain after it. Every drop costs only the wait for the next status of its group. The 16 links that held
a second control cell at once, and the 24 control cells presented in one cycle, are bursts in
which every link receives control cells back to back. The credit queue dropped 5 and 13 cells in
the first run only.

``control-256-spread`` (same command, branch with the control queues alone) delivered 0.904, 0.810
toward A and 0.807 toward B, against 0.652 with 91 packets lost before. Neither RTL adapter counted
a gap timeout or a duplicate, and A's and B's links were held by their own XOFF in 0.000 and 0.0004
of link cycles. The only packets missing are 5 that three low-rate peers dropped at their VOQ depth
limit (``drop_depth``), 4 of them never delivered and 1 still owed after the drain. A received 0.88
control cells a cycle and took 0.78 data cells a cycle. Its status output waited for ``afa_esched``
in 0.388 of the cycles, and the status queue dropped 5,329 cells over the run, 4,067 of them in the
window (B 6,998 and 5,342). The credit queue peaked at 6 cells (B 5) and dropped nothing, and the
reachability queue peaked at 14. Links holding a second control cell in their assembly averaged
0.32 at A and 0.96 at B, with at most 11 and 16 at once. This case was not run with the status
intake that takes a status every cycle.

Loss at 256 adapters
~~~~~~~~~~~~~~~~~~~~

``control-256-spread`` was run again at 33d9cfc with ``AFA_PERF_OVERRIDE='{"diagnose": true}'
python3 dv/perf/run_perf.py control-256-spread``. It lost the same 91 packets, with 13 gap
timeouts and 14 duplicates at A and 83 and 85 at B. Every cell of the lost packets reached its
adapter, and the cells of each lost packet arrived 1,605 to 2,326 cycles apart, against the
1,700-cycle gap timeout.

The cells were late because they waited in the fabric behind the adapter's own XOFF. Each adapter
received 0.83 control cells a cycle, most of them status cells, and ``afa_esched`` took them more
slowly than they came. On average 9.5 of A's 20 links and 13.4 of B's 24 presented a status cell
that waited for the status output, and the data cells behind it in the link waited with it. A held
its links in XOFF for 38 percent of link cycles and B for 48 percent, and the arbiter took 0.57 data
cells a cycle. The fabric queue of one link grew to 547 cells, and the unicast cells toward A spent
a mean of 3,848 to 4,731 cycles in the fabric, depending on the link. Of the 1,314 to 1,388 cells on
each link, 950 to 1,055 took longer than the gap timeout. Status cells are not held back by credit,
so the queues kept growing while the load lasted. The queues did not grow alike, so the links of one
stream drifted apart by more than the gap timeout.

The same case was run the same way on a copy of the design in which ``afa_rxarb`` takes control
cells from the links into status, credit and reachability queues of their own and drops a control
cell that finds its queue full. The data of a link then never waits behind a control cell. Neither
adapter counted a gap timeout or a duplicate, neither held its links in XOFF for more than 0.04
percent of link cycles, and the unicast cells spent a mean of 128 to 226 cycles in the fabric toward
A (826 at most) and 66 to 100 toward B. A dropped 5,329 status cells and B 6,998. The case still
missed the throughput target (0.904, 0.810 toward A), and the reference peers dropped 5 packets at
their VOQ depth limit.

On a copy whose ``afa_esched`` takes a status cell in every cycle beside its grants, but whose links
still hold control cells in their data path, the case lost no packet either, with no gap timeout or
duplicate, and delivered 0.924 (0.870 toward A). The margin was small. On average 3.0 of A's links
still presented a status cell that waited for the single control grant of ``afa_rxarb``, A held
its links in XOFF for 8.5 percent of link cycles and B for 24 percent, and unicast cells spent up
to 2,216 cycles in the fabric toward A, 1,069 of them longer than the gap timeout. Only the
control queues keep the data of a link from waiting behind its control cells.

The top test ``data_behind_status_load`` showed the loss at the reduced size before the control
queues and passes with them (see the verification guide). A rule that stops the gap timer while the adapter holds a link in XOFF was
tried and not adopted. On a copy of the design whose reorder time base stood still in every cycle
in which a link FIFO was at its XOFF level, that test still lost 29 packets, with 19 gap timeouts
and 29 duplicates at A, against 153 packets and 118 gap timeouts without the rule. The backlog that
builds in the fabric while the links are held drains afterwards at the link rate with no XOFF, so
the late cells still arrive past the timeout. With the control queues no measured cell waited near
the gap timeout. At 256 adapters some link of A is in XOFF in nearly every cycle under load, so the
rule would also hold back the recovery from a failed link for as long as the load lasts.

Control load and credit granularity
-----------------------------------

The control share is the fraction of link word slots that carry status, credit and reachability
cells (header and payload words), averaged over A's working links and the window. Every control
cell is five words, so A, with 20 working links, receives one control cell a cycle at a share of
0.25, which is the most ``afa_rxarb`` takes. Design review row B4 asks for the share at 16 and at
256 adapters with 4 links down, and puts the throughput target at 16 adapters.

At 256 adapters ``control-256-spread`` offers 0.9 of line rate among the first 16 adapters, and 240
further peers exchange 200-byte packets with A and B at 1/2,400 of line rate each way, so that A
and B keep status and credit state for every peer. Two causes bear on its low output: the receive
limit described above, and the grant rule of the credit protocol. Each port's shaper earns one
32-unit (2,048-byte) credit at a time, and every grant spends one, although a flow that asks for one
200-byte packet needs only 4 units. Once the idle budget is full, a grant raises G only to R, so a
200-byte packet can take a whole 2,048-byte credit. The cases below separate the two. Every row
has links 0, 5, 10 and 15 of A down and a window of at least 20,000 cycles, and was measured with
``make perf PERF_CASES=...`` on one commit, before the plane-capacity rows were added. A's shaper
earns 0.125 credits a cycle in every row.

.. list-table::
   :header-rows: 1
   :widths: 22 28 12 10 10 9 9

   * - Case
     - Low-rate traffic to and from A and B
     - Out A (offered / delivered)
     - Credits a cycle granted by A
     - Bytes per credit
     - Control share received by A
     - XOFF at A
   * - ``uniform-mix-spread``
     - 16 adapters, none
     - 801 / 665
     - 0.125
     - 1,572
     - 0.105
     - 0.32
   * - ``credit-16-lowflows``
     - 16 adapters, 0.1 of line rate as 200-byte packets over 224 flows (classes 4 to 7)
     - 800 / 471
     - 0.125
     - 1,109
     - 0.105
     - 0.001
   * - ``credit-16-wideflows``
     - as above, as 2,048-byte packets
     - 798 / 670
     - 0.122
     - 1,611
     - 0.103
     - 0.32
   * - ``control-256-quiet``
     - 256 adapters, the 240 low-rate peers silent (0.9 of line rate offered)
     - 723 / 674
     - 0.111
     - 1,783
     - 0.076
     - 0.35
   * - ``control-256-wide``
     - 256 adapters, 240 peers, 2,048-byte packets at the same byte rate
     - 799 / 639
     - 0.115
     - 1,642
     - 0.115
     - 0.34
   * - ``control-256-spread``
     - 256 adapters, 240 peers, 200-byte packets
     - 802 / 204
     - 0.125
     - 479
     - 0.239
     - 0.46

Credit granularity is the main cause. With 224 low-rate flows of 200-byte packets, A grants at its
shaper's full rate at 16 adapters as well as at 256, while its links are almost never in XOFF, and
it gets 1,109 bytes out of each 2,048-byte credit. A also grants at the full rate in
``uniform-mix-spread``, but there the receive limit binds instead: its links are in XOFF for a third
of the cycles, and a shaper 3.7 times faster did not change its output. The same bytes in 2,048-byte
packets, or no low-rate traffic at all, bring the output back to the receive limit, at 16 adapters
and at 256. Control load alone costs little: with the low-rate peers silent, 256 adapters deliver
what 16 do. With 200-byte low-rate packets at 256 adapters, control cells take 0.239 of A's received
words, about 0.95 control cells a cycle against ``afa_rxarb``'s one, and A's links are in XOFF for
46 percent of cycles while only 0.26 data cells a cycle are released.

At 64 adapters (``control-64-spread``, same commit, uniform traffic among all 64 at full load)
control cells take 0.219 of A's sent and 0.185 of its received words, and A and B deliver 546 and
590 Gb/s of 805 offered.

At 64 and 256 adapters the tables take about 50,000 cycles to write, longer than ``AGE_OUT``.
Because no destination ages before ``STATUS.running`` rises, bring-up flushes nothing. In
``control-64-spread`` at revision 463beeb, run with a 3,000-cycle window (``python3
dv/perf/run_perf.py --jobs 1 --window 3000 control-64-spread``), the tables took 48,942 cycles and
neither adapter counted a flush, where about 650 empty VOQs of each adapter were flushed before.
That run still fails on 5 duplicates at A and 5 packets owed after the drain. In
``control-256-quiet``, run the same way, the tables took 48,573 cycles, no flush was counted, and
nothing was lost or dropped. Its 3,437-cycle window is too short to measure the throughput target.

The larger cases also count what the 16-adapter ones do not. In ``control-64-spread`` B counts 41
gap timeouts and 63 duplicates, and 9 packets are lost. In ``control-256-spread`` A counts 14 gap
timeouts and 18 duplicates, and the peers drop packets at their VOQ depth limit because A's credits
run out. In ``control-256-wide`` A counts 31 duplicates and B 2, with no gap timeout, and 27 packets
are never delivered. Where links are in XOFF, statuses reach A late, and the resend rule then sends
credits again in loss-free runs (1,827 resends in the window of ``control-256-quiet``, 5,052 in
``credit-16-wideflows``, and none in ``credit-16-lowflows``, whose links are free).

With the plane-capacity rows (Results), both larger spread cases lose far more at A: 3,009 gap
timeouts and 301 Gb/s delivered in ``control-64-spread``, and 3,950 gap timeouts and 75 Gb/s in
``control-256-spread``, against none and 546 Gb/s, and 14 and 204 Gb/s, before. The same run gave
394 Gb/s with 1,515 gap timeouts in ``control-256-quiet`` and 305 Gb/s with 2,694 in
``control-256-wide``, so the separation above holds only for the earlier commit. Much of that loss
came from the reference peers' choice of link, which put more of A's cells in plane 0 than an
even spread over the links that name A, as described under Failed links at 64 adapters.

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

After the contexts of ``afa_reorder`` were split over two engine slices, one ``make perf-faults``
run gave the figures below. The sections that follow describe the run before that change.

.. list-table::
   :header-rows: 1
   :widths: 24 14 18 14 30

   * - Case
     - Exclusion (cycles)
     - Slowest resume (cycles)
     - Bound (cycles)
     - Verdict
   * - ``link-pcs``
     - 0
     - 1,943
     - 2,125
     - pass
   * - ``link-lost-words``
     - 0
     - 1,935
     - 2,125
     - pass
   * - ``link-corrupt``
     - 0
     - 2,032
     - 2,125
     - pass
   * - ``link-pcs-light`` (0.6 load)
     - 0
     - 1,894
     - 2,125
     - pass
   * - ``link-lost-words-light`` and ``link-corrupt-light``
     - 0
     - no stream lost a cell
     - 2,125
     - pass
   * - ``multicast-pinned``
     - no cell on the failed link
     - first cell on the new link 1,293 cycles after the failure (``SKEW_HOLD`` 1,275)
     -
     - pass

The ``link-pcs``, ``link-corrupt``, ``link-pcs-light`` and ``multicast-pinned`` rows were measured
later, one case at a time by ``python3 dv/perf/run_faults.py`` (the script behind ``make
perf-faults``) at b296e37 and b3082b3, the link cases with every stream opened before the load
(Resume after a pcs_ok failure). ``link-pcs`` and
``link-pcs-light`` lost 3 packets in 3 streams, and ``link-corrupt`` 4 in 4 streams with 4 gap
timeouts at A. Before that, ``link-corrupt`` gave 2,116 cycles and an exclusion of 2 cycles after a
fix to the link's cell assembly. Before the fix, the case missed the bound
at 2,355 cycles and lost 18 packets in 16 streams. When the receiver dropped a corrupt cell while
the assembly held the header of an earlier good cell, the assembly took that header without
keeping its length, so it framed the following words wrongly. Every cell that reached link 9 of A
in the next 600 cycles was lost, although each passed its CRC checks, and 20 contexts of A timed
out together. With the fix, 4 packets in 4 streams were lost, A counted one gap timeout, and the
slowest stream resumed 9 cycles inside the bound.

Every lost packet had a cell on the failed link. The control-loss runs lost -5,120 (status lost),
1,024 (credit lost), -5,120 (status corrupted) and -2,048 bytes (credit corrupted) against 28,336
allowed, beside a loss-free rate of 66.67 bytes a cycle.

``make test`` runs ``link-pcs`` and ``link-pcs-light`` (``dv/perf/test_fault_full.py``).

Resume after a pcs_ok failure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``link-pcs`` passed at c31ad86 and failed after the merges that followed it. The case was run with
``python3 dv/perf/run_faults.py link-pcs`` (the script behind ``make perf-faults``) on copies of the
source tree at earlier commits or with one change taken out. The delivery latency is the median
number of cycles from a packet's last cell on a link of an RTL adapter to its output, over the
whole run.

.. list-table::
   :header-rows: 1
   :widths: 46 14 14 13 13

   * - Source tree
     - Slowest resume
     - Streams that lost packets
     - Delivery latency
     - Verdict
   * - c31ad86
     - 1,980
     - 2
     - 234
     - pass
   * - 3649fde, before the early staging and reorder changes
     - 1,980
     - 2
     - 234
     - pass
   * - 939b382, after the early staging and reorder merges
     - 2,158
     - 4
     - 241
     - fail
   * - 5c2cbf4, the merge of ``main`` before the change below
     - 2,266
     - 6
     - 363
     - fail
   * - 5c2cbf4 without the early staging change (3b5e7a0)
     - 2,267
     - 6
     - 360
     - fail
   * - 5c2cbf4 with the reference peers' earlier link choice (7eabd2c, 7faca64 taken out)
     - 2,212
     - 6
     - 307
     - fail
   * - 6e1b8c2, link assembly reads ahead
     - 2,225
     - 8
     - 349
     - fail

The timing and RAM changes merged up to 3649fde leave every figure as it was. The figure moved
in two steps. The first, to 2,158 at 939b382, came with the forwarded admission
count of ``afa_ibuf``, the late tail copy of ``afa_esched_list`` (5dbfdf2, 1c19d7d), early staging
and the reorder engine, and left the delivery latency nearly as it was. The second, to 2,266 at
5c2cbf4, raised the delivery latency from 241 to 363 cycles. It comes from 013b307, which raised
the ``SKEW_HOLD`` default from 850 to 1,275 cycles. At 8b86536, with ``SKEW_HOLD`` written to
850 at both RTL adapters and in the reference peers, the case gave a delivery latency of 238
cycles and a slowest resume of 1,984 (pass). With 1,275 written the same way it gave 321 and
2,209 (fail).

Each reorder context holds its first cells for ``SKEW_HOLD`` after the traffic starts, and then
releases them together. At 0.8 load with these packet sizes ``m_axis`` has only about 30 percent
more room than the offered rate, so the egress needs over 5,000 cycles to drain the cells held at
the start. The failure came 3,000 cycles after the start, while that backlog still delayed every
packet. A packet behind a gap leaves when its gap timer in ``afa_reorder`` expires and then waits
behind the same backlog, so the backlog adds to the gap timeout. The table gives the median
latency of the packets by the arrival of their last cell, from the log of each run.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Last cell arrived, cycles from the failure
     - Load from reset (``SKEW_HOLD`` 1,275)
     - Every stream opened first
   * - -3,000 to -2,000
     - 1,447
     - 103
   * - -2,000 to -1,000
     - 1,217
     - 151
   * - -1,000 to 0
     - 622
     - 139
   * - 0 to 1,000
     - 430
     - 138
   * - 1,000 to 2,000
     - 323
     - 135
   * - 2,000 to 3,000
     - 188
     - 147
   * - 3,000 to 4,000
     - 146
     - 123

A link case therefore opens every (source, destination, class) stream with one 300-byte packet and
waits until all of them are delivered before its load starts, so that the failure comes under
steady load. The start hold is a one-time event after reset, and the resume target applies to a
failure under load. To repeat the earlier procedure, set ``AFA_FAULT_OVERRIDE='{"open_first":
false}'``. At b296e37 ``link-pcs`` then passes with a slowest resume of 1,943 cycles against 2,125.
Three streams lost one packet each, and the delivery latency of the load was 124 cycles (99th
percentile 271). The streams toward A still resume about 200 cycles later than those toward the
reference peers, because ``afa_reorder`` starts a gap timer when the held cell reaches the reorder
engine, after the receive FIFO and the arbiter, while a reference peer starts it when the cell
reaches its link.

Link faults
~~~~~~~~~~~

In a link case every adapter offers uniform traffic of 200 to 9,216 bytes at 0.8 of 800 Gb/s (at
0.6 in the ``-light`` cases). After 3,000 cycles one link of A or B fails. The cases of the table
below started their load from reset, before every stream was opened first. A failure of the line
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

Ingress latency at full size
----------------------------

The ``ingress_latency`` entry of ``dv/perf/test_perf.py`` measures the ingress latency target on
the full-size build. You run it with ``python3 -m pytest -q dv/perf/test_perf.py -k
ingress_latency``. Four adapters are configured with their VOQ groups at the end of the group
range, so that the measured VOQs sit in the last blocks that ``afa_isched`` visits. Uniform traffic
at 0.8 of line rate runs on classes 0 to 3 throughout, and each measured VOQ is on a class of its
own, empty and holding credit. The latency runs from the first accepted beat of a 600-byte packet
to its header on a link.

At the reset ``IDLE_BUDGET`` (4,608 units) the measured VOQs often hold no credit, which is what
the idle budget rule of the credit protocol gives. Under this load most of the 32 loaded flows
toward a peer are empty between packets and keep the idle credit of their last grant, each charged
up to 31 + 144 units. In one run the first peer charged 4,431 units to 28 such flows, so the grant
that answered the warm-up packet was cut to the request and the VOQ held nothing. The test
therefore writes ``IDLE_BUDGET`` at every adapter so that every flow from another adapter can hold
its largest idle credit at once, 96 flows of 175 units (16,800 units, 1,050 KiB), which fits in the
egress buffer above its reserve. If you need idle starts toward a destination that many flows
share, size its budget the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - VOQ (group)
     - Destination, port, class
     - Credit before the packet
     - Latency (cycles)
   * - 1,988 (248)
     - 2, 0, 4
     - 16 units
     - 31
   * - 2,013 (251)
     - 2, 3, 5
     - 16 units
     - 34
   * - 2,030 (253)
     - 3, 1, 6
     - 16 units
     - 26
   * - 2,047 (255)
     - 3, 3, 7
     - 16 units
     - 26

Every figure is within the 48-cycle target, so no change was made to the start pipeline. An
earlier run at the reset budget, in which the grants happened not to be cut, gave 26 to 27 cycles
in every group. Where the 5 and 7 extra cycles of the first two VOQs go was not measured. The
eligibility hint of a group is refreshed only every 16 cycles, but it changes only when a
destination becomes reachable or ages out, so it adds nothing for a destination that has been
reachable for a while. The same measurement with 16 adapters of 16 ports each, with the groups in
their usual places, gave 26 cycles in groups 32, 135 and 255 on revision 2a84dd7, whose start
pipeline is the same.

Egress latency at full size
---------------------------

The ``egress_latency_full`` entry of ``dv/perf/test_perf.py`` measures the egress latency target
on the full-size build. You run it with ``python3 -m pytest -q dv/perf/test_perf.py -k
egress_latency_full`` (about 79,000 cycles, under 3 minutes). A is configured
in a system of two adapters and sends packets to itself, while B stays idle. The fabric model is
replaced by one that returns every cell A sends, data, status and credit alike, on the link it
left on, 30 cycles after the link adapter hands it over. The fabric therefore adds no skew, and
the credit cells reach A between the data cells as A sends them. ``m_axis_tready`` is always high.

One packet of each class is sent first and is not timed, because a new context holds its first
arrivals for ``SKEW_HOLD``. Then eight runs of 24 packets follow, seeded ``egress-loop-ash``,
``-beech``, ``-cherry``, ``-damson``, ``-elder``, ``-fig``, ``-guelder`` and ``-hawthorn``. Each
packet is 7,168 to 9,216 bytes long, takes the next port in turn and a random class, and is sent
0 to 100 cycles after the one before it has been delivered. Its latency runs from the cycle in
which the last word of its last cell to arrive is on a receive link (``rx_ends`` of the link
adapter) to the cycle of its first output beat, and must be at most 40 cycles. Every packet must
also be delivered in order with every byte checked, and every data cell must come back on its
link.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Run
     - Round-robin data lane
     - Oldest-first, another initial state
     - Oldest-first, testbench seed
     - Flow lookup ahead, testbench seed
   * - ``egress-loop-ash``
     - 47
     - 38
     - 27
     - 39
   * - ``egress-loop-beech``
     - 33
     - 40
     - 27
     - 39
   * - ``egress-loop-cherry``
     - 34
     - 40
     - 39
     - 30
   * - ``egress-loop-damson``
     - 50
     - 34
     - 29
     - 43
   * - ``egress-loop-elder``
     - 31
     - 34
     - 35
     - 27
   * - ``egress-loop-fig``
     - 33
     - 34
     - 27
     - 33
   * - ``egress-loop-guelder``
     - 28
     - 39
     - 40
     - 30
   * - ``egress-loop-hawthorn``
     - 41
     - 41
     - 27
     - 39

The table gives the worst latency of each run in cycles. With the round-robin data lane of
``afa_rxarb``, three packets in three of the eight runs missed the target. Every packet that
missed had a data cell that ended on its link a few cycles after a later cell of the same packet,
because A sent it late behind a credit or data cell, and the round robin then made that cell wait
while every newly arriving cell ahead of the pointer was taken first. The data lane now takes the
cell that has waited longest (``doc/link.rst``). The last column is the build with the egress
admission by flow credit, which looks up the flow of a start while its cell arrives
(``doc/egress.rst``, Admission by flow credit). The median of every run is 27 cycles, and one
packet of ``egress-loop-damson`` takes 43, so the entry is a strict expected failure. A build with
the check tied off gives the same figures. That packet's last cells ended 5 to 7 cycles late on
their own links, behind other data cells and a credit cell, and the remaining cycles come after
the arbiter, in the release of the cells that the reorder engine held behind the late cells.

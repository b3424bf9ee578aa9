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
     - 803 / 620
     - 797 / 627
     - 0.875
     - short of 0.99
   * - ``uniform-mix-plane``
     - 800 / 801
     - 797 / 58
     - 799 / 304
     - 0.547
     - 3,319 gap timeouts at A
   * - ``uniform-mix-spread``
     - 800 / 802
     - 800 / 633
     - 800 / 623
     - 0.874
     - 5 gap timeouts at B
   * - ``uniform-200-up``
     - 680 / 680
     - 680 / 498
     - 680 / 501
     - 0.801
     - 13 gap timeouts at A
   * - ``uniform-200-plane``
     - 680 / 680
     - 680 / 349
     - 680 / 288
     - 0.653
     - 3,214 gap timeouts at A
   * - ``uniform-200-spread``
     - 680 / 680
     - 680 / 500
     - 680 / 503
     - 0.803
     - 1 gap timeouts at B
   * - ``uniform-9216-up``
     - 801 / 800
     - 802 / 634
     - 801 / 635
     - 0.856
     - short of 0.99
   * - ``uniform-9216-plane``
     - 801 / 801
     - 796 / 51
     - 798 / 261
     - 0.540
     - 3,131 gap timeouts at A
   * - ``uniform-9216-spread``
     - 800 / 801
     - 802 / 629
     - 798 / 635
     - 0.863
     - short of 0.99
   * - ``permutation-mix-up``
     - 800 / 800
     - 800 / 638
     - 800 / 618
     - 0.705
     - short of 0.99
   * - ``permutation-mix-plane``
     - 800 / 800
     - 801 / 495
     - 800 / 599
     - 0.706
     - 332 gap timeouts at A
   * - ``permutation-mix-spread``
     - 800 / 800
     - 800 / 634
     - 800 / 628
     - 0.715
     - short of 0.99
   * - ``permutation-200-up``
     - 680 / 680
     - 680 / 496
     - 680 / 496
     - 0.653
     - short of 0.99
   * - ``permutation-200-plane``
     - 680 / 680
     - 680 / 487
     - 680 / 489
     - 0.691
     - 211 gap timeouts at A
   * - ``permutation-200-spread``
     - 680 / 680
     - 680 / 506
     - 680 / 496
     - 0.682
     - short of 0.99
   * - ``permutation-9216-up``
     - 800 / 800
     - 801 / 648
     - 799 / 629
     - 0.706
     - short of 0.99
   * - ``permutation-9216-plane``
     - 800 / 800
     - 799 / 445
     - 801 / 621
     - 0.631
     - 626 gap timeouts at A
   * - ``permutation-9216-spread``
     - 800 / 800
     - 799 / 656
     - 799 / 645
     - 0.754
     - short of 0.99
   * - ``hotspot-mix-up``
     - 797 / 798
     - 804 / 614
     - 76 / 75
     - 0.900
     - short of 0.99
   * - ``hotspot-mix-plane``
     - 800 / 799
     - 798 / 63
     - 82 / 76
     - 0.608
     - 2,821 gap timeouts at A
   * - ``hotspot-mix-spread``
     - 800 / 798
     - 803 / 620
     - 78 / 80
     - 0.900
     - short of 0.99
   * - ``hotspot-200-up``
     - 680 / 680
     - 680 / 404
     - 70 / 69
     - 0.838
     - short of 0.99
   * - ``hotspot-200-plane``
     - 680 / 680
     - 680 / 316
     - 70 / 69
     - 0.783
     - 2,697 gap timeouts at A
   * - ``hotspot-200-spread``
     - 680 / 680
     - 680 / 403
     - 70 / 70
     - 0.838
     - short of 0.99
   * - ``hotspot-9216-up``
     - 801 / 800
     - 802 / 626
     - 80 / 77
     - 0.896
     - short of 0.99
   * - ``hotspot-9216-plane``
     - 799 / 802
     - 796 / 54
     - 76 / 71
     - 0.549
     - 2,498 gap timeouts at A
   * - ``hotspot-9216-spread``
     - 801 / 798
     - 799 / 614
     - 90 / 79
     - 0.885
     - short of 0.99
   * - ``uniform-mix-oneport``
     - 800 / 799
     - 804 / 142
     - 801 / 149
     - 0.361
     - 61 gap timeouts at A

No case meets the throughput target. Every adapter accepts the full offered rate on ``s_axis``,
but no adapter delivers more than 656 Gb/s on ``m_axis``, and at most 506 Gb/s with 200-byte
packets. In the ``up`` cases the receiving adapter sends XOFF on 49 to 65 percent of its link
cycles, while its reorder store never holds (``HOLD_CYCLES`` stays 0) and its egress buffer keeps
about 300 cells. It releases 0.72 to 0.76 cells a cycle whether the cells carry 200 or 256 bytes,
so the limit is a cell rate. It lies between the link receive FIFOs and the egress buffer write, and
it does not move with the shaper rate (2,048 to 7,526), with the path skew (every path 40 cycles
without jitter), with the number of sources, with 2 or 8 ports instead of 4, or with a system of 32
or 64 adapters. The backlog builds in the sender's ingress buffer and in the fabric model, where
some cells wait past the gap timeout (``uniform-9216-up``). In ``hotspot-200-up`` A sends no XOFF
and delivers 404 Gb/s, because 200-byte packets at one a cycle need all of the 256 bytes a cycle of
credit that its ports earn.

With one port per adapter (``uniform-mix-oneport``) an adapter delivers only 142 to 149 Gb/s, with
XOFF on 82 percent of link cycles.

With four links failed in one plane, each source still sends a quarter of its cells for A through
that plane, where A keeps two of its six links. The cells queue in the fabric past the gap timeout,
and A's output falls to 51 to 63 Gb/s in the uniform and hot-spot cases with mixed or 9,216-byte
packets and to 316 to 495 Gb/s in the others, with up to 3,319 gap timeouts. Four failures spread over the planes cost nothing beyond
the shortfall above.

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
     - 0.107
     - 0.104
     - 20,267 from 19,052
   * - ``control-64-spread``, 64 adapters
     - 0.198
     - 0.169
     - 20,268 from 55,636
   * - ``control-256-spread``, 256 adapters
     - 0.087
     - 0.205
     - 20,267 from 55,268

In every row links 0, 5, 10 and 15 of A are down and the data traffic is uniform with 200 to 9,216
bytes at 800 Gb/s between the adapters of the system. At 256 adapters 0.9 of line rate is offered
among the first 16, and 240 further peers exchange 200-byte packets with A and B at 1/2,400 of line
rate each way, so that A and B keep status and credit state for every peer. At 64 adapters A's 20
working links also carry 0.748 of their word slots as data words, so they are busy in 95 percent of
cycles while A delivers 566 Gb/s.

The 256-adapter figure was taken while A and B delivered only 234 and 236 Gb/s. Each of the 240
low-rate flows needs 4 credit units for a 200-byte packet, but every grant spends one of the port's
earned credits, and together they take nearly all of them, so the peers' VOQs toward A and B wait
for credit. With the low-rate peers silent (``AFA_PERF_OVERRIDE='{"low_rate": 1e-7}'``, a
4,269-cycle window) A delivers 621 Gb/s and control cells take 0.048 of the sent and 0.055 of the
received link words.

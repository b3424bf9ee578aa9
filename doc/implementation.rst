Implementation on ASAP7
=======================

Aedicule-FA is implemented with the stock OpenROAD flow scripts (ORFS) on the ASAP7 PDK. The core
clock ``clk`` runs at 425 MHz (2,353 ps) and the APB clock ``pclk`` at 100 MHz. One flow
configuration, ``syn/config.mk``, and one constraint file, ``syn/constraint.sdc``, serve every
build: the whole top or a single unit, at the reduced size (``SIZE_SMALL``, 8 links), at the
layout size (``SIZE_LAYOUT``, 2 links) or at full size. You need ORFS with its tools installed and
``FLOW_HOME`` pointing to its ``flow`` folder.

Flow configuration
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - Platform
     - ``asap7``, RVT cells
   * - Top
     - ``afa_top``, or ``afa_<unit>`` when ``AFA_UNIT`` is set
   * - Size
     - ``VERILOG_TOP_PARAMS = SZ afa_pkg::SIZE_SMALL``, or ``SIZE_LAYOUT`` and ``SIZE_FULL`` with
       ``AFA_SIZE=LAYOUT`` and ``AFA_SIZE=FULL``
   * - Front end
     - ``SYNTH_HDL_FRONTEND = slang``, sources from ``rtl/afa_top.f``
   * - Synthesis options
     - ``SYNTH_ARGS = -noabc -nofsm``, empty ``ADDER_MAP_FILE``, ``SYNTH_MEMORY_MAX_BITS = 16384``
   * - Hierarchy
     - ``SYNTH_HIERARCHICAL = 1`` with ``SYNTH_MINIMUM_KEEP_SIZE = 20000`` for the whole top and
       for the units in ``AFA_HIER_UNITS`` (``afa_isched`` and ``afa_esched``), flat for any other
       unit alone unless ``AFA_HIER=1``
   * - Memory macros
     - ``fakeram7_256x256``, ``fakeram7_2048x39``, ``fakeram7_256x32`` and ``fakeregfile_128x64``
       in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, ``GDS_ALLOW_EMPTY = fake.*``
   * - Corners
     - ``CORNER = WC``, ``CORNERS = WC BC``, each corner's library list including the macros
   * - Floorplan
     - ``CORE_UTILIZATION = 40`` (10 for a unit alone), ``PLACE_DENSITY = 0.55``,
       ``MACRO_PLACE_HALO = 2 2``

The RAM wrappers in ``rtl/lib`` map every array above 4,096 bits onto the four macros when
``SYNTHESIS`` is defined, so the flow meets no larger array. They also map an array of at least
64 words and 1,024 bits, because a 128 x 64 register file (281 um2) is then far smaller than the
flops, write enables and read mux of the same array. At full size this moves the 16 timer lanes of
``afa_reorder`` (128 x 23 bits each) into register files, and at the reduced size most of the queue
tables. Smaller arrays stay in flops. A single-port array whose depth is a multiple of 2,048 goes
on 2048 x 39 tiles even when it is wide, because they store as many bits per area as 256 x 256 and
leave the read mux an eighth of the macro rows to select from. A wide single-port array deeper
than 2,048 rows but not a multiple of it is split, the multiple on 2048 x 39 tiles and the rest on
256 x 256 (the data banks of ``afa_ebuf``, 3,072 rows).

A macro's output is undefined after a cycle without a read and changes on a single-port write, while
several units use the word read in later cycles. The macro form of each wrapper therefore keeps the
last word read in a register and returns it in every cycle that does not follow a read, as the
behavioural model does. Unit and top-level tests simulate the behavioural model, and
``dv/unit/lib`` simulates both forms of the wrappers against a reference model at every size the
design uses (``dv/README.rst``).

No view of the register file says what a read returns when it meets a write of the same row, so
``afa_ram_1r1w`` takes a ``COLLISION`` parameter that states it for each instance. The rule holds in
both forms of the wrapper.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``COLLISION``
     - Read beside a write of the same address
   * - ``NONE``
     - must not happen. The default.
   * - ``WRITE_FIRST``
     - returns the word written, and ``rdata`` holds it until the next read. The macro form
       registers the written word in place of the macro output.
   * - ``DISCARD``
     - returns an undefined word, which the caller must not use. In simulation the behavioural form
       returns the old word inverted, so a test fails if the word is used.

The checker ``afa_ram_1r1w_check`` is bound to every wrapper and fails on a read beside a write of
the same address under ``NONE``. It skips the first clock edge, because the wrapper has no reset.
The admission counts of ``afa_ibuf_enq`` and ``afa_ibuf_deq``, the pick copy of the list tails and
the link RAM of ``afa_esched_list``, the round-trip estimates of ``afa_esched_trip``, the link RAM
of ``afa_ebuf_queue``, the row RAMs of ``afa_reorder_store`` and the timer lanes of
``afa_reorder_timer`` use ``WRITE_FIRST``.
Tables whose callers bypass the RAM with the word of their own pipeline use ``DISCARD``.

Three settings differ from the ORFS defaults:

- FSM extraction is skipped (``-nofsm``). On the flattened reduced top it ran for over 30 minutes
  without finishing. The state machines keep the encoding written in the RTL. The first pass of a
  hierarchical synthesis does not take ``SYNTH_ARGS``, so ``syn/no_fsm.tcl`` marks every wire
  ``fsm_encoding = "none"`` for the top instead.
- The memory limit is raised to 16,384 bits because Yosys turns the constant shift table of
  ``afa_pkt_in_crc`` (16 entries of 1,024 bits) into a ROM, which is then mapped to logic. Real RAMs
  still go through the wrappers.
- The whole top is synthesized hierarchically, and so are ``afa_isched`` and ``afa_esched`` alone.
  Flattened, the reduced top was still in ABC after 40 minutes, and so were the full-size
  ``afa_isched`` after 100 minutes and ``afa_esched`` after 66. With ``SYNTH_HIERARCHICAL`` Yosys keeps every module estimated above 20,000 NAND2
  equivalents as its own module (each unit and the larger blocks inside it), so ABC maps one module
  at a time, and smaller modules are flattened into their parent. No optimization crosses a kept
  boundary.

A unit built alone keeps its SystemVerilog interface ports. The flow passes
``--allow-toplevel-iface-ports`` to slang, which flattens them into ports named like
``qevt.valid``.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Clock
     - Period
     - Ports
   * - ``clk``
     - 2,353 ps
     - every port that is not an APB port
   * - ``pclk``
     - 10,000 ps
     - ``presetn``, ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pready``, ``prdata``, ``pslverr``

Every input is budgeted 20% of its clock period outside the block (5% for hold), and every output
20% (0 for hold). The APB inputs have input delays of 20% and 5% of the ``pclk`` period. The core
inputs instead have a maximum path delay of 80% and a minimum of -5% of the ``clk`` period into the
``clk`` domain, which leaves the logic the same time. OpenSTA files a search tag for every input
delay, and with the 57,781 inputs of ``afa_rxarb`` alone its first timing update had not ended
after 30 minutes. With path delays it takes seconds, and on ``afa_link`` and ``afa_csr`` every
endpoint's setup and hold slack agreed with the input-delay form to within 0.001 ps. The SDC sorts
the ports by name, so the same file serves the top and each unit, and it creates ``pclk`` only
where the port exists.

The paths between ``clk`` and ``pclk`` are not left untimed, because the bridge relies on their
delay although its fields are held. The request fields (``bridge_addr``, ``bridge_write``,
``bridge_wdata``, ``bridge_strb``) must reach the core flops within about one ``pclk`` period and
two ``clk`` periods of the request, the read data and error must reach the APB flops within two
``pclk`` periods of the acknowledge, and the bits of each session bus must arrive within one sample
of each other. The exceptions are listed below, each with its reason also given in the SDC.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Paths
     - Exception
     - Reason
   * - ``clk`` to ``pclk`` and ``pclk`` to ``clk``
     - maximum delay 2,353 ps and minimum 0, clock latency ignored
     - the clocks are unrelated, so the data path alone is bounded, to one ``clk`` period
   * - ``clk`` into the first flop of ``u_ack_sync``, ``u_running_sync`` and ``u_rst_sync``,
       ``pclk`` into that of ``u_req_sync``
     - false path
     - single-bit synchronizer inputs, which may change at any point of the capturing clock
   * - core inputs into ``clk``
     - maximum delay 80% and minimum -5% of the ``clk`` period
     - stand in for input delays, for the reason given above

The session buses also pass through ``afa_sync`` wrappers, but they keep the bound, because a
multi-bit synchronizer is only safe when its bits arrive close together.

Synthesis and timing
--------------------

``make synth`` runs the ORFS synthesis step on each of the twelve units at full size, then on the
whole top at the reduced size, and times each netlist at the slow corner (``WC``) with OpenSTA
inside OpenROAD (``syn/timing_synth.tcl``). ``AFA_SIZE`` sets one size for every run, and
``SYNTH_UNITS`` (or ``AFA_UNIT`` for one unit) chooses what is built:

::

   make synth                                  # units at full size and the reduced top
   make synth AFA_UNIT=reorder                 # one unit at full size
   make synth SYNTH_UNITS=top                  # the reduced top
   make synth SYNTH_UNITS="link top" AFA_SIZE=SMALL

``SYNTH_JOBS`` designs (four by default) are built at a time, the longest first, each with at most
``FLOW_JOBS`` threads (four by default) at ``nice -n 10``. Each Yosys run of a full-size unit stays
below about 3 GB, so four at a time fit in 24 GiB beside nothing else large. Each design writes its
flow output to ``build/syn/synth_<design>.log`` and prints its timing summary when it ends. A design
that fails does not stop the others. At the end ``syn/check_timing.py`` reads every summary, and
``make synth`` fails when a design did not build, a summary is missing or cannot be parsed, or any
unit has a failing endpoint or negative slack. Each design gets its own folders under ``build/syn``
(``SYN_WORK``), named ``afa_<unit>_full`` or ``afa_top_small``:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - File
     - Contents
   * - ``results/asap7/<design>/base/1_2_yosys.v``
     - the netlist
   * - ``reports/asap7/<design>/base/synth_stat.txt``
     - cell count and area, per kept module for the top
   * - ``reports/asap7/<design>/base/timing_synth_summary.txt``
     - failing endpoints and worst slack per unit, printed at the end of each run
   * - ``reports/asap7/<design>/base/timing_synth_<unit>.txt``
     - the 20 worst paths into each unit in full
   * - ``logs/asap7/<design>/base/``
     - the Yosys and OpenROAD logs

The last ``make synth`` ran with ``SYNTH_JOBS=2 FLOW_JOBS=2`` on a copy of revision 327c5a5, beside
layout runs, with ``afa_esched`` and ``afa_reorder`` left to the runs named in `Full-size units`_.
Every design that finished met 2,353 ps: ``afa_ebuf`` (+104 ps, 99 minutes), ``afa_isched``
(+295 ps, 184 minutes), ``afa_rxarb`` (+856 ps, 70 minutes), ``afa_req`` (+380 ps, 30 minutes) and
``afa_ibuf`` (+182 ps, 38 minutes). The reduced top was stopped after 3 hours 15 minutes in Yosys
to free the machine, and the run was ended before ``afa_spray``, ``afa_pkt_in``, ``afa_link``,
``afa_reach`` and ``afa_csr`` had finished. So no run of ``make synth`` has passed from end to end,
and it still fails on ``afa_reorder``.

Before timing, the script removes the buffers that synthesis inserted (``remove_buffers``) and
buffers the netlist again with ``repair_design -pre_placement``, as timing-driven global placement
will. ABC splits a net of high fanout into a serial chain of buffers that each drive ten loads,
which cost up to 1.2 ns on one path of ``afa_esched``, and it leaves nets such as a macro address
that drives several hundred pins on one gate, which unbuffered showed up to -11 ns of slew alone.
Figures marked as timed before buffer removal below come from the earlier script, which only
buffered. No wire delay is modelled before placement, so a path between
macros that lie far apart will lose more in layout. The reset nets likewise drive every flop with
no buffer tree, so the script leaves out the paths that start at ``rst_n`` and ``presetn``. No
other path is removed.

The script sorts every endpoint into a unit by its hierarchical name (``u_ibuf.``,
``g_link[n].g_used.u_link.`` and so on, with ``/`` read as ``.`` in a hierarchical netlist), and a
top-level output by its startpoint. In a unit built alone every path belongs to that unit.

Note that a unit built alone sees its inputs 20% of the period after the clock edge. Inside the
top, most of those inputs (``cfg`` in particular) come straight from a flop of another unit, so a
unit path that starts at an input port has up to 471 ps more in the top.

Synthesis check in CI
---------------------

``make synth-check`` is the short form of ``make synth``. ``make test`` runs it beside the other
tests (``dv/syn/test_synth_check.py``), so CI runs it too. It clears ``build/synth_check`` and runs
``make synth`` on the units named in ``SYNTH_CHECK_UNITS`` at the reduced size, one at a time with
two threads, which checks each timing summary with ``syn/check_timing.py``. Because it goes through ``make synth``, the flow configuration,
``syn/constraint.sdc`` and ``syn/timing_synth.tcl`` are exactly those of the long runs. The
target fails when:

- a unit's synthesis or timing run fails, or its summary is missing,
- a line of a summary cannot be parsed,
- the ``clk`` period in a summary is not 2,353 ps, or no endpoint or unit was timed,
- a timed unit has a failing endpoint or a negative worst slack, or the total negative slack is
  below zero.

Last, the ``csr`` unit tests run on the ``afa_csr`` netlist in Icarus with the ASAP7 cell models
(``dv/README.rst``), so ``csr`` must stay in the list. The default list is ``csr reach link``.
``afa_csr`` has both clocks and the APB ports, ``afa_reach`` has core ports only, and ``afa_link``
holds four ``fakeregfile_128x64`` macros. The figures below were measured by ``make synth-check``
on the shared machine with the timing script of this revision.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 16 18 18

   * - Unit
     - Cells
     - Area (um2)
     - Endpoints
     - Worst slack (ps)
     - Failing endpoints
   * - ``afa_csr``
     - 4,019
     - 540
     - 1,441
     - 1,441
     - 0
   * - ``afa_reach``
     - 19,883
     - 2,269
     - 3,303
     - 1,184
     - 0
   * - ``afa_link``
     - 86,539
     - 13,668
     - 20,854
     - 1,032
     - 0

The ``afa_csr`` endpoints include the 104 crossing endpoints, now timed under their bound. The
whole target took about 21 minutes with a layout running beside it (about 3 minutes on an idle
machine), and the gate-level run passed all 16 csr tests in about 13 seconds. You can check other units by naming them in the list, for
example ``make synth-check SYNTH_CHECK_UNITS="csr pkt_in"``.

Place and route
---------------

``make pnr`` runs the ORFS flow to the final report for each unit in ``PNR_UNITS`` (all twelve by
default) at the unit's layout size (see `Layout size`_), into ``build/syn_pnr``. The reduced top is
far past 40,000 cells, so the layout is built unit by unit from the same configuration and SDC. The
pins of a unit alone use M4 and M6 horizontally and M5 and M7 vertically. A unit whose layout fails
does not stop the others, and ``make pnr-check`` at the end fails for every unit without a passing
layout. Each unit is first taken to its floorplan, and a unit of more than ``PNR_MAX_CELLS``
(60,000) cells after synthesis goes no further, because the detailed router cannot hold it in the
memory of a 24 GiB machine (see `Units not laid out`_), so its check fails for lack of a route. Run one unit at a time on a
shared machine. Because the run takes hours, start it on a copy of the repository so that edits do
not reach it halfway:

::

   git archive HEAD | tar -x -C build/syn_pnr/src
   make -C build/syn_pnr/src pnr PNR_WORK=$PWD/build/syn_pnr PNR_UNITS="reach link"

The die of a unit is set by ``CORE_UTILIZATION``. Most units use 40%. ``afa_reach``, ``afa_rxarb``
and ``afa_spray`` have many ports for their cells and keep 10%, so that their pins fit on the
edge. A larger die costs hold buffers, as the next section explains.

Clock tree and input hold
~~~~~~~~~~~~~~~~~~~~~~~~~

Every core input must hold until 5% of the period (118 ps) after the clock edge at the port. The
unit's own clock tree reaches its flops much later. In ``afa_pkt_in`` at 40% utilization the
network latency at the slow corner runs from 306 ps (the ``fakeram7_256x256`` macros) to 649 ps
(flops), and at 10% utilization it reached about 700 ps. Every input that enters a flop directly
(the 2,048 data bits, keep and information of ``s_axis``) therefore needs up to about 500 ps of
hold delay at the slow corner. Before any repair, 4,432 endpoints of ``afa_pkt_in`` failed hold by
up to -491 ps at 40% (7,038 endpoints, -613 ps, at 10%).

The flow's timing repair after the clock tree stops at a buffer count of 20% of the instances,
and both of those runs failed there (``RSZ-0060``). The flow's own repair step is therefore
skipped (``SKIP_CTS_REPAIR_TIMING = 1``), and ``syn/cts_repair.tcl`` (``POST_CTS_TCL``) runs the
same ``repair_timing`` for setup and hold with margins of 0, allowing buffers up to 80% of the
instances (``AFA_HOLD_BUFFER_PERCENT``). It then legalizes the placement with a displacement of up
to 2,000 sites and 400 rows, because the hold buffers crowd the die edge near their pins and 341 of
them found no site within the default 500 sites and 100 rows. In ``afa_pkt_in`` the repair
inserted 51,306 hold buffers (21% more cell area) and left no hold violation. No constraint changes:
the input budgets, the clock and both corners stay as in `Constraints`_.

The final timing at both corners, the routing and the DRC counts are in
``reports/asap7/afa_<unit>_<size>/base/6_finish.rpt`` and ``6_report.json``, where ``<size>`` is
``small`` or ``layout``.

The flow's own metrics give the worst slack over both corners together, so after the final report
``syn/pnr_corners.tcl`` writes the worst setup and hold slack of each corner, with the count of
failing endpoints, to ``6_corners.rpt``. A second section of that report gives the same figures
for the paths from ``clk`` to ``pclk`` and back under their 2,353 ps bound, and for each single-bit
synchronizer the number of its input flops found and the number still timed from the other clock.
A design with one clock writes ``Clock crossings none`` there. ``make pnr`` ends with
``make pnr-check``, which runs ``syn/check_pnr.py`` on every unit of ``PNR_UNITS`` and prints the
crossing figures. It fails when a router DRC violation remains, when the route log reports unrouted
nets, when a corner or a crossing has a failing endpoint or a negative worst slack, when a
synchronizer input is missing or timed, and when any report, section, metric or row is missing or
cannot be parsed. On a layout made before the hook existed, or before the crossing section, the
corner report can be written afterwards with the flow's ``run`` target
(``RUN_SCRIPT=syn/pnr_corners.tcl``).

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 10 12 12 12 12 10

   * - Unit
     - Size
     - Cells
     - Area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Flow (min)
   * - ``afa_csr``
     - reduced
     - 4,932
     - 607
     - +1,436
     - +15
     - +1,681
     - +36
     - 27
   * - ``afa_reach``
     - reduced
     - 19,648
     - 2,279
     - +540
     - +74
     - +1,152
     - +45
     - 53

The row was laid out by ``make pnr PNR_UNITS=csr FLOW_JOBS=2`` on a copy of revision 1586332, with
the die and hold repair of this revision (38 hold buffers), and checked by ``make pnr-check``.
Every net is routed, no router DRC violation remains, and every crossing meets its bound at both
corners, as the table below gives. The input flop of each of the four single-bit synchronizers was
found and is timed by no crossing path. The flow time is the wall time of ``make pnr`` on a machine
shared with other layout and synthesis runs.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - Crossing
     - Endpoints
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``clk`` to ``pclk``
     - 41
     - +2,138
     - +76
     - +2,254
     - +38
   * - ``pclk`` to ``clk``
     - 63
     - +2,173
     - +77
     - +2,271
     - +38

Units not laid out
~~~~~~~~~~~~~~~~~~

Only ``afa_csr`` and ``afa_reach`` have passing layouts. The detailed router of this flow needs
far more memory than its cell count suggests, and its use grows steadily through the first routing
iteration: ``afa_csr`` (4,932 cells) peaked at 3.5 GB and ``afa_reach`` (16,036 cells, 10%
utilization) at 12.1 GB, while ``afa_req`` (55,160 cells) already held 12.7 GB at 20% of its
first iteration when the kernel ended it for lack of memory beside other runs. ``make pnr``
therefore stops every unit above ``PNR_MAX_CELLS`` after its floorplan, and ``make pnr-check``
fails for it. Each unit is laid out at the smallest size that its own unit tests run at. The table
gives the state of each unit. Cells are counted after mapping, with the macros included.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 58

   * - Unit
     - Size
     - Cells
     - State
   * - ``afa_csr``
     - reduced
     - 4,932
     - laid out and passing (`Place and route`_)
   * - ``afa_reach``
     - reduced
     - 16,036
     - laid out and passing (`Place and route`_)
   * - ``afa_req``
     - layout
     - 55,160
     - clock tree (1,757 hold buffers) and global routing done, +30 ps setup and +21 ps hold
       after global routing. Detailed routing ran out of memory as above.
   * - ``afa_pkt_in``
     - reduced
     - 85,395
     - past ``PNR_MAX_CELLS``. With ``PNR_MAX_CELLS`` raised it was placed at 40% utilization
       and its clock tree built with 51,306 hold buffers and no hold violation left (`Clock tree
       and input hold`_). Pin access for global routing took 43 minutes, and global routing was
       stopped in its 15th extra iteration to remove overflow, so its detailed routing was not
       tried.
   * - ``afa_link``
     - reduced
     - 73,177
     - past ``PNR_MAX_CELLS``
   * - ``afa_spray``
     - reduced
     - 87,916
     - past ``PNR_MAX_CELLS``
   * - ``afa_ibuf``
     - reduced
     - 90,244
     - past ``PNR_MAX_CELLS``
   * - ``afa_ebuf``
     - reduced
     - 161,954
     - past ``PNR_MAX_CELLS`` (two-bank revision 33d9cfc)
   * - ``afa_isched``
     - reduced
     - 202,750
     - past ``PNR_MAX_CELLS``
   * - ``afa_esched``
     - layout
     - 251,824
     - past ``PNR_MAX_CELLS``
   * - ``afa_rxarb``
     - layout
     - 357,472
     - past ``PNR_MAX_CELLS``. Its three control queues hold their cells in flops (269,395 gates,
       248,287 of them in the queues). It first stopped at pin placement with 61,969 ports, when
       its link receive interface carried all 24 lanes of ``MAX_LINKS`` at every size, and now
       has 12,500 port bits at ``SIZE_LAYOUT``.
   * - ``afa_reorder``
     - reduced
     - 551,727
     - past ``PNR_MAX_CELLS``

Before this revision the units were laid out on a die of 10% utilization. ``afa_req`` then
reached 20.0 GB at 80% of its first routing iteration, ``afa_reach`` (with 9,036 ports and 19,883
cells) 12.6 GB in its second, and ``afa_pkt_in`` failed in its clock tree step when the hold
repair reached its buffer limit. The runs of this revision were made by ``make pnr`` with
``PNR_UNITS`` set to one unit, on copies of revisions 1586332 (``afa_csr``, ``afa_req``,
``afa_pkt_in``) and 42ba96f (``afa_reach``), several at a time on one machine. The ``afa_pkt_in``
run that passed the clock tree step is the 1586332 run continued from its failed legalization with
the wider displacement that ``syn/cts_repair.tcl`` now has. The detailed routing of ``afa_reach``
in that run was ended by the kernel for lack of memory at 40% of its first iteration, so the flow's
``finish`` target was run again on the same global route alone with four threads (27 minutes of
detailed routing, 0 violations after four iterations), and ``make pnr-check`` passed on the
result. Its flow time in the table is the sum of its steps. No other unit was sent to the flow.

The cells of ``afa_spray``, ``afa_ebuf`` and ``afa_pkt_in`` were counted by ``make synth
SYNTH_UNITS="spray ebuf pkt_in" AFA_SIZE=SMALL`` on a copy of revision 33d9cfc. The reduced
``afa_ebuf`` meets 2,353 ps before placement with +696 ps. The cells of ``afa_rxarb`` and
``afa_reach`` were counted by ``make synth AFA_UNIT=rxarb AFA_SIZE=LAYOUT`` and ``make synth
AFA_UNIT=reach AFA_SIZE=SMALL`` with ``FLOW_JOBS=2``, and the gates by ``make synth-stat``. Both
meet 2,353 ps before placement, ``afa_rxarb`` with +1,095 ps and ``afa_reach`` with +1,145 ps.

Ports of each unit
~~~~~~~~~~~~~~~~~~

A unit built alone has a pin for every bit of its ports, so its ports carry only what its size
uses. Every array of links on a unit boundary is sized by ``SZ.links``. The per-link signals go
on arrays of interface lanes, one lane for each present link (``afa_lrx_if`` into
``afa_rxarb``, ``afa_ltx_if`` from ``afa_spray`` to the links and to ``afa_reach``, and
``afa_route_if`` with each link's reachability row from ``afa_reach`` to ``afa_spray``). The
link counters into ``afa_rxarb`` are vectors of ``SZ.links`` entries. An interface parameter
would not do this, because slang gives the interface of a top-level port its default parameters.
Inside a unit the lanes are gathered into vectors of ``MAX_LINKS`` bits with the absent links
idle, as ``afa_top`` tied them before, so the logic and the full-size build are unchanged.

``make ports`` reads each unit of ``PNR_UNITS`` alone at its layout size, as the flow does, and
writes its ports and port bits to ``build/ports.txt``. The figures of this revision:

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 16 36

   * - Unit
     - Size
     - Ports
     - Port bits
     - Largest groups
   * - ``afa_rxarb``
     - layout
     - 60
     - 12,500
     - two link lanes, loopback and data cells
   * - ``afa_spray``
     - reduced
     - 93
     - 12,098
     - cell buses, eight route lanes of 256 bits
   * - ``afa_link``
     - reduced
     - 32
     - 6,236
     - cell buses
   * - ``afa_ebuf``
     - reduced
     - 44
     - 5,183
     - cell buses
   * - ``afa_pkt_in``
     - reduced
     - 28
     - 5,076
     - cell buses
   * - ``afa_reach``
     - reduced
     - 42
     - 4,932
     - eight route lanes of 256 bits, peer state
   * - ``afa_ibuf``
     - reduced
     - 54
     - 4,804
     - cell buses
   * - ``afa_isched``
     - reduced
     - 63
     - 4,627
     - VOQ group table
   * - ``afa_req``
     - layout
     - 35
     - 3,647
     - VOQ group table
   * - ``afa_esched``
     - layout
     - 39
     - 3,331
     - peer state
   * - ``afa_reorder``
     - reduced
     - 24
     - 1,511
     - peer state
   * - ``afa_csr``
     - reduced
     - 86
     - 1,176
     - register buses

Before the link arrays were sized by ``SZ.links``, ``afa_rxarb`` had 77,377 port bits,
``afa_spray`` 16,530, ``afa_isched`` 10,771, ``afa_req`` 9,791, ``afa_esched`` 9,475 and
``afa_reach`` 9,044. Arrays of adapters still have 256 entries at every size: the route lanes, the
peer generations and epochs, ``reach.reachable``, ``aged.dest``, ``pick.dest_ok`` and the VOQ
group table. So do ``pick.link_ok`` (24 bits) and ``port_full`` (32 bits).

Every ``afa_ebuf`` figure at a reduced size in this guide was taken with 512 egress buffers. The
reduced builds now have 2,048, so that their reset ``FULL_LEVEL`` and ``IDLE_BUDGET`` meet the
sizing rule of the egress buffer guide (Sizing the buffer level), and the unit has not been
synthesized again. By the mapping rule above its data banks grow from 36 to 72
``fakeram7_256x256`` macros and its register files from 102 to 202, because the pointer copies,
the queue link and descriptor tables and the free lists have four times the rows.

Layout size
~~~~~~~~~~~

About 30,000 cells route in an hour on the shared machine, so a unit of more than 40,000 cells is
laid out at a reduced size, and only at a size that its own unit testbench also runs at. Besides
``SIZE_SMALL`` and ``SIZE_FULL``, ``afa_pkg`` holds ``SIZE_LAYOUT`` for this. It differs from
``SIZE_SMALL`` in three fields:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Field
     - ``SIZE_SMALL``
     - ``SIZE_LAYOUT``
   * - ``links``
     - 8
     - 2
   * - ``voqs``
     - 128
     - 64
   * - ``flows``
     - 128
     - 64

Adapters, ports, classes and contexts stay as in ``SIZE_SMALL``, because the unit tests address
sources, ports and contexts up to those counts. A trial size that also had 8 adapters, 2 ports,
64 contexts, 256 buffers each way, 256 system ports, 32 multicast groups and 32 reorder sets of
4 ways with a stash of 4 saved at most 3,111 more gates in any unit but ``afa_reorder``
(``afa_esched``, 73,311 gates), and it made ``afa_ibuf`` and ``afa_pkt_in`` larger. Every field
width is the package constant of the full-size build, so each field keeps its legal range and each
feature is present at both sizes.

``make pnr`` lays out the units named in ``LAYOUT_UNITS`` (``req``, ``rxarb`` and ``esched``) at
``SIZE_LAYOUT`` and every other unit at ``SIZE_SMALL``, each into its own design folder
(``afa_req_layout``, ``afa_csr_small``). ``make pnr-check`` checks the same folders. ``AFA_SIZE`` on
the command line sets one size for every unit. The clock stays at 2,353 ps and
``syn/constraint.sdc`` is the same at every size. To synthesize or lay out a single unit at the
layout size:

::

   make synth AFA_UNIT=esched AFA_SIZE=LAYOUT
   make pnr PNR_UNITS="req rxarb"

``make lint`` also lints the top at ``SIZE_LAYOUT`` (``make lint-layout``). Verilator cannot set a
struct parameter, so the wrapper ``syn/afa_top_layout.sv`` sets it. At a reduced size the upper
bits of the full-width fields go unused and some fields index shorter vectors, so the width and
unused-bit warnings are off for this build only. ``make elab`` checks the flattened top at
``SIZE_LAYOUT`` as it does at ``SIZE_SMALL``, and the req, rxarb and esched unit tests run at
``SIZE_LAYOUT`` as well (``dv/README.rst``, "Layout-size runs").

Cells of each unit
~~~~~~~~~~~~~~~~~~

The gates are counted before mapping by ``make synth-stat AFA_UNIT=<unit> AFA_SIZE=<size>`` and
the cells after mapping by ``make synth AFA_UNIT=<unit> AFA_SIZE=<size>``, with the macros
included. Both ran on the RTL of this revision on the shared machine, the synthesis one unit at a
time with ``FLOW_JOBS=2``. The synthesis of ``afa_esched`` and ``afa_ibuf``, and of ``afa_req``
at ``SIZE_LAYOUT``, ran on a copy taken while ``SIZE_LAYOUT`` still had 4 links, a field that none
of these units uses. The ``afa_rxarb`` and ``afa_reach`` rows were taken again after their link
arrays were sized by ``SZ.links``.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Unit
     - Gates, ``SIZE_SMALL``
     - Gates, ``SIZE_LAYOUT``
     - Cells, ``SIZE_SMALL``
     - Cells, ``SIZE_LAYOUT``
     - Laid out at
   * - ``afa_isched``
     - 136,834
     - 122,866
     - 202,750
     - not run
     - ``SIZE_SMALL``
   * - ``afa_esched``
     - 94,433
     - 76,422
     - 171,951
     - 126,597
     - ``SIZE_LAYOUT``
   * - ``afa_reorder``
     - 340,326
     - 340,326
     - 488,219
     - not run
     - ``SIZE_SMALL``
   * - ``afa_ibuf``
     - 58,638
     - 57,847
     - 90,244
     - not run
     - ``SIZE_SMALL``
   * - ``afa_req``
     - 47,453
     - 33,294
     - 89,156
     - 54,410
     - ``SIZE_LAYOUT``
   * - ``afa_spray``
     - 55,127
     - 50,051
     - not run
     - not run
     - ``SIZE_SMALL``
   * - ``afa_link``
     - 29,047
     - 29,047
     - not run
     - not run
     - ``SIZE_SMALL``
   * - ``afa_ebuf``
     - 115,608
     - 115,608
     - not run
     - not run
     - ``SIZE_SMALL``
   * - ``afa_rxarb``
     - 300,988
     - 269,395
     - not run
     - 357,472
     - ``SIZE_LAYOUT``
   * - ``afa_pkt_in``
     - 70,197
     - 70,197
     - not run
     - not run
     - ``SIZE_SMALL``
   * - ``afa_reach``
     - 9,656
     - 7,674
     - 16,036
     - not run
     - ``SIZE_SMALL``
   * - ``afa_csr``
     - 2,935
     - 2,935
     - not run
     - not run
     - ``SIZE_SMALL``

Every synthesis that was timed meets 2,353 ps at the WC corner before placement, timed as in
`Synthesis and timing`_, except ``afa_reorder``. The Yosys time is the wall time of its two steps.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Design
     - Yosys (min)
     - Endpoints
     - Worst slack (ps)
   * - ``afa_esched_layout``
     - 5.8
     - 20,171
     - +217
   * - ``afa_esched_small``
     - 12.9
     - 28,691
     - +438
   * - ``afa_ibuf_small``
     - 4.5
     - 22,736
     - +579
   * - ``afa_isched_small``
     - 19.9
     - 18,666
     - +41
   * - ``afa_reorder_small``
     - 58.7
     - 89,161
     - -52
   * - ``afa_req_layout``
     - 2.2
     - 10,874
     - +536
   * - ``afa_req_small``
     - 12.4
     - 16,619
     - +471
   * - ``afa_rxarb_layout``
     - 1.3
     - 12,505
     - +1,038
   * - ``afa_rxarb_small``
     - 2.5
     - 12,535
     - +876

The cells and timing of ``afa_isched`` at ``SIZE_SMALL`` come from a later revision, 5ebdb00, with
the standby slots and the registered ``dest_ok`` (```afa_isched`` at full size`_).
``afa_reorder`` at ``SIZE_SMALL`` was timed at f42dcf8 with ``make synth AFA_UNIT=reorder
AFA_SIZE=SMALL`` (551,727 cells). It misses by -52 ps on 25 of 89,161 endpoints. Every failing
path starts at the time base ``now`` and runs through the age tests of the decision into the walk
position, the expected cell or ``sop_known`` of the written context. The follow-on queue entry of
a scan takes its position from that written context a cycle after the decision, and the decision
carries the count of held cells outside the two tracked runs through the arrival, so a walk
behind an arrival needs no subtract. At cbb4678 the unit missed by -183 ps on 149 of 89,159
endpoints (559,915 cells), from the arrival through that subtract into the registered queue
entry, and at 3ac249e by -126 ps on 326 endpoints. Taking the age tests a cycle ahead would be the
next step.

No size set brings most units below 35,000 cells, because most of their logic either carries a
whole cell or is sized by a fixed count that no size field sets:

- ``afa_isched``: the slot table takes 77,947 gates at ``SIZE_SMALL`` and 77,519 at
  ``SIZE_LAYOUT``. It holds 16 packets in progress (``SLOTS``), each with a ring of 16 announced
  packet lengths (``HEAD_LOOKAHEAD``).
- ``afa_reorder``: each of the two slices holds a descriptor store that registers the rows of its
  eight bank halves (64,437 gates) and two decision blocks (9,732 gates each). None of its fields
  changes in ``SIZE_LAYOUT``. A trial size with 8 adapters, 2 ports, 64 contexts, 32 sets of
  4 ways and a stash of 4 still gave 308,027 gates.
- ``afa_ibuf``: the data path carries 34 SECDED encoders and 34 decoders (23,834 gates) and the
  2,048-bit cell stages of enqueue and dequeue. With 256 buffers the unit grew to 61,563 gates,
  because its two free lists left the register files for flops.
- ``afa_ebuf`` and ``afa_pkt_in``: the cell-wide output, read and segmentation stages and the
  payload CRC-32 (27,002 gates) do not shrink with any size field. ``afa_pkt_in`` grew to 75,907
  gates with 256 system ports, because its table moved into flops.
- ``afa_link``: the transmitter holds four whole cells in flops (``TX_SLOTS``). The unit has
  29,047 gates at every size but maps to 73,177 cells (``make synth-check``, `Synthesis check in
  CI`_).
- ``afa_rxarb``: the four output stages keep an output and a spare register each, for the data
  cell and the three kinds of control cell, in 8,222 flops with enables. The ASAP7 library has no
  flop with an enable, so each of these maps to a flop with a select in front of it. With
  4 links the unit had 42,182 gates and 45,918 cells, and with 2 links 30,697 gates and 44,100
  cells.
- ``afa_req``: the status build (14,374 gates at ``SIZE_LAYOUT``) does not shrink with the VOQs,
  and the 33,294 gates of the unit map to 54,410 cells.
- ``afa_spray``: the control lane (18,039 gates at ``SIZE_LAYOUT``) and the loopback lane, which holds four cells in
  flops like a link (20,284 gates).
- ``afa_esched``: halving the flows takes the unit from 94,433 to 76,422 gates, and 16,921 flops
  with enables remain, which map as in ``afa_rxarb``.

So only ``afa_csr``, ``afa_req``, ``afa_reach`` and ``afa_rxarb`` come below 60,000 cells at a
size that their tests run at, and `Units not laid out`_ gives what stopped the last three.

Results
-------

Full-size units
~~~~~~~~~~~~~~~

Each row is one unit at full size, synthesized by ``make synth AFA_UNIT=<unit> AFA_SIZE=FULL`` on a
copy of the revision named and timed at the WC corner before placement by the present
``syn/timing_synth.tcl`` (buffers of synthesis removed, then ``repair_design -pre_placement``).
Cells and area include the memory macros. The time is the wall time of the two Yosys steps on the
shared machine at ``nice -n 10``, under a load average of 10 to 20 from other work.
``afa_isched`` and ``afa_esched`` are synthesized hierarchically (see `Flow configuration`_).

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 10 20 10 14 10

   * - Unit
     - Revision
     - Cells
     - Area (um2)
     - Macros
     - Worst slack (ps)
     - Failing endpoints
     - Yosys (min)
   * - ``afa_pkt_in``
     - 7d53ae1
     - 89,627
     - 19,846
     - 2 fakeram7_256x256
     - 838
     - 0 of 21,340
     - 3.8
   * - ``afa_ibuf``
     - 7d53ae1
     - 175,015
     - 1,954,637
     - 504 fakeram7_2048x39, 886 fakeregfile_128x64
     - 182
     - 0 of 75,822
     - 6.9
   * - ``afa_req``
     - f1ffa70
     - 125,286
     - 30,986
     - 52 fakeregfile_128x64
     - 502
     - 0 of 23,726
     - 19.2
   * - ``afa_isched``
     - 5ebdb00
     - 456,253
     - 208,441
     - 561 fakeregfile_128x64
     - 122
     - 0 of 70,027
     - 73.3
   * - ``afa_spray``
     - 7ed3718
     - 146,392
     - 23,964
     - 16 fakeregfile_128x64
     - 315
     - 0 of 29,049
     - 5.0
   * - ``afa_link``
     - 7d53ae1
     - 89,391
     - 13,966
     - 4 fakeregfile_128x64
     - 1,021
     - 0 of 20,854
     - 1.9
   * - ``afa_rxarb``
     - 7d53ae1
     - 420,887
     - 51,747
     - none
     - 856
     - 0 of 54,139
     - 18.2
   * - ``afa_reach``
     - 7ed3718
     - 65,277
     - 8,812
     - none
     - 1,114
     - 0 of 16,183
     - 1.5
   * - ``afa_reorder``
     - be45ca9
     - 481,390
     - 140,845
     - 272 fakeregfile_128x64
     - 151
     - 0 of 97,150
     - 24.0
   * - ``afa_ebuf``
     - 89373d5
     - 371,451
     - 787,949
     - 216 fakeram7_256x256, 549 fakeregfile_128x64
     - 412
     - 0 of 115,393
     - not recorded
   * - ``afa_esched``
     - db1cc7c
     - 293,180
     - 88,648
     - 188 fakeregfile_128x64
     - 51
     - 0 of 43,922
     - 22.0
   * - ``afa_csr``
     - 7ed3718
     - 4,071
     - 546
     - none
     - 1,439
     - 0 of 1,337
     - 0.1

``afa_isched`` registers ``pick.dest_ok`` where it enters and judges the send eligibility of every
slot on that copy, a cycle old. Only the slot that the issue choice takes is checked against the
unregistered ``dest_ok``, and when its destination has lost ``dest_ok`` in this cycle nothing is
issued. No pick therefore goes to a destination without ``dest_ok``, which the checker of the
unit asserts as before. A destination whose ``dest_ok`` rises waits one cycle more. That normally
happens when one of its links drops from three slots in use to two, so the link still has cells
to send and loses no time. The ``isched`` unit tests, with ``one_destination_*`` at 1.000 cells a
cycle, and the top-level ``basic``, ``output``, ``random`` and ``line_rate`` groups pass with this
change. ``make perf`` was not run on it.

Before this change the input, which a unit built alone sees 471 ps into the period, began the
worst path of the unit, through the send eligibility and the issue choice into the slot table.
At full size it gave +52 ps at be45ca9 (444,338 cells, 190,967 um2, 505 macros) and +53 ps at
2138508, where with buffering alone it failed by -65 ps on 199 endpoints while every path from a
flop met timing by +317 ps. The worst path of the present unit runs from a slot register through
the send eligibility and the issue choice into the standby flag of the retired slot.

``afa_reorder`` now releases the looked-up cells in fixed lanes, one per cell, and a packer
compacts the valid lanes into the release queue a cycle later, so the decision no longer ranks the
released cells. Before this it failed by -157 ps on 931 endpoints (release-slot selection into
``stage_entry``), and by -522 ps before each slice decided from both the read and the forwarded
context. At 63fa51d, before the RAM wrappers held their last read word, it gave +79 ps (+100 ps with
buffering alone) on 83,768 endpoints. Its worst path runs from the context candidate of a slice
into the follow-on count.

``afa_ebuf`` gives +348 ps with buffering alone. Its worst path runs from the registered pick of the
output arbiter (``pick_queue``) into the weight counter of a port (``remaining``). Its earlier form
(revision 1235457, queue tables in flops and data banks on 256 x 256 macros only) had 377,082
cells, 758,281 um2 and +364 ps.

``afa_rxarb`` alone is timed for the first time. Its worst path runs from an input cell header to
the ``ready`` output of a link, through the discard check and the round robin that then chose the
data cell. The data grant now takes the oldest cell, from the pair order flops through an AND-OR of
25 terms. In a generic Yosys mapping of the grant alone at 25 sources, this path is 9
gates deep against 34 for the round robin, and it adds 300 flops and about 2,100 gates. The unit
has not been synthesized or timed with this grant.

``afa_ibuf`` keeps its data banks on 2048 x 39 macros and its queue tables in register files. Its
worst path runs from the registered macro row of a data bank through the read mux into the SECDED
corrector (+193 ps). The row select drives about 450 loads, and ``repair_design`` buffers it as a
serial chain of 25 buffers (1.0 ns), where placement would build a tree. At f1ffa70, before the
admission count was forwarded, the same path gave +443 ps with a different chain. At an earlier revision, with the banks on 256 x 256 macros, it had 406,518
cells and +637 ps with buffering alone, and -11,238 ps before any buffering, behind nets that drove
the pins of hundreds of macros from one gate.

``afa_req`` at ab81ac3 failed by -43 ps on 6 endpoints with the buffers removed (+51 ps with
buffering alone). The path ran from the register address through the GROUP read decode, which took
the first-flow RAM port from the scan and priority pops in the same cycle, into the early-status
counter. The port is now taken a cycle after the request, from a flop, and the unit meets timing at
+502 ps. Its worst path now runs from the registered group decision into the due flags.

``afa_esched`` keeps its per-flow valid, synchronized and listed flags (2,048 each) in flops by
bank and row. A status lane only carries flows of its own bank, so each lane reads a 256:1 mux
instead of a 2,048:1 mux. The heads and tails of the grant lists and the round-trip estimates now
sit in register files. Before these changes the flow stage had 54,081 muxes, and at full size ABC
had not finished it after 50 minutes (hierarchical) or the unit after 66 (flattened). With the
banked flags alone (revision 0773372) the unit took 16.7 minutes in Yosys and met timing at
+323 ps on 27,772 endpoints, with 209,787 cells. With the tables in register files it takes 7.2
minutes. The worst path runs inside the round-trip estimates (``u_trip``, from ``update_steps``
to ``write_longest``).

At full size the spend of a port shaper is decided late, by the class choice and the 32-port round
robin of ``afa_esched_list`` (about 1.3 ns), and it then went through the 32-bit balance adder and
its clamp. At 327c5a5 ``make synth AFA_UNIT=esched AFA_SIZE=FULL`` failed by -424 ps on 966 of
43,921 endpoints (292,853 cells), every one a balance bit, and at 456d9b0 by -262 ps. At
``SIZE_LAYOUT`` the pick has 4 ports, which is why that size met timing. The shaper now works out
the clamped balance for each value of the spend from registers and lets the spend select one. That
alone left the input ``port_full`` 105 ps short on 42 endpoints, because the earned rate then passed
the adder, the subtraction of the spend and the clamp in series. ``port_full`` now selects among the
balances in the same way, so four balances are worked out per port, and the shaper grew from 61,602
to 63,855 cells. A Yosys script run by hand on ``afa_esched_shaper`` alone at 32 ports, outside any
make target, proves the shaper equal to its earlier form with ``equiv_simple`` and ``equiv_induct``,
so the unit behaves cycle for cycle as before at its ports. The worst path now runs from the charge
port of a status lane into the charge sum of a shaper (+51 ps), logic that neither change touched.
At ``SIZE_LAYOUT``, ``make synth AFA_UNIT=esched AFA_SIZE=LAYOUT`` gives +246 ps on 37,544 endpoints
with 251,824 cells. The esched unit tests at ``SIZE_SMALL`` and ``SIZE_LAYOUT``, the list tests at
full size, the 13 top-level tests that ``pytest dv/top -k "esched or egress or credit"`` selects and
``make lint`` pass on the changed shaper. ``make perf`` was not run on it.

Reduced-size units
~~~~~~~~~~~~~~~~~~

These rows were measured at the reduced size before this revision, by
``make synth AFA_UNIT=<unit>`` with the flow configuration of that time: the RAM wrappers then kept
every array of up to 4,096 bits in flops, and nets were not buffered before timing. ``afa_req`` and
``afa_reach`` were measured before their CRC functions became XOR trees, by the ORFS ``synth`` and
``run`` targets with the same configuration and timing script (``AFA_UNIT=req``, and for
``afa_reach`` the synthesis step of ``make pnr``). Their memory macros were not recorded.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 14 14 12

   * - Unit
     - Cells
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
     - Yosys (min)
   * - ``afa_ibuf``
     - 195,490
     - 87,630
     - 1,064
     - 0
     - 13.1
   * - ``afa_req``
     - 61,619
     - 8,602
     - -1,998
     - 64
     - 3.5
   * - ``afa_spray``
     - 94,484
     - 13,810
     - 619
     - 0
     - 8.8
   * - ``afa_link``
     - 72,944
     - 11,644
     - 205
     - 0
     - 3.5
   * - ``afa_reach``
     - 20,083
     - 2,291
     - -375
     - 64
     - 1.7
   * - ``afa_csr``
     - 4,187
     - 550
     - 1,482
     - 0
     - 0.6

The two failing units failed on a CRC-32 computed in one cycle (``stage2_crc`` in
``afa_req_build`` and ``beacon_crc`` in ``afa_reach``), when ``afa_pkg::crc32_update`` was still a
bit-serial loop that mapped to a chain of XOR cells. At full size ``afa_req`` now meets timing
with the XOR-tree function (table above).

Where the cells go
~~~~~~~~~~~~~~~~~~

A flattened netlist does not show which module its cells come from. ``make synth-stat`` maps a unit
(``AFA_UNIT``) or the top to simple gates with every module kept and no ABC, in seconds, and lists
the largest modules. Its gate counts are not mapped cells, but their proportions hold. The figures
below are from ``make synth-stat AFA_SIZE=FULL`` on this revision unless a size is named.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Unit
     - Gates
     - Where they go
   * - ``afa_ibuf``
     - 82,512
     - The two data banks, 8,192 rows each, now sit on 2048 x 39 macros with a 4-way read mux
       (7,614 gates a bank). On 256 x 256 macros the 32-way read mux took 76,340 gates a bank and
       the unit 219,964, which is why the full-size run below shows 406,518 cells. The unit keeps
       no table in flops. Its largest registers are the two 2,048-bit cell stages of enqueue and
       dequeue. At the reduced size the queue tables (136 x 15 bits) now go to register files, and
       the unit falls from 114,633 to 42,449 gates.
   * - ``afa_link``
     - 28,785
     - 22,221 in the transmitter, which holds four cells of 2,048 bits (``TX_SLOTS``) and the cell
       being sent in flops. The slots are written a whole cell at a time and read a word at a
       time, and no macro is four words deep, so a RAM would need 32 register files per link.
       These stay in flops.
   * - ``afa_rxarb``
     - 161,312
     - 148,935 in the two crossbars that select one data cell (2,176 bits) and one control cell
       (672 bits) from 25 sources each cycle. This is the job of the unit.
   * - ``afa_reorder``
     - 392,233
     - 84,192 in the descriptor store of each of the two slices, which registers the rows of all
       eight bank halves for its write-back merge, and 24,162 in each of the four decision blocks
       (two a slice, one for the read and one for the forwarded context). The 16 timer lanes
       (128 x 23 bits each) were 47,476 flops and are now register files.
   * - ``afa_spray``
     - 89,838
     - 37,783 in the pick logic with its per-destination state for 256 destinations, and 20,284 in
       the loopback lane, which like a link holds four cells in flops.
   * - ``afa_pkt_in``
     - 71,775
     - 27,288 in segmentation and 27,002 in the payload CRC-32 stage, which folds 2,048 bits a cycle.
   * - ``afa_isched``
     - 389,056
     - 173,542 in the start pipeline, 29,464 of them in its eight group searches, and 97,336 in the
       slot table and the dequeue issue. See the next section.
   * - ``afa_ebuf``
     - 141,059
     - The unit had 269,260 gates, 104,220 of them in the output queues, whose head, second,
       before-tail and tail tables (256 queues of 13 bits each, 13,312 flops) were read and written
       at two queue numbers a cycle. These tables now sit in register files, with one RAM per
       writer for the head and the second packet and a flag per queue that names the newer copy,
       and the queues take 21,165 gates. The open flag of the 2,080 reassembly contexts moved into
       the open-packet RAM (9,423 to 1,012 gates). A data bank of 3,072 rows on 256 x 256 macros
       took 27,809 gates, nearly all in its 12-way read mux. Its first 2,048 rows now go on
       2048 x 39 macros and the rest on 256 x 256 (9,362 gates). Flops fell from 30,487 to 15,713.
       The largest parts are now the output stage (40,292 with its 32 SECDED correctors) and the
       read pipeline (22,134 with its 32 SECDED checks). The cell-wide registers that remain (read
       stage, output shift and arriving payload, 2,048 to 2,304 bits) are written a whole cell at
       a time, and each early staging slot (36 x 13 bits) is below the 64 words of a register
       file, so these stay in flops.
   * - ``afa_esched``
     - 112,273
     - 74,061 in the flow stage, most of its 26,689 muxes serving reads of the per-flow valid,
       synchronized and listed flags (2,048 each, 6,144 flops). The flags are in flops so that
       reset clears them, and they take up to eight writes a cycle. They are stored by bank and
       row, so each of the eight status lanes reads one bank (256:1), and only the grant and the
       register read select among all 2,048. Before this the flow stage had 130,919 gates. The
       heads and tails of the grant lists (256 lists of 11 bits) and the round-trip estimates of
       256 sources moved into register files, two copies each where two numbers are read a cycle,
       which took the lists from 33,225 to 6,744 gates and the estimates from 14,663 to 2,119.
   * - ``afa_req``
     - 119,317
     - 87,803 in the request logic and 30,629 in the status build, whose count tables are register
       files. The request logic keeps 10,751 flops, which its 50,018 muxes mostly read and write at
       a VOQ or group number. The outstanding and touched bits of the 2,048 VOQs take up to three
       writes a cycle and are cleared eight at a time, the growth counts and flags of the 256
       groups are written at two group numbers a cycle, and ``afa_isched`` reads the group valid
       bits and destinations whole, so these stay in flops. The first remote flow of each group
       (2,816 flops) now sits in a register file, which took the unit from 126,934 gates.
   * - ``afa_reach``
     - 61,980
     - The 24 reachability rows of 256 adapters (6,144 flops) are read whole every cycle for the
       per-destination link masks and the reachable vector, so they stay in flops. Most gates
       compare, test and combine these rows: each link compares its received row with the stored
       one (6,144 XOR gates) and tests the stored one for zero, and each destination ORs its 24
       masked links. The epoch and generation of 256 peers (1,024 flops) are read whole by
       ``afa_reorder``.
   * - ``afa_csr``
     - 2,935
     - 634 flops, 487 of them the mode, timer and interrupt registers of the core, and their
       address decode. The unit holds no table.

At the reduced size the 32 egress queues are below the 64 words of a register file, so their
tables stay in flops there, now six copies instead of four, and no data bank is split. ``make
synth AFA_UNIT=ebuf AFA_SIZE=SMALL FLOW_JOBS=1`` on the revision before the egress changes and on
this revision gives:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - Cells, area
     - 136,636 cells, 94,099 um2
     - 139,264 cells, 94,598 um2
   * - Macros
     - 18 ``fakeram7_256x256``, 98 ``fakeregfile_128x64``
     - the same
   * - Flops
     - 15,131
     - 16,192
   * - Worst slack, buffered
     - +682 ps, 0 failing endpoints of 29,157
     - +624 ps, 0 failing endpoints of 30,220
   * - Yosys wall time on the shared machine
     - 12.1 minutes
     - 8.2 minutes

Both worst paths run from the input ``m_axis_tready`` into the transmitted-packet counter. At full
size, where the pop drives the read addresses of the queue register files from the output arbiter
in the same cycle, the reworked unit meets timing at +436 ps (see `Full-size units`_).



``afa_isched`` at full size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the rework below, the full-size ``afa_isched`` did not finish ABC in 100 minutes. Before
mapping it held 574,881 gates, and ``make synth-stat AFA_UNIT=isched AFA_SIZE=FULL`` took 33
minutes of wall time to count them. Three kinds of logic made both the count and the run time:

- Each of the 256 VOQ groups read its destination's state through a 256-way mux, once for the start
  eligibility and once for the age-out flush marks. In ``afa_isched_age`` alone this made up most
  of 78,129 muxes, which are 19,089 after the change.
- A bit of a 2,048-bit vector addressed as eight times the group plus a class held in a signal (the
  stream lock and the stream waiting bits) was elaborated as a shift across the whole vector, once
  for each group. Each write of the per-VOQ start bits at a VOQ held in a signal became a mux per
  bit.
- The start search chose a group for each class through two priority chains, each 256 deep.

The groups now read destination state 16 at a time, the vectors are indexed by group, the per-VOQ
bits are written through one-hot masks decoded from the two halves of the VOQ number, and the
search is a tree of pairwise choices (``afa_isched_find``), which Yosys ``sat`` proves to choose
the same group as the priority chain for 16 and for 256 groups. The table gives the gates before
mapping from ``make synth-stat AFA_UNIT=isched AFA_SIZE=FULL``, which now takes 4.7 minutes of
wall time on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16

   * - Module
     - Before
     - After
   * - ``afa_isched_start``, with ``afa_isched_find`` after
     - 285,300
     - 173,542
   * - ``afa_isched_slots``, split into ``afa_isched_slots`` and ``afa_isched_issue`` after
     - 113,457
     - 97,336
   * - ``afa_isched_age``
     - 99,796
     - 41,850
   * - ``afa_isched_mcast``
     - 26,388
     - 26,388
   * - ``afa_isched_credit``
     - 12,992
     - 12,992
   * - ``afa_isched_queue``
     - 12,666
     - 12,666
   * - RAM wrappers, weighted round robins and ``afa_isched`` itself
     - 24,282
     - 24,282
   * - Total
     - 574,881
     - 389,056

At full size a group is visited every 16 cycles, so its eligibility hint can be 16 cycles old. The
hint only steers the search. A start still checks the exact state of its own group, one cycle
behind reachability as before, so a stale hint costs a refused start or up to 16 cycles of delay
for a VOQ whose destination has just become reachable. The age-out flush of a group likewise starts
up to 16 cycles after its destination ages, against a default age-out time of 42,500 cycles. At the
reduced size every group is visited each cycle and the behaviour is as before. Seven unicast cases
of the ``isched`` unit also run on the full-size build (``test_isched_unicast_full_size``).

Two parts stay in flops. The per-VOQ bits of the start pipeline (candidate, active, idle start,
empty, stream lock and ring written, 12,288 flops) are read whole by the search every cycle or
take up to seven writes a cycle, which no 1R1W RAM can serve. The slot table holds 16 packets in
progress in 7,675 flops, 5,376 of them in the ring of 16 packet lengths that each slot keeps. It
grows little with the size (77,967 gates at the reduced size, 85,243 at full size), and at the
reduced size it is the largest part of the unit.

The decoded per-VOQ writes and the constant-index slot writes change how the logic is written but
not what it does. Yosys ``equiv_induct`` proves the decoded writes of ``afa_isched_start``
equivalent to the earlier RTL at both sizes. The proof of the slot writes did not finish in 15
minutes, so they rest on the ``isched`` unit tests and the top-level ``basic`` and
``one_voq_line_rate`` groups, which pass.

The table gives ``make synth AFA_UNIT=isched AFA_SIZE=<size> FLOW_JOBS=2`` on revision 5ebdb00,
with the standby slots, the 256-cell multicast queue and the registered ``dest_ok`` (`Full-size
units`_), at ``nice -n 10`` on the shared machine under a load average of 8 to 16. At both sizes
the unit meets timing at the WC corner before placement. The first timing of the full-size netlist
was stopped in its buffering step after 9.5 minutes, at 2.8 GB, because a layout run on the same
machine had grown to 20 GB and left less than 0.5 GB free. The timing step of ``make synth`` was
then run again alone on the same netlist, once 20 GB were free, and took 10.8 minutes. The standby
slots took the unit from 394,071 to 415,409 gates before mapping at full size
(``make synth-stat AFA_UNIT=isched AFA_SIZE=FULL``), 18,668 of them in the start pipeline, mostly
its per-stream standby marks, and 2,670 in the slots.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - ``SIZE_SMALL``
     - ``SIZE_FULL``
   * - Cells, area
     - 202,750 cells, 37,034 um2
     - 456,253 cells, 208,441 um2
   * - Macros
     - 48 ``fakeregfile_128x64``
     - 561 ``fakeregfile_128x64``
   * - Worst slack, buffered
     - +41 ps, 0 failing endpoints of 18,666
     - +122 ps, 0 failing endpoints of 70,027
   * - Worst path
     - from the destination register of a slot through the lookup of the registered
       ``dest_ok``, the send eligibility and the class and issue choices back into the slot table
     - from a slot register through the send eligibility and the issue choice into the standby
       flag of the retired slot
   * - Yosys wall time
     - 19.9 minutes
     - 73.3 minutes
   * - Timing wall time
     - 3.4 minutes
     - 10.8 minutes
   * - Peak memory of any one process
     - 1.4 GB
     - 2.4 GB in Yosys, at least 2.8 GB in the timing (its peak was not recorded)

Before ``dest_ok`` was registered, the worst path started at the input ``pick.dest_ok`` and ran
the same way. It gave +5 ps on 16,192 endpoints (143,983 cells, 27,516 um2) before the decoded
per-VOQ writes, and at 943bad9 it failed by -163 ps on 294 of 18,056 endpoints, or by -177 ps on
290 endpoints with the standby slots taken out.

Whole top
~~~~~~~~~

The reduced top was synthesized hierarchically and timed by ``make synth SYNTH_UNITS=top
AFA_SIZE=SMALL FLOW_JOBS=4`` on a copy of revision 21e5d87, which has every change of this document
but the forwarded admission count of ``afa_ibuf`` and the late tail write of ``afa_esched_list``.
It has 2,034,521 cells and 511,279 um2, with 39 ``fakeram7_256x256`` and 438
``fakeregfile_128x64`` macros. Yosys took 61.9 minutes and the timing 17 minutes, on the shared
machine beside other synthesis runs and CI. Every one of its 381,161 endpoints meets 2,353 ps at the
WC corner before placement, with a worst slack of +176 ps. Every endpoint lies inside the top, so
no path starts at a budgeted input.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 56

   * - Unit
     - Failing endpoints
     - Worst slack (ps)
     - Worst path
   * - ``afa_pkt_in``
     - 0
     - 1,004
     - packet information register into the received-packet counter
   * - ``afa_ibuf``
     - 0
     - 741
     - read-word hold select of a data bank into the SECDED error flags
   * - ``afa_req``
     - 0
     - 512
     - group build flag into the outstanding bits
   * - ``afa_isched``
     - 0
     - 221
     - slot table into the retire choice
   * - ``afa_spray``
     - 0
     - 1,020
     - status cell header of ``afa_req`` into the last-link register of the control lane
   * - ``afa_link``
     - 0
     - 1,306
     - ``adapter_id`` register of ``afa_csr`` into the receive cell assembly
   * - ``afa_rxarb``
     - 0
     - 1,394
     - abort flag of a link receiver into the event flags
   * - ``afa_reach``
     - 0
     - 1,238
     - status cell header of ``afa_req`` into the beacon flags
   * - ``afa_reorder``
     - 0
     - 176
     - write row of the store of a slice into the follow-on count
   * - ``afa_ebuf``
     - 0
     - 618
     - queue descriptor register file into an early staging slot
   * - ``afa_esched``
     - 0
     - 444
     - idle credit of a grant into the idle level
   * - ``afa_csr``
     - 0
     - 1,253
     - quiet-time counter

At revision 493cf57 the reduced top had 2,034,890 cells and met timing at +120 ps on 380,574
endpoints, with its worst path in ``afa_reorder``. The run before that, at revision 1235457 and
timed with buffering alone, had 1,684,666 cells and 433,651 um2 and failed in two units. ``afa_reorder`` failed by -1,109 ps on
1,548 endpoints in its single-engine form, and ``afa_esched`` by -245 ps on 2,743 endpoints, from
the registered flow-table row through a chain of eighteen buffers that ABC had built for one
compare result into the credit cell queue. ``afa_reorder`` now releases in fixed lanes (see
`Full-size units`_), and ``afa_esched`` registers the bypass compare of the flow table a cycle
early and its resends before the cell builder.

Gate-level simulation
---------------------

``make gate`` runs the ORFS synthesis step on the whole top at the reduced size into
``build/gate/syn``, without the timing of ``make synth``, and then simulates the netlist in two
entries of ``dv/top/gate_level.py`` (``dv/README.rst``). The first starts one adapter from X in
Icarus and fails when ``s_axis_tready``, ``m_axis_tvalid``, ``irq``, ``pready``, ``pslverr`` or a
bit of ``link_tx_ctrl`` is unknown after reset. The second runs two adapters through the fabric
model in Verilator and checks packets in both directions byte for byte. The cell models are read
from ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` in place, and the macros are simulated with
the project's models in ``dv/unit/lib/macros``.

The target is outside CI, because the synthesis step alone takes far longer than the few minutes
that ``make synth-check`` may take on two cores. The figures below were measured at revision
4284f3d of the RTL on the shared machine, under a load average of about 20 from other synthesis,
simulation and a layout run. The synthesis step was run alone with ``NUM_CORES=2`` (``make gate
FLOW_JOBS=2`` runs the same step), and the two entries were then started side by side, so
``make gate`` has not been run from end to end.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Netlist of the reduced top
     - 2,053,012 cells and 513,051 um2, with 328,088 flops, 39 ``fakeram7_256x256`` and 444
       ``fakeregfile_128x64`` macros, in a file of 298 MB
   * - Synthesis step
     - 107.7 minutes of wall time with ``NUM_CORES=2`` at ``nice -n 10``, 81% of the Yosys time
       in ABC, 4.1 GiB peak memory
   * - Icarus, one adapter
     - the compiler (``ivl``) was killed by the kernel for lack of memory after 13.0 minutes at
       12.8 GiB, before the simulation started
   * - Verilator, two adapters
     - reported a port connection that Yosys writes as one line of 644,273 characters, past the
       preprocessor's token limit, and was ended after 11.9 minutes at 6.3 GiB. With the limit
       raised, as the entry now does, and the address space capped at 10 GB to protect the other
       work on the machine, it ran out of memory after 1.1 minutes at 9.5 GiB, before it had
       written any C++.

Neither entry has passed, so no gate-level result of the top exists yet. At 2,053,012 cells the
reduced top is too large for a gate-level simulation on this machine in reasonable time. A smaller
size of ``afa_pkg`` is needed, and the unit tests, ``make lint`` and ``make elab`` must run at it
too before it is added. The eight ``afa_link`` instances hold 583,102 of the cells (71,731 to
73,072 each, from ``synth_stat.txt``), and a link unit does not shrink with the size, so fewer
links remove at most that share. The largest other modules are ``afa_esched_flow`` (136,268
cells), ``afa_isched_slots`` (119,125) and the two reorder slices (104,056 and 101,866), and how
far each shrinks with a smaller size has not been measured. The pair testbench and its fabric
configuration assume 8 links.

The ``afa_ebuf`` row is the four-bank egress buffer, which reads a completed packet two cells a
cycle, with its worst path from the pick register of the queue table into the remaining count. The
``afa_esched`` row is the unit with its status intake of every cycle and two-port flow banks, after
its shapers took the spend and ``port_full`` as selects (see `Full-size units`_). The two-bank
``afa_ebuf`` at revision ab81ac3 had 238,723 cells and +436 ps, and ``afa_esched`` at revision
1c19d7d 153,380 cells and +110 ps.

What was not run
----------------

- Synthesis of the whole top at full size.
- Timing at the BC corner and hold checks. The synthesis report covers setup at WC only.
- ``make pnr`` to a routed result.
- A passing simulation of a synthesized netlist other than that of ``afa_csr``
  (``make synth-check``). ``make gate`` did not reach a simulation of the reduced top (`Gate-level
  simulation`_). The unit tests of the other units run on the RTL, with the RAM wrappers in both
  forms only in ``dv/unit/lib`` and, outside CI, in ``dv/unit/lib/units_as_synthesized.py``.


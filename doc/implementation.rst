Implementation on ASAP7
=======================

Aedicule-FA is implemented with the stock OpenROAD flow scripts (ORFS) on the ASAP7 PDK. The core
clock ``clk`` runs at 425 MHz (2,353 ps) and the APB clock ``pclk`` at 100 MHz. One flow
configuration, ``syn/config.mk``, and one constraint file, ``syn/constraint.sdc``, serve every
build: the whole top or a single unit, at the reduced size (``SIZE_SMALL``, 8 links) or at full
size. You need ORFS with its tools installed and ``FLOW_HOME`` pointing to its ``flow`` folder.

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
     - ``VERILOG_TOP_PARAMS = SZ afa_pkg::SIZE_SMALL``, or ``SIZE_FULL`` with ``AFA_SIZE=FULL``
   * - Front end
     - ``SYNTH_HDL_FRONTEND = slang``, sources from ``rtl/afa_top.f``
   * - Synthesis options
     - ``SYNTH_ARGS = -noabc -nofsm``, empty ``ADDER_MAP_FILE``, ``SYNTH_MEMORY_MAX_BITS = 16384``
   * - Hierarchy
     - flat for a unit alone, ``SYNTH_HIERARCHICAL = 1`` with ``SYNTH_MINIMUM_KEEP_SIZE = 20000``
       for the whole top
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
tables. Smaller arrays stay in flops. Simulation always uses the behavioural model.

Three settings differ from the ORFS defaults:

- FSM extraction is skipped (``-nofsm``). On the flattened reduced top it ran for over 30 minutes
  without finishing. The state machines keep the encoding written in the RTL. The first pass of a
  hierarchical synthesis does not take ``SYNTH_ARGS``, so ``syn/no_fsm.tcl`` marks every wire
  ``fsm_encoding = "none"`` for the top instead.
- The memory limit is raised to 16,384 bits because Yosys turns the constant shift table of
  ``afa_pkt_in_crc`` (16 entries of 1,024 bits) into a ROM, which is then mapped to logic. Real RAMs
  still go through the wrappers.
- The whole top is synthesized hierarchically. Flattened, the reduced top was still in ABC after
  40 minutes. With ``SYNTH_HIERARCHICAL`` Yosys keeps every module estimated above 20,000 NAND2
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

Every input has a maximum delay of 20% and a minimum delay of 5% of its clock period. Every output
has a maximum delay of 20% and a minimum delay of 0. The SDC sorts the ports by name, so the same
file serves the top and each unit, and it creates ``pclk`` only where the port exists.

The two clocks are declared asynchronous to each other, which is the only timing exception. Every
signal that crosses between them goes through an ``afa_sync`` two-flop synchronizer, or is a
request field held stable until its synchronized handshake returns, so no path between the domains
needs a timing check.

Synthesis and timing
--------------------

``make synth`` runs the ORFS synthesis step on each of the twelve units at full size, then on the
whole top at the reduced size, and times each netlist at the slow corner (``WC``) with OpenSTA
inside OpenROAD (``syn/timing_synth.tcl``). ``AFA_SIZE`` sets one size for every run, and
``SYNTH_UNITS`` (or ``AFA_UNIT`` for one unit) chooses what is built:

::

   make synth                                  # units at full size, then the reduced top
   make synth AFA_UNIT=reorder                 # one unit at full size
   make synth SYNTH_UNITS=top                  # the reduced top
   make synth SYNTH_UNITS="link top" AFA_SIZE=SMALL

The runs use ``nice -n 10`` and at most four threads (``FLOW_JOBS``). Each design gets its own
folders under ``build/syn`` (``SYN_WORK``), named ``afa_<unit>_full`` or ``afa_top_small``:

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

Before timing, the script buffers the netlist with ``repair_design -pre_placement``. ABC leaves
nets such as a macro address that drives several hundred pins on one gate, and unbuffered these
showed up to -11 ns of slew alone. No wire delay is modelled before placement, so a path between
macros that lie far apart will lose more in layout. The reset nets likewise drive every flop with
no buffer tree, so the script leaves out the paths that start at ``rst_n`` and ``presetn``. No
other path is removed.

The script sorts every endpoint into a unit by its hierarchical name (``u_ibuf.``,
``g_link[n].g_used.u_link.`` and so on, with ``/`` read as ``.`` in a hierarchical netlist), and a
top-level output by its startpoint. In a unit built alone every path belongs to that unit.

Note that a unit built alone sees its inputs 20% of the period after the clock edge. Inside the
top, most of those inputs (``cfg`` in particular) come straight from a flop of another unit, so a
unit path that starts at an input port has up to 471 ps more in the top.

Place and route
---------------

``make pnr`` runs the ORFS flow to the final report for each unit in ``PNR_UNITS`` (all twelve by
default) at the reduced size, into ``build/syn_pnr``. The reduced top is far past 40,000 cells, so
the layout is built unit by unit from the same configuration and SDC. A unit alone has thousands
of ports, so its die is sized for the pins at 10% utilization, and the pins use M4 and M6
horizontally and M5 and M7 vertically. ORFS needs about 18 GB for
60,000 cells on ASAP7, so run one unit at a time on a shared machine and start with the small
ones. Because the run takes hours, start it on a copy of the repository so that edits do not reach
it halfway:

::

   git archive HEAD | tar -x -C build/syn_pnr/src
   make -C build/syn_pnr/src pnr PNR_WORK=$PWD/build/syn_pnr PNR_UNITS="reach link"

The final timing at both corners, the routing and the DRC counts are in
``reports/asap7/afa_<unit>_small/base/6_finish.rpt`` and ``6_report.json``.

Results
-------

Each row is one unit at the reduced size, synthesized with the configuration above and timed at
the WC corner before placement, with inputs 20% into the period. Cells and area include the memory
macros. The time is the wall time of the two Yosys steps on a shared machine at ``nice -n 10``.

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

``afa_csr``, ``afa_spray``, ``afa_link`` and ``afa_ibuf`` were measured by
``make synth AFA_UNIT=<unit>``. ``afa_req`` and ``afa_reach`` were measured before the target took
its present form, by the ORFS ``synth`` and ``run`` targets with the same configuration and timing
script (``AFA_UNIT=req``, and for ``afa_reach`` the synthesis step of ``make pnr``).

Every failing path found so far is a CRC-32 computed in one cycle: ``stage2_crc`` in
``afa_req_build`` (256 bits a cycle, a chain of about 67 XOR cells) and ``beacon_crc`` in
``afa_reach`` (128 bits behind a decoder and a word multiplexer). ``afa_pkg::crc32_update`` was then a
bit-serial loop and mapped to a chain rather than a tree. It has since been rewritten as XOR trees,
and these two units have not been timed again. Both paths start at ``cfg``. The
``afa_reach`` path fails only with the 471 ps port budget, and from the ``afa_csr`` flop inside the
top it has about +100 ps.

What was not run
----------------

- Synthesis of the whole reduced top. It was stopped after 40 minutes, in ABC.
- Synthesis of the full-size build, at the top or per unit.
- Synthesis and timing of ``afa_pkt_in``, ``afa_isched``, ``afa_rxarb``, ``afa_reorder``,
  ``afa_ebuf`` and ``afa_esched``. The runs of ``afa_rxarb`` and ``afa_ebuf`` had started and not
  finished when this table was written, and the others had not started.
- Timing at the BC corner and hold checks. The synthesis report covers setup at WC only.
- ``make pnr`` was started for ``afa_reach``, ``afa_link`` and ``afa_rxarb`` on a copy of the
  repository. ``afa_reach`` had reached detailed placement when this was written, so there is no
  routed result, DRC count or post-route slack yet.
- The simulation of a synthesized netlist in Icarus.

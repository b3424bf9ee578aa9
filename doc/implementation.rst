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
   * - Memory macros
     - ``fakeram7_256x256``, ``fakeram7_2048x39``, ``fakeram7_256x32`` and ``fakeregfile_128x64``
       in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, ``GDS_ALLOW_EMPTY = fake.*``
   * - Corners
     - ``CORNER = WC``, ``CORNERS = WC BC``, each corner's library list including the macros
   * - Floorplan
     - ``CORE_UTILIZATION = 40`` (10 for a unit alone), ``PLACE_DENSITY = 0.55``,
       ``MACRO_PLACE_HALO = 2 2``

The RAM wrappers in ``rtl/lib`` map every array above 4,096 bits onto the four macros when
``SYNTHESIS`` is defined, so the flow meets no larger array. Two settings differ from the ORFS
defaults:

- FSM extraction is skipped (``-nofsm``). On the flattened reduced top it ran for over 30 minutes
  without finishing. The state machines keep the encoding written in the RTL.
- The memory limit is raised to 16,384 bits because Yosys turns the constant shift table of
  ``afa_pkt_in_crc`` (16 entries of 1,024 bits) into a ROM, which is then mapped to logic. Real RAMs
  still go through the wrappers.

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

``make synth`` runs the ORFS synthesis step on each unit at the reduced size, then times each
netlist at the slow corner (``WC``) with OpenSTA inside OpenROAD (``syn/timing_synth.tcl``). The
reduced top did not finish synthesis within 40 minutes on a shared machine (it was still in ABC),
so the units are built one at a time by default. You choose what is built with ``SYNTH_UNITS``
(``AFA_UNIT`` for one unit), and ``SYNTH_UNITS=top`` builds the whole top:

::

   make synth                         # all twelve units, one after the other
   make synth AFA_UNIT=req            # one unit
   make synth SYNTH_UNITS=top         # the reduced top
   make synth SYNTH_UNITS=top AFA_SIZE=FULL

The runs use ``nice -n 10`` and at most four threads (``FLOW_JOBS``). Each design gets its own
folders under ``build/syn``, named ``afa_<unit>_small`` (``afa_top_small`` for the top):

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - File
     - Contents
   * - ``results/asap7/<design>/base/1_2_yosys.v``
     - the netlist
   * - ``reports/asap7/<design>/base/synth_stat.txt``
     - cell count and area
   * - ``reports/asap7/<design>/base/timing_synth_summary.txt``
     - failing endpoints and worst slack per unit, printed at the end of each run
   * - ``reports/asap7/<design>/base/timing_synth_<unit>.txt``
     - the 20 worst paths into each unit in full
   * - ``logs/asap7/<design>/base/``
     - the Yosys and OpenROAD logs

The timing script sorts every endpoint into a unit by its hierarchical name (``u_ibuf.``,
``g_link[n].g_used.u_link.`` and so on), and a top-level output by its startpoint. In a unit built
alone every path belongs to that unit. Before placement the reset nets drive every flop with no
buffer tree, so the script leaves out the paths that start at ``rst_n`` and ``presetn``. No other
path is removed. Nets of high fanout are also unbuffered at this point, so expect a path through
such a net to improve in placement.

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

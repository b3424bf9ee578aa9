# Aedicule-FA

Aedicule-FA is an 800 Gb/s line-card fabric adapter for a cell-switched three-stage Clos fabric,
written in SystemVerilog. It cuts packets into cells, queues them in 2,048 credit-scheduled VOQs,
sprays each cell over the 24 fabric links that reach its destination, and at the destination
restores order per (source, class), reassembles the packets and queues them per egress port. The
core runs at 425 MHz on ASAP7.

```
             +-----------+   +----------+   +-----------+   +-----------+
 s_axis ---->| afa_pkt_in|-->| afa_ibuf |-->| afa_spray |-->| afa_link  |==> 24 links out
             +-----------+   +----------+   +-----------+   |   x 24    |
                   |  enqueue     ^ dequeue   ^    ^ status,  |           |
                   v  events      |           |    | credit   |           |
             +-----------+   +----------+     |    |          |           |
             |  afa_req  |-->|afa_isched|<----+    |          |           |<== 24 links in
             +-----------+   +----------+ credits  |          +-----------+
                   ^ credit counts ^               |                |
                   |               |         +-----------+    +-----------+
                   +-------------------------| afa_esched|<---| afa_rxarb |--> afa_reach
                                             +-----------+    +-----------+
                                                   ^ port full      | data cells
             +-----------+   +-----------+         |                v
 m_axis <----| afa_ebuf  |<->|afa_reorder|   afa_ebuf <-------------+
             +-----------+   +-----------+
             afa_csr: APB slave, clock-domain bridge, registers, interrupts
```

The specification is `doc/interface.rst`, with the register map in `doc/registers.rst` and the
credit protocol in `doc/credit.rst`. The architecture review and the test that covers each
finding are in `doc/design_review.rst`. Software sees the registers through `sw/afa_regs.h`.

## Features

Every unit below is built, instantiated in `afa_top` and exercised by a unit testbench and by the
two-instance top-level tests.

| Unit | What works today |
| --- | --- |
| `afa_pkt_in` | 2,048-bit ingress at one beat a cycle, system-port table and class map, admission drops at the first beat, cut-through cells, packing of up to three packets of at most 192 bytes, per-cell CRC-32, abort and over-length poisoning, refusal of classes at or above the class count and of aged-out destinations, counted in `DROP_CLASS` and `DROP_AGED` |
| `afa_ibuf` | two banks of single-port RAM with SECDED and write steering, read yield, duplicated SECDED next pointers, four interleaved lists per queue, 2,048 VOQs and 8 multicast queues, packet lengths announced 16 packets ahead of the head, multicast walks and sends by buffer, flush free path with a report of every cell it frees |
| `afa_req` | E and C tables written by events, paced status scanner and idle-to-backlogged priority queue, VOQ group table, dormancy count per VOQ and repeated status of dormant groups, early status once a group's arrivals since its last status reach `STATUS_STEP`, at most one per `STATUS_GAP` cycles |
| `afa_isched` | credit intake of one entry a cycle with session check, start rules with the idle-start overdraft, forfeit of the idle credit of dormant VOQs, class weights, stream lock, one cell a cycle from one VOQ behind any backlog, link slot reservation, multicast walked ahead into per-link descriptor FIFOs and moved to the new link when its link is lost, abandon and flush of unreachable destinations |
| `afa_spray` | per-destination round robin over eligible links, slot counts, sequence numbers per (destination, class), control lane, multicast flow-hash buckets, mesh loopback lane |
| `afa_link` x 24 | framing, CRC-16 and CRC-32 checks, flow control in headers and idle words, receive FIFO with rollback of bad cells, link state with hysteresis, counters |
| `afa_rxarb` | data and control cell arbiters, peer epoch reports, link register window |
| `afa_reach` | reachability rows replaced whole with timeout, peer epoch and generation, mesh beacons |
| `afa_reorder` | 2,048 contexts over two engine slices chosen by context parity, each with its own banked two-choice reorder store with stash and hold, release of up to four held cells with the arrival that fills a gap, gap and open-packet timeouts, resynchronization after resets, multicast reassembly in 32 entries with a counted drop when full |
| `afa_ebuf` | egress buffer with SECDED, reassembly, output queues per port and class, weighted output arbiter, three early staging slots that copy open packets as their cells are released, whole-packet check before the first beat, unpacking to lane zero, counted drop of a multicast group without a port |
| `afa_esched` | flow table applied eight entries a cycle, self-synchronizing adoption, 32 port shapers, idle-credit budget that no grant passes, packed credit cells with per-flow session echo, grants and resends only to reachable sources, resend after a learned per-source round trip |
| `afa_csr` | APB slave with clock-domain bridge, PSLVERR during core reset, mode and timer registers, session register, interrupts, ECC error injection |

## Build and test

You need Verilator 5.052, Icarus Verilog 13, slang, Verible, Yosys with `read_slang`, the
OpenROAD flow scripts with their ASAP7 platform in `$FLOW_HOME`, GNU make and Python 3.11. The Python
packages are pinned in `dv/requirements.txt`. The test command is:

```
python3 -m pip install -r dv/requirements.txt
make lint test elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size top with its checkers, and a Verible format check of every RTL file |
| `make test` | every pytest entry under `dv/`: the model self-tests, the unit testbenches (with both forms of the RAM wrappers, behavioural and as synthesized onto the macros), the two-instance top-level tests and the mutants, on Verilator with assertions on, in parallel |
| `make elab` | Yosys elaborates the full-size design (no latch allowed) and checks every net of the flattened reduced design (no undriven or multiply driven net, no combinational loop, no latch) |
| `make synth-check` | run by `make test` (`dv/syn/test_synth_check.py`): `make synth` on `afa_csr`, `afa_reach` and `afa_link` at the reduced size, a check of their timing summaries, and the csr unit tests on the `afa_csr` netlist in Icarus with the ASAP7 cell models (`doc/implementation.rst`) |
| `make model` | the rumur models of the credit protocol, outside CI (needs Debian's `rumur`) |
| `make perf` | the throughput cases on two full-size adapters through the fabric model, outside CI (`doc/performance.rst`) |
| `make perf-faults` | link-fault recovery and control-message loss on the same full-size environment, outside CI (`doc/performance.rst`) |
| `make synth`, `make synth-stat`, `make pnr` | synthesis with timing, a gate count per module, and place and route, in the OpenROAD flow, outside CI (`doc/implementation.rst`) |

`bash .ci/run` installs the Python packages and runs `make lint test elab`.

Unit testbenches run at the reduced size `afa_pkg::SIZE_SMALL` (8 links, 16 adapters, 4 ports,
512 buffers each way). Some reorder, isched and ebuf tests also run at full size. The top-level
tests connect two `afa_top` instances at the reduced size through a Python model of a three-stage
Clos fabric with Python peer adapters (`dv/top/test_top.py`, `test_top_faults.py`,
`test_top_features.py`, `test_top_spec.py` and `test_top_credit.py`), or back to back in direct mesh mode (`dv/top/test_mesh.py`). Short
versions of `make perf` and `make perf-faults` on the full-size environment also run in
`make test` (`dv/perf/test_perf.py` and `test_fault_full.py`). `dv/README.rst` describes the environment.

## Measured results

| Figure | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Ingress latency, first beat to first link word, empty VOQ holding credit | at most 48 cycles | 26 cycles (Clos), 26 to 28 cycles (mesh, 64 to 1,500 bytes), 26 cycles on a VOQ that holds credit again after 64 quiet VOQs forfeited theirs | `make test` (top `latency`, mesh `latency`, top `idle_credit_reclaimed`) |
| Egress latency, last word of the last cell to the first output beat | at most 40 cycles | 10 to 11 cycles for 64 to 9,216 bytes and packed cells (`ebuf` unit), 29 to 30 cycles at 9,216 bytes and 29 at 600 bytes (Clos), 23 to 24 cycles (mesh); 46 cycles for a long packet that completes while three other long packets are open | `make test` (`ebuf` unit `latency_and_throughput`, `latency_with_active_slots`; top `latency`, `egress_latency_jumbo`; mesh `latency`) |
| Delivered over offered, admissible uniform, permutation and hot-spot traffic, 24 links | at least 99 percent at 800 Gb/s | 9,216-byte and permutation mixed packets: 1.005 to 1.035 of offered (all pass); uniform and hot-spot mixed packets: 0.990 and 0.992 overall, 0.966 to 0.982 toward an adapter; 200-byte packets at the interface's 680 Gb/s: 0.989 uniform, 0.871 permutation, 0.841 hot-spot; over 20,471-cycle windows | `make perf` |
| The same with four failed links | at least 99 percent | spread over planes or all four in one plane: 9,216-byte and permutation mixed packets pass except `hotspot-9216-spread` (0.965 toward one adapter); uniform mixed 0.986 and 0.987, hot-spot mixed 0.990 and 0.998 overall (0.966 to 0.989 toward an adapter); uniform 200-byte 0.969 and 0.973, with gap timeouts at the adapter that lost the links in `uniform-200-spread` | `make perf` |
| One VOQ with back-to-back packets | one cell a cycle | 1.000 cells a cycle behind 1,000 queued packets of 200 bytes, 257 bytes and mixed sizes; 1.000 of the reduced build's link capacity at the top | `make test` (`isched` unit `backlog_*`, top `one_voq_line_rate`) |
| Multicast over all links, no unicast load | at least 0.9 cells a cycle | 0.977 (flows of eight classes), 0.987 (one class) | `make test` (`isched` unit `multicast_rate_*`, full size) |
| Link exclusion after a link-down indication | within 32 cycles | 0 cycles at 24 links under 0.8 of 800 Gb/s (pcs_ok, lost words, corrupt cells); 0 to 3 cycles on the reduced build | `make perf-faults`, `make test` (top `link_fault_*`, `multicast_pinned_link`) |
| Stream resume after a link failure | gap timeout plus 1 us | 24 links at 0.8 of 800 Gb/s: at most 1,980 cycles (pcs_ok) and 1,935 (lost words) against 2,125, 2,355 for corrupt cells (miss, see known issues); at 0.6 at most 2,022; reduced build: at most 718 cycles against 1,025 (gap timeout 600) | `make perf-faults`, `make test` (top `link_fault_*`) |
| Control-message loss on a backlogged VOQ | at most one refresh period of its rate | 24 links: -5,120 to 1,024 bytes for a lost or corrupted status or credit, against 28,336; reduced build: 2,048 bytes for a lost or corrupted status, 0 for a credit, against 8,269 | `make perf-faults`, `make test` (top `control_loss`) |
| Control share of link words, four links down | reported | sent and received by the RTL adapter: 0.077 and 0.091 at 16 adapters (`uniform-mix-spread`), 0.141 and 0.166 at 64 (`control-64-spread`), 0.188 and 0.226 at 256 (`control-256-spread`) | `make perf` |
| Credit protocol model checking | no violation | the 4 models pass and the 12 counter-variants fail as they must, about 9 minutes in all | `make model` |

## Known issues

Each line is a test that fails, a target that is missed or a feature not yet built, with its
reason. A test that fails here is marked as an expected failure in pytest with the same reason, so
it runs in every CI pass without failing it.

- **Throughput at 800 Gb/s:** 11 of the 27 throughput cases of `make perf` reach 99 percent (every
  9,216-byte case but hot-spot with spread failures, and every permutation case with mixed
  packets). Uniform and hot-spot mixed packets reach 0.986 to 0.992 overall but 0.966 to 0.982 of
  what is offered toward one adapter, and the cause is not yet separated. With 200-byte packets a
  packet is charged 256 bytes of credit and the shapers earn 256 bytes a cycle, so credit leaves no
  margin (uniform 0.969 to 0.989); permutation and hot-spot 200-byte cases reach 0.870 and 0.841,
  with one destination adapter at 0.60 to 0.81 of its offered rate. A single reorder context with
  most cells out of order is taken at 0.816 cells a cycle, because all its work falls in one engine
  slice (`reorder` unit `single_context_rate`, expected failure). The short CI versions
  (`dv/perf/test_perf.py`, `test_throughput_short`) run as expected failures.
- **Failed links at 64 adapters:** since the fabric names a destination on only as many of a
  source's links in a plane as the destination has there (`doc/interface.rst`, which lifted the
  one-plane case from 0.105 to 0.964 toward the adapter that lost the links), `control-64-spread`
  delivers only 0.569 of what is offered toward that adapter, with 689 gap timeouts, against 0.907
  with a row per plane. The cause was not found.
- **256 adapters:** `control-256-spread` delivers 92 Gb/s into one RTL adapter and 212 into the
  other, 0.576 of what is offered. Each 200-byte packet of the 240 low-rate flows takes a whole
  2,048-byte credit, so the shapers' credits run out (`credit-16-lowflows`: 0.56 toward each
  adapter, against 0.99 with the same bytes in 2,048-byte packets, and `control-256-wide` 0.997 at
  256 adapters). With the low-rate peers silent,
  `control-256-quiet` delivers all of its offered load but counts age-out flushes during traffic,
  because the 256-adapter table writes take longer than `AGE_OUT`. This is the grant rule of
  `doc/credit.rst`, not the control load.
- **Stream resume after corrupt cells (24 links):** in `link-corrupt` of `make perf-faults`, at 0.8
  of 800 Gb/s, streams toward the adapter whose link delivers corrupt cells resume up to 2,355
  cycles after the start of their gap timer, against the gap timeout plus 1 us (2,125). Failures
  by `pcs_ok` and by lost words, and all three at 0.6, meet the bound.
- **Skew and gap hold:** top `skew_and_gap_hold` (review row B3) loses one packet to a gap timeout
  under 2 us of skew since the early statuses and the learned resend round trip were combined. Each
  alone passes, and the cause was not isolated (expected failure).
- **Egress latency with open long packets:** a long packet that completes while three other long
  packets are still receiving cells takes 46 cycles from its last cell to its first beat, against
  40, because the three early staging slots are taken (`ebuf` unit `latency_with_active_slots`,
  expected failure). Every other measured case takes 10 to 30 cycles.
- **Multicast:** a link held in XOFF holds back the rest of its class once 32 cells wait for it.
  The multicast rate is measured in the `isched` unit only, not at the top. A flow whose link is
  lost starts on its new link only after `SKEW_HOLD` (850 cycles by default).
- **Reduced-build defaults:** the default `IDLE_BUDGET` (4,608 units) exceeds the reduced build's
  512-buffer egress buffer, and the reduced `DEPTH_LIMIT` (256 cells) cannot hold a refresh
  period's request at the reduced link rate. The top-level tests that depend on them set both.
- **Timing:** before placement, at the slow corner, the reduced top meets 2,353 ps on all of its
  381,161 endpoints (worst +176 ps, in `afa_reorder`, at revision 21e5d87), and at full size each
  of the twelve units meets it alone with its inputs budgeted 20% of the period (`make synth`,
  table in `doc/implementation.rst`). The smallest margins are `afa_isched` (+52 ps, from the input
  `pick.dest_ok`, which inside the top comes from a flop) and `afa_esched` (+110 ps). The timing
  removes the buffers of synthesis and buffers again, as placement will, and models no wire. No
  unit is routed, and hold at the fast corner is not checked.
- **Mutants:** of the 30 drawn faults in `dv/mutants/mutants.tsv`, 24 run in CI and all 24 are
  caught. Five are proved equivalent (m20 and m27 by Yosys equivalence passes, m18, m21 and m26
  by eqy, m18 before the decision split of the reorder slice) and one (m24) is waived on a written argument that its condition cannot occur. The reasons
  are in `dv/mutants/test_mutants.py`.
- **Ingress latency at full size:** the 26 cycles above were measured on the reduced build. At full
  size the reworked `afa_isched` visits 16 VOQ groups a cycle, so a new start can come up to 16
  cycles later, and no full-size test measures the latency.
- **Coverage and formal proofs:** not yet in CI.
- **Register file read beside a write:** no view of `fakeregfile_128x64` says what a read returns
  when it meets a write of the same row. The unit and pair-top tests pass with that word random
  (`dv/unit/lib/units_as_synthesized.py --collision unknown`, outside CI, `dv/README.rst`), which
  shows that no tested path uses it, but it is not proved.
- **Both pointer copies uncorrectable:** the affected list lane of the ingress buffer is lost until a
  core reset, reported by an interrupt event.
- **Reorder limits:** during the skew hold, arrivals more than 2,048 sequence numbers from the first
  are dropped, and the 3-bit purge tag can repeat after eight peer resets within one purge walk.
- **CI time:** `bash .ci/run` took 16 min 55 s on 8 cores on a clean clone, while two synthesis runs
  shared the machine, against an aim of ten. The synthesis check inside `make test` takes about
  3 minutes of it.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design: `afa_pkg.sv`, interfaces in `rtl/if/`, RAM and synchronizer wrappers and the SECDED codec in `rtl/lib/`, checker modules in `rtl/check/`, file lists `afa_top.f` and `afa_check.f` |
| `dv/` | unit testbenches in `dv/unit/`, top-level testbenches in `dv/top/`, the Python reference and fabric models in `dv/model/`, the mutants in `dv/mutants/`, test inputs in `dv/tests/cases/` |
| `doc/` | specification (`interface.rst`, `registers.rst`, `credit.rst`), unit guides, design review and implementation guide |
| `model/` | rumur models of the credit protocol |
| `syn/` | elaboration script, flow configuration and constraints |
| `sw/` | register header |

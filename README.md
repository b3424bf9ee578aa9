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
| `afa_pkt_in` | 2,048-bit ingress at one beat a cycle, system-port table and class map, admission drops at the first beat with every cell of the earlier packets counted as taken, cut-through cells, packing of up to three packets of at most 192 bytes, per-cell CRC-32, abort and over-length poisoning, refusal of classes at or above the class count and of aged-out destinations, counted in `DROP_CLASS` and `DROP_AGED` |
| `afa_ibuf` | two banks of single-port RAM with SECDED and write steering, read yield, duplicated SECDED next pointers, four interleaved lists per queue, 2,048 VOQs and 8 multicast queues, packet lengths announced 16 packets ahead of the head, multicast walks and sends by buffer, flush free path with a report of every cell it frees, `RESERVE` kept at 43 or more so that every admitted packet finds a buffer for each cell |
| `afa_req` | E and C tables written by events, paced status scanner and idle-to-backlogged priority queue, VOQ group table, dormancy count per VOQ and repeated status of dormant groups, early status once a group's arrivals since its last status reach `STATUS_STEP`, at most one per `STATUS_GAP` cycles |
| `afa_isched` | credit intake of one entry a cycle with session check, start rules with the idle-start overdraft, forfeit of the idle credit of dormant VOQs, class weights, stream lock with a standby slot that takes the stream at the owner's packet boundary, one cell a cycle toward one destination from one VOQ or several behind any backlog, link slot reservation, multicast walked ahead into per-link descriptor FIFOs and moved to the new link when its link is lost, abandon and flush of unreachable destinations, destination age-out timed only while the block runs |
| `afa_spray` | per-destination round robin over eligible links, slot counts, sequence numbers per (destination, class), control lane, multicast flow-hash buckets, mesh loopback lane |
| `afa_link` x 24 | framing, CRC-16 and CRC-32 checks, flow control in headers and idle words, receive FIFO with rollback of bad cells, separate outputs for data and control cells so that a waiting control cell never stops the data behind it, link state with hysteresis, counters |
| `afa_rxarb` | one data cell a cycle, two control lanes into status, credit and reachability queues that drop and count what finds them full, peer epoch reports, link register window |
| `afa_reach` | reachability rows replaced whole with timeout, peer epoch and generation, mesh beacons |
| `afa_reorder` | 2,048 contexts over two engine slices chosen by context parity, each with its own banked two-choice reorder store with stash and hold, release of up to four held cells with the arrival that fills a gap, drain scans carried on arrivals of the same context so that one context takes one cell a cycle, a free tag at every peer reset while the purge walks of earlier tags run, a timer scan with a guaranteed turn ahead of the follow-on queue, gap timeouts timed from the oldest held cell and skipping every overdue gap, with two tracked runs and two 256-bit maps of held cells and run starts a context, open-packet timeouts, resynchronization after resets, multicast reassembly in 32 entries with a counted drop when full |
| `afa_ebuf` | egress buffer in four single-port banks with SECDED and skip pointers, so that a completed packet is read two cells a cycle, reassembly, output queues per port and class, `port_full` per port and for every port at a low buffer level, weighted output arbiter, three early staging slots that copy the open packets with the most cells as their cells are released and pass to a leading packet, whole-packet check before the first beat, unpacking to lane zero, counted drop of a multicast group without a port, refusal of a unicast packet whose flow has taken its grants and `POLICE_START` (counted in `POLICE_DROPS`), an open packet freed at its 37th cell |
| `afa_esched` | one status cell taken every cycle beside grant picks and decisions, flow table applied eight entries a cycle through banks with status and grant ports, self-synchronizing adoption, 32 port shapers, idle-credit budget that no grant passes, packed credit cells with per-flow session echo, grants and resends only to reachable sources, resend after a learned per-source round trip |
| `afa_csr` | APB slave with clock-domain bridge, PSLVERR during core reset, mode and timer registers, session register, interrupts, ECC error injection |

## Build and test

You need Verilator 5.052, Icarus Verilog 13, slang, Verible, Yosys with `read_slang`, the
OpenROAD flow scripts with their ASAP7 platform in `$FLOW_HOME`, GNU make and Python 3.11. The Python
packages are pinned in `dv/requirements.txt`. The test command is:

```
python3 -m pip install -r dv/requirements.txt
make lint test elab formal COVERAGE=1
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size top with its checkers, the same on the layout-size top (`make lint-layout`, with the width and unused-bit warnings of the reduced build off), and a Verible format check of every RTL file |
| `make test` | every pytest entry under `dv/`: the model self-tests, the unit testbenches (with both forms of the RAM wrappers, behavioural and as synthesized onto the macros), the two-instance top-level tests and the mutants, on Verilator with assertions on, in parallel. With `COVERAGE=1` every testbench is built with line, branch and cover-point coverage, and the run then fails when less than 90 percent of the RTL lines or branches (checkers excluded) were hit or a cover point of `rtl/check` was not hit (`dv/README.rst`) |
| `make elab` | Yosys elaborates the full-size design (no latch allowed) and checks every net of the flattened design at `SIZE_SMALL` and at `SIZE_LAYOUT` (no undriven or multiply driven net, no combinational loop, no latch) |
| `make synth-check` | run by `make test` (`dv/syn/test_synth_check.py`): `make synth` on `afa_csr`, `afa_reach` and `afa_link` at the reduced size, a check of their timing summaries, and the csr unit tests on the `afa_csr` netlist in Icarus with the ASAP7 cell models (`doc/implementation.rst`) |
| `make formal` | SymbiYosys proofs at small sizes of the RAM wrapper's collision rule, the two free lists, the credit intake with both bounds on C − Q, the egress output, the delivery order of a reorder slice, the reorder timer scan and the bound from a reorder timer expiry to its decision, and the cover tasks that show the reorder and credit proofs reach deliveries and credits (`dv/README.rst`); `make formal-long` runs the progress proof of a reorder slice, outside CI; `make formal-faults` plants the deliberate test faults of `formal/faults.tsv` and expects each proof to fail |
| `make coverage` | the same as `make test COVERAGE=1`, which CI runs |
| `make model` | the rumur models of the credit protocol, outside CI (needs Debian's `rumur`) |
| `make perf` | the throughput cases on two full-size adapters through the fabric model, outside CI (`doc/performance.rst`) |
| `make perf-faults` | link-fault recovery and control-message loss on the same full-size environment, outside CI (`doc/performance.rst`) |
| `make gate` | synthesis of the reduced top without timing, then a reset check from X in Icarus and a two-adapter packet test in Verilator on its netlist, outside CI (`doc/implementation.rst`, `dv/README.rst`) |
| `make synth`, `make synth-stat`, `make ports`, `make pnr` | synthesis and slow-corner timing of every unit at full size and of the reduced top, four at a time, failing on any failing endpoint; a gate count per module; the ports and port bits of each unit built alone, and place and route of each unit at its layout size, checked by `syn/check_pnr.py` (`make pnr-check`), in the OpenROAD flow, outside CI (`doc/implementation.rst`) |

`bash .ci/run` installs the Debian package of any tool that is missing (Verilator, Yosys, Icarus
Verilog, ccache, the compiler and Python's pip), installs the pinned Python packages and runs
`make lint test elab formal COVERAGE=1`. Debian 13 packages no slang, Verible, SymbiYosys, Yices or
Bitwuzla, and its Verilator (5.032), Icarus Verilog (12) and Yosys (no `read_slang`) are too old
for the build, so the script stops with the name and source of each such tool that it does not
find. `$FLOW_HOME` must hold the OpenROAD flow scripts, because `make elab` and `make synth-check`
use them.

Unit testbenches run at the reduced size `afa_pkg::SIZE_SMALL` (8 links, 16 adapters, 4 ports,
512 ingress and 2,048 egress buffers). Some reorder, isched and ebuf tests also run at full size, and the req,
rxarb and esched tests also at the layout size `SIZE_LAYOUT` (2 links, 64 VOQs, 64 flows). The
top-level tests connect two `afa_top` instances at the reduced size through a Python model of a three-stage
Clos fabric with Python peer adapters (`dv/top/test_top.py`, `test_top_faults.py`,
`test_top_features.py`, `test_top_spec.py`, `test_top_credit.py`, `test_top_review.py` and `test_top_buffer.py`), or back to back in direct mesh mode (`dv/top/test_mesh.py`). Short
versions of `make perf` and `make perf-faults` on the full-size environment also run in
`make test` (`dv/perf/test_perf.py` and `test_fault_full.py`). `dv/README.rst` describes the environment.

## Measured results

| Figure | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Ingress latency, first beat to first link word, empty VOQ holding credit | at most 48 cycles | 26 cycles (Clos), 26 to 28 cycles (mesh, 64 to 1,500 bytes), 26 cycles on a VOQ that holds credit again after 64 quiet VOQs forfeited theirs; at full size 26 to 39 cycles on four VOQs beside 0.8 load on other VOQs, with `IDLE_BUDGET` sized so that every flow can hold its idle credit (run with the dormancy clear mended, at 73d0f8a; the entry passes at this revision, `doc/performance.rst`) | `make test` (top `latency`, mesh `latency`, top `idle_credit_reclaimed`, full-size `ingress_latency` in `dv/perf/test_perf.py`) |
| Egress latency, last word of the last cell to the first output beat | at most 40 cycles | 10 to 11 cycles for 64 to 9,216 bytes and packed cells, 13 cycles or less with 3, 4, 8 and 16 jumbo packets open toward one port, 29 cycles for a jumbo packet that completes before slower packets with nearly as many cells (46 with two banks), at most 10 beside paced sources and no idle output cycle while a complete packet waits (`ebuf` unit, four banks read two cells a cycle); 27 and 29 cycles at 9,216 bytes and 28 at 600 bytes (Clos), 23 to 24 cycles (mesh); at full size, A's own 7,168 to 9,216-byte packets through a fabric without skew, worst of each of 8 runs of 24 packets 27 to 43 cycles at the testbench's seed, median 27 in every run, one packet at 43 (miss, see known issues) | `make test` (`ebuf` unit `latency_and_throughput`, `latency_with_active_slots`, `latency_with_paced_sources`, `latency_behind_advanced_slots`, `weights_with_paced_sources`, `weights_with_open_packets`; top `latency`, `egress_latency_jumbo`; mesh `latency`; full-size `egress_latency_full` in `dv/perf/test_perf.py`) |
| Delivered over offered, admissible uniform, permutation and hot-spot traffic, 24 links | at least 99 percent at 800 Gb/s | every 9,216-byte and mixed-packet case passes (1.026 to 1.045); 200-byte packets at the interface's 680 Gb/s: uniform 0.991 (0.983 toward B, miss), permutation 0.981 (0.971 toward B, miss), hot-spot 0.995 (0.989 toward the hot spot, miss); one class of permutation traffic 0.972 (200-byte, miss, with 4 packets refused at a peer's `DEPTH_LIMIT`) and 1.030 (mixed); `credit-16-lowflows` 1.008; 20,000-cycle windows, one run of `make perf` at 18ec056 (`doc/performance.rst`, Results, gives the earlier run at 5d98d9d) | `make perf` (`doc/performance.rst`) |
| The same with four failed links | at least 99 percent | spread over planes or all four in one plane: every mixed-packet and 9,216-byte case passes; 200-byte uniform 0.995 and 0.993 (0.990 and 0.985 toward one adapter, miss), permutation 0.988 and 0.982 (0.963 toward A in `-spread`, miss), hot-spot 0.993 and 0.994 (0.982 and 0.985 toward the hot spot, miss); one class of permutation traffic 1.028 (mixed) and 0.976 (200-byte, miss); at 64 adapters `control-64-spread` 1.033 with 1 control cell dropped in the window; at 256 adapters `control-256-spread` 0.987 (0.982 and 0.976 toward A and B) with no loss, failing on 10 and 19 control cells dropped in the window at full receive queues; at 64 adapters with 200-byte packets 0.998 (`control-64-200-spread` and `-plane`), failing on control cells dropped at full receive queues; one run of every case at 18ec056 | `make perf` |
| One VOQ with back-to-back packets | one cell a cycle | 1.000 cells a cycle behind 1,000 queued packets of 200 bytes, 257 bytes and mixed sizes; 1.000 of the reduced build's link capacity at the top | `make test` (`isched` unit `backlog_*`, top `one_voq_line_rate`) |
| Several VOQs toward one destination, backlogged | one cell a cycle, turns shared fairly | 1.000 cells a cycle from four VOQs of one stream and from 16 VOQs in four streams, with 200-byte, 257-byte and mixed packets; every VOQ within 21 cells of an even share of 2,000 cycles (4 to 21 by case, 34 to 50 allowed), the same at full size with 200-byte and mixed packets | `make test` (`isched` unit `one_destination_*`) |
| One reorder context, cells out of order over the links | one cell a cycle | 1.000 cells a cycle with no intake stall at full size; at the reduced size 1.000 with the store and timer RAMs forwarding a written row (the test fails below 0.98); eight contexts 0.998 (reduced) and 1.000 (full size) | `make test` (`reorder` unit `single_context_rate`, `sustained_rate_spread`) |
| Multicast over all links, no unicast load | at least 0.9 cells a cycle | 0.977 (flows of eight classes), 0.987 (one class), 0.929 with packets of 200 to 9,216 bytes; at the top 0.941 and 0.943 cells a cycle from A and B with every copy delivered over 100,541 cycles | `make test` (`isched` unit `multicast_rate_*`, full size), `make perf` (`multicast-mix-up`) |
| Link exclusion after a link-down indication | within 32 cycles | 0 cycles at 24 links under 0.8 of 800 Gb/s for pcs_ok, lost words and corrupt cells (2 cycles for corrupt cells before every stream was opened first); 0 to 3 cycles on the reduced build | `make perf-faults`, `make test` (top `link_fault_*`, `multicast_pinned_link`) |
| Stream resume after a link failure | gap timeout plus 1 us | 24 links at 0.8 of 800 Gb/s: at most 1,935 cycles (lost words) and 2,032 (corrupt cells) against 2,125, and 1,943 for pcs_ok in the CI case `link-pcs`, both with every stream opened before the load (2,231 with the load started from reset, because the cells held for `SKEW_HOLD` at each context's start still wait at the egress at the failure, `doc/performance.rst`); at 0.6 at most 1,894; reduced build: at most 718 cycles against 1,025 (gap timeout 600) | `make perf-faults`, `make test` (top `link_fault_*`) |
| Control-message loss on a backlogged VOQ | at most one refresh period of its rate | 24 links: -5,120 to 1,024 bytes for a lost or corrupted status or credit, against 28,336; reduced build: 2,048 bytes for a lost or corrupted status, 0 for a credit, against 8,269 | `make perf-faults`, `make test` (top `control_loss`) |
| Control share of link words, four links down | reported | sent and received by the RTL adapter: 0.084 and 0.090 at 16 adapters (`uniform-mix-spread`), 0.141 and 0.148 at 64 (`control-64-spread`), 0.213 and 0.211 at 256 (`control-256-spread`), one run at 18ec056 | `make perf` |
| Credit protocol model checking | no violation | the 4 models pass and the 13 counter-variants fail as they must, about 24 minutes in all on a shared machine at a load average of 30 to 45, and again after the status intake change at 456d9b0 in about 6 minutes at a load average of 8 to 11 | `make model` |
| Reorder start under 2 us of path skew | no packet lost | 24 contexts started under skew, largest arrival skew 995 cycles, none lost | `make test` (top `skew_at_context_start`, `skew_and_gap_hold`) |
| Formal proofs at small sizes | every proof decided and passing | the 12 proofs and cover tasks of `make formal` pass (RAM wrapper in both forms, both free lists, credit intake, both C − Q bounds, egress output, reorder delivery order, reorder timer scan, the bound from a reorder timer expiry to its decision, and the covers that show deliveries and credits reached) in 7 min 39 s with two at a time beside a synthesis run and a full-size simulation, the reorder expiry task the longest at 352 s (190 s in an earlier run beside one synthesis run), against an aim of 5 min; the reorder progress proof of `make formal-long` is decided at depth 38 and fails (miss, see known issues); every one of the 21 deliberate test faults makes its proof fail, f17 on the expiry proof in 227 s run alone (under the load of CI and `make perf` it once reached the 900 s limit of a task, which fails the target) | `make formal`, `make formal-long`, `make formal-faults` |
| RTL coverage of the tests, checkers excluded | at least 90 percent of lines and of branches, every cover point of `rtl/check` | 99.5 percent of lines (3,013 of 3,029) and 98.3 percent of branches (2,102 of 2,138), and 137 of 137 cover points, in the clean-clone run of `.ci/run` at 615cf14 (per-unit figures from the run at cf10c9f in `dv/README.rst`, Coverage) | `make test COVERAGE=1` |
| CI time, `bash .ci/run` on a clean clone with an empty HOME | about half an hour on 8 cores, well inside two hours on 2 | 27 min 30 s on 8 cores at 615cf14 (111 CPU-minutes), with a `make perf` run of two simulations beside it, passing; on 2 cores 46 min 16 s at b75ef20 with 90 CPU-minutes, not measured again since the tests grew | `.ci/run` |

## Known issues

Each line is a test that fails, a target that is missed or a feature not yet built, with its
reason. A test that fails here is marked as an expected failure in pytest with the same reason, so
it runs in every CI pass without failing it.

- **Throughput at 800 Gb/s:** in one `make perf` run at 18ec056, 28 of the 44 cases pass. Every
  9,216-byte case and every uniform, permutation and hot-spot case with mixed packets reaches 99
  percent overall and toward A and B. The 200-byte cases miss toward one adapter: uniform 0.991 to
  0.995 overall and 0.983 to 0.990 toward one adapter, hot-spot 0.993 to 0.995 and 0.982 to 0.989
  toward the hot spot A, permutation 0.981 (`-up`, 0.972 and 0.971 toward A and B), 0.988
  (`-plane`) and 0.982 (`-spread`, 0.963 toward A). In `permutation-200-up` the receive arbiters of
  A and B take a data cell in 0.989 and 0.978 of cycles with about 23 links waiting on each, so the
  single data lane of `afa_rxarb` is the limit (`doc/performance.rst`), and the permutation cases
  are lower than the 0.994, 0.984 and 0.965 of the run at 5d98d9d. Which change between the two
  revisions costs that was not measured. None of these cases loses a packet. In CI
  (`dv/perf/test_perf.py`) `uniform-mix-up` is a plain test over a 6,000-cycle window, and
  `uniform-200-up` and `control-256-spread` are strict expected failures that fail CI on a lost,
  damaged or dropped packet.
- **Link failure soon after the traffic starts:** every reorder context holds its first cells for
  `SKEW_HOLD` (1,275 cycles), and at 0.8 load the egress needs over 5,000 cycles to drain them.
  A link that fails 3,000 cycles after the load starts from reset delays the resume of the streams
  toward an RTL adapter by that backlog, up to 2,231 cycles against 2,125 in `link-pcs` at
  8b86536, which started its load from reset as `AFA_FAULT_OVERRIDE='{"open_first": false}'` does
  now (2,266 at 5c2cbf4, the merge that raised `SKEW_HOLD` from 850). The CI case opens every
  stream before its load and passes (1,943).
- **One class of permutation traffic:** in the `make perf` run at 18ec056 the `onecontext` cases
  deliver 0.972 (200-byte, 0.959 and 0.963 toward A and B, miss, with 4 packets refused at peer
  3's `DEPTH_LIMIT`, which the specification allows and the case counts as a problem) and 1.030
  (mixed) with every link up, and 1.028 (mixed) and 0.976 (200-byte, 0.971 toward A, miss) with
  four links of A failed (0.998 and 0.982 for the 200-byte cases at 5d98d9d). At 8b86536 the
  shortfall of `onecontext-200-spread` lay on A's sending side toward B and in A's own receive
  XOFF, and which stage of A's sending side loses the rest with 20 links was not measured.
- **Multicast at the top:** with 256 cells a link queue, A and B send 200 to 9,216-byte
  multicast at 0.933 and 0.947 cells a cycle of 0.944 offered, with every copy delivered and no
  drop (`multicast-mix-up`). Over 20,592 cycles the case misses 0.99 toward B (0.987 at 5d98d9d and at 18ec056), because the
  bytes waiting at A and in transit grew and the window-edge rule counts one packet per source,
  while a multicast source has a packet in progress on each of its links. Over 100,541 cycles it
  passes (0.998 and 0.997). With link 9 of A failed beside unicast (`multicast-mix-fail`), 6
  packets are lost in 6 streams, each with a cell on the failed link, as the specification allows
  for a link failure. The 36 lost before were lost by the fabric model, which moved every multicast
  flow of a plane when one member link failed. At afd65c8 the case failed on the ratio over
  every destination (0.989), and at 5d98d9d it passes (0.993). As the specification requires, a
  link in XOFF holds back the rest of its class once 256 cells wait for it, and a link that takes
  over a bucket sends no multicast for `SKEW_HOLD` (first cell 1,300 cycles after the failure in
  `multicast-pinned`). `afa_isched` with the doubled queue meets timing at full size (see Timing
  below).
- **Control cells at 64 and 256 adapters:** control cells now leave each link for control queues
  as soon as they are whole, and `afa_esched` takes a status cell in every cycle, so a control cell
  no longer holds back the data behind it. `control-256-spread`, which lost 91 packets to gap
  timeouts before, loses none in the `make perf` run at 18ec056, delivering 0.987 (0.982 and
  0.976 toward A and B). The short CI case of `control-256-spread` still runs as an expected
  failure. At start-up and in bursts more than one status cell a cycle can reach an adapter, and a
  full status queue of `afa_rxarb` then drops and counts the cell, as the specification allows.
  The perf cases count a control cell dropped inside the window as a problem, so
  `control-256-spread` fails on 10 and 19 status cells dropped in its window (65 and 122 in the
  run, the status queue at 31 of its 32 cells), and in the same run `control-64-200-spread`
  delivers 0.998 and fails on 174 and 279 dropped control cells, `control-64-200-plane` 0.998 on
  26 and 1,201, `control-64-spread` 1.033 on 1 and `control-256-wide` 1.025 on 9. The target of no
  dropped control cell at 256 adapters with
  200-byte low-rate flows is therefore not met. The cause of the loss was status cells at the
  head of the links: at 0.83 control cells a cycle, 9.5 of A's 20 links held a status cell that
  `afa_esched` could not take, the links were in their own XOFF for 38 percent of link cycles, and
  cells of one stream reached A up to 2,326 cycles apart against a gap timeout of 1,700
  (`doc/performance.rst`, "Loss at 256 adapters"; top `data_behind_status_load`).
- **Egress latency of a jumbo packet at full size (miss):** `egress_latency_full` sends A's own
  7,168 to 9,216-byte packets one at a time over a fabric that adds no skew. The worst packet of
  each of the 8 runs leaves 27 to 43 cycles after its last cell at the testbench's fixed seed, the
  median of every run is 27, and one packet of 192 takes 43 (strict expected failure). The egress
  admission by flow credit looks up the flow of a start while its cell arrives and adds no cycle
  to the releases (`doc/egress.rst`, Admission by flow credit), and a build with the check taken
  out gives the same latency for every run. The slow packet's last cells ended 5 to 7 cycles late
  on their own links, behind other data cells and a credit cell, and the remaining cycles lie
  after the arbiter, in the release of the cells that the reorder engine held.
- **Test that fails since the status intake change:** with the status intake of every cycle and
  four cut tokens a credit in `afa_esched`, the top test `skew_and_gap_hold` carries 63.0 bytes a
  cycle against the 70.6 it asks, and 65.8 with `IDLE_BUDGET` at 1,888 instead of its reset value
  of 1,024 (a copy of an earlier revision with the earlier `afa_esched` passes). Its cause is not isolated, and it is not the lost dormancy clear of `afa_req` that made
  the full-size `ingress_latency` miss before (that test now passes, 26 to 39 cycles). Strict
  expected failure.
- **Multicast copies gathered on one link of a member:** `multicast_gathered_link_hashed` places the
  copies of four multicast flows of B on link 0 of A, and the unicast cells on that link wait
  behind them past `GAP_TIMEOUT` and are lost (110 packets). The adapter needs the fabric to keep
  the copies on one receive link within that link's rate beside its unicast share
  (`doc/interface.rst`, Multicast cells). Strict expected failure.
- **Multicast relink after two link faults:** the relink of a lost link's multicast queue keeps
  each class's packets whole and in order on the links that stay, and two sequences of several
  link faults are known to stop it, found by reading the relink and not yet tested. If the link
  that a relinked packet is being written to is lost while its queue is full, the relink waits
  for good. If two lost links come back up and hold buckets again before their relinks, while
  each still holds the rest of a packet it had started to send, their relinks can hand cells to
  each other for good. Either stops multicast from the adapter until reset. Cells of a packet
  abandoned on a lost link are sent rather than freed when that link holds a bucket again by then,
  so the receiver discards them and `ABANDONED_CELLS` counts fewer cells than were abandoned.
- **Source that ignores its credit:** the destination refuses a flow's packets beyond its grants
  since its adoption and `POLICE_START` (`doc/egress.rst`, Admission by flow credit), and the
  flood of `source_ignores_credit_toward_a` now costs B and peer 3 nothing. Two limits remain. A
  flow whose grants go unused, because its cells were lost or its idle credit was forfeited, keeps
  them up to `POLICE_CEILING` (by default the buffers above `RESERVE`, 24,416 units at full size)
  and can later send that much beyond its credit once (`doc/design_review.rst`, S4). The defaults
  of `POLICE_START` and `POLICE_CEILING` rest on the reasoning in the egress guide and on the
  reduced-size tests, and no full-size run measures the credit a flow holds at its adoption or
  between a grant and the release of its cells. The key map of the check holds one entry per
  source, port and class, four 11-bit entries to a word, 16,384 words of 44 bits (128 register
  files) at full size.
- **Timing:** before placement, at the slow corner, the reduced top met 2,353 ps on all of its
  381,161 endpoints at revision 21e5d87 (worst +176 ps, in `afa_reorder`), and it has not been
  timed again since. At full size `afa_esched` with its status intake of every cycle and two-port
  flow banks meets it with +51 ps on 43,922 endpoints (`make synth AFA_UNIT=esched
  AFA_SIZE=FULL` at db1cc7c, 293,180 cells, 188 `fakeregfile_128x64` macros), the worst path from
  the charge port of a status lane into the charge sum of a shaper. At 327c5a5 it failed by
  -424 ps on 966 endpoints, because the spend of a port came late from the 32-port pick of the
  flow lists and then passed the balance adder and its clamp. The shaper now works out the
  clamped balance for each value of the spend and of `port_full` from registers and lets those
  two select one, which a Yosys equivalence check shows leaves the shaper unchanged
  (`doc/implementation.rst`, Full-size units). At `SIZE_LAYOUT` the same unit meets the clock
  with +246 ps on 37,544 endpoints (`make synth AFA_UNIT=esched AFA_SIZE=LAYOUT` at db1cc7c,
  251,824 cells). `afa_ebuf` with
  four banks and the admission by flow credit meets it at full size with +207 ps on 134,719
  endpoints (`make synth AFA_UNIT=ebuf AFA_SIZE=FULL` at 5039293, 455,205 cells, 216
  `fakeram7_256x256` and 742 `fakeregfile_128x64` macros), the worst path from the flow register
  of the check into its RAM of units taken. With the bypass of that check and its flow cache it
  meets it with +104 ps on 135,555 endpoints (482,884 cells, `make synth` at 327c5a5).
  `afa_isched` with the relink order of its multicast queues meets it at full size with +295 ps
  on 70,275 endpoints (460,915 cells, `make synth` at 327c5a5), and with +41 ps at the reduced size
  at 5ebdb00.
  At full size at 7d53ae1 `afa_pkt_in` meets it with +838 ps, `afa_ibuf` with +182 ps, `afa_rxarb`
  with +856 ps (420,887 cells, most of them the age flops of its oldest-first grant) and
  `afa_link` with +1,021 ps (`make synth SYNTH_UNITS="pkt_in ibuf rxarb link" AFA_SIZE=FULL`,
  `doc/implementation.rst`). `afa_reorder` with its held-cell maps misses the clock at
  `SIZE_SMALL` by -52 ps on 25 of 89,161 endpoints at f42dcf8 (`make synth AFA_UNIT=reorder
  AFA_SIZE=SMALL`, 551,727 cells, 58.7 minutes of Yosys, miss). There the follow-on queue entry of a scan
  takes its position from the written context a cycle after the decision, and a walk takes the
  count of held cells outside the tracked runs from the arrival rather than subtracting after it.
  At cbb4678 it missed by -183 ps on 149 endpoints. Every failing path now starts at the time base
  (`now`) and ends in the walk position, the expected cell or `sop_known` of the written context,
  through the age tests of the decision. The next step would be to make those age tests a cycle
  ahead. The full size has not been synthesized since the maps were added. No `make synth` has passed
  from end to end, and the reduced top has not been timed since 21e5d87 (its run at 327c5a5 was
  stopped after 3 hours 15 minutes in Yosys; `doc/implementation.rst`). The
  timing removes the buffers of synthesis and buffers again, as placement will, and models no
  wire. The full-size top is not timed as a whole.
- **Gate-level run of the top:** `make gate` has not yet simulated the netlist of the reduced top
  (2,053,012 cells, 107.7 minutes of synthesis). Icarus ran out of memory at 12.8 GiB while
  compiling it, and Verilator, with its preprocessor's token limit raised for the netlist's long
  lines, ran out of a 10 GB memory cap before writing any C++. A smaller size is needed. The pair
  testbench now runs at `SIZE_LAYOUT` (2 links, `dv/top/test_top_layout.py`), but `make gate` still
  synthesizes and simulates the `SIZE_SMALL` top.
- **Layout (miss):** `make pnr` lays out the twelve units one by one from `syn/config.mk` and
  `syn/constraint.sdc`, each at the smallest size its own tests run at (`req`, `rxarb` and `esched`
  at `SIZE_LAYOUT`, the others at `SIZE_SMALL`), and fails. `afa_csr` (4,932 cells, WC setup +1,436 ps, WC hold +15 ps, BC setup +1,681 ps, BC
  hold +36 ps, every crossing met, at 1586332) and `afa_reach` (16,036 cells, +540, +74, +1,152,
  +45 ps, at 42ba96f, its detailed routing run again alone) pass. The detailed router of this flow
  grows to far more memory than the cell count suggests during its first iteration (12.1 GB for
  `afa_reach`). `afa_req` (55,160 cells) held 12.7 GB at 20% of it and was ended for lack of
  memory, after its clock tree and global routing had met timing (+30 ps setup, +21 ps hold). The other
  nine units stay above 60,000 cells at their layout size (`afa_pkt_in` 85,395 up to `afa_reorder`
  551,727), so `make pnr` stops them after their floorplan (`PNR_MAX_CELLS`). `afa_pkt_in` had
  failed its clock tree step on 7,038 input hold violations and the buffer limit of the hold
  repair; on a die of 40% utilization, with the repair allowed 80% more buffers and a wider
  legalization, it now passes that step with 51,306 hold buffers and no hold violation left. These
  layouts were not run again after 42ba96f. The gate-level run of the routed netlist is not done
  (`doc/implementation.rst`, Units not laid out).
- **Shaper charge review tests:** the cases C5, C7, C8, C10, C11 and C12 of `doc/design_review.rst`
  have tests (`dv/README.rst`, Shaper charge review tests). Two of them found faults of the
  specification and the design. The unused part of a credit can be used five cycles after the pick
  (`refund_usable_five_cycles_after_pick`), not four as the Shaper charge section said, and a status
  entry that showed more than 255 idle units spent was charged only 255, so its port was
  undercharged. The charge lane now carries 65,535 units (`balance_debt_one_entry`), and the floor
  of −1,024 credits is reached over several statuses
  (`balance_floor_after_restored_idle`).
- **Buffer level at full size with small packets:** the full-size reset values (`FULL_LEVEL`
  4,648, `IDLE_BUDGET` 3,072) meet the sizing rule of `doc/egress.rst` (Sizing the buffer level)
  for a *T* of up to 1,739 cycles when every packet is longer than 192 bytes, but for a *T* of
  only 361 cycles when packets of 64 bytes or fewer travel alone in their cells. At one buffer a
  unit, 800 Gb/s of granted credit over 1,739 cycles alone takes more than the 6,144 buffers. The
  reduced builds meet the rule for packets of every size, and `idle_credit_at_full_level` and
  `idle_credit_at_full_level_small_packets` test both cases there.
- **Mutants:** `dv/mutants/mutants.tsv` holds 30 faults. m13 left the table when its line left
  `afa_ebuf_read` with the four-bank read, and m31 was drawn in its place from the seed
  `aedicule-second-draw` as a control line (`dv/mutants/draw.sh 1 aedicule-second-draw 1`). 24
  run in CI. Five are proved equivalent (m20 and m27 by Yosys equivalence passes, m21 and m26 by
  eqy, m18 by Yosys equivalence passes on the reorder slice before its decision split, and not
  proved again since) and one (m24) is waived on a written argument that its condition
  cannot occur. The reasons are in `dv/mutants/test_mutants.py`.
- **Coverage:** the lines and branches still missed (16 lines and 33 branches in the clean-clone
  run at 5d98d9d, mostly `default` arms and register reads that no test makes) are listed in
  `dv/README.rst` (Coverage).
- **Register file read beside a write:** every `afa_ram_1r1w` instance states a collision rule
  (`NONE`, `WRITE_FIRST` or `DISCARD`), and a bound checker fires on a same-row read and write
  under `NONE`. The `DISCARD` instances were chosen from the reduced-size unit runs.
- **Both pointer copies uncorrectable:** the affected list lane of the ingress buffer is lost until a
  core reset, reported by an interrupt event.
- **Formal proofs:** the reorder proofs are bounded, and they build the held-cell maps of a context
  with blocks of 256 sequence numbers (16 bits a map) rather than 16, because the 256-bit maps
  raised the expiry task to 459 s. The delivery order of a slice is proven to
  depth 14 on two contexts, which covers the first deliveries after reset (a cover task shows a
  held cell delivered in step 10 and two deliveries of one context by step 12), and each further
  step costs the solver about three times the one before. The bound from a timer expiry to its
  timer operation (`doc/reorder.rst`, Timers) is proven to depth 30 on two contexts (`expiry`),
  which covers the first expiries after reset. The progress proof of `make formal-long` is
  decided at depth 38 and fails. With a slack of the expiry bound plus 12 cycles, a held cell
  seven sequence numbers ahead of a resynchronized start waits 30 counted cycles against 29, while
  arrivals of its context in almost every cycle pass the queued scan and leave it one or two lanes
  a step, so the slack is not a bound of the drain beside such arrivals. Its cover task
  `progress_reach` was stopped undecided after 45 minutes, with the held-cell and gap-timeout
  covers not reached by step 15. These
  properties also run as concurrent assertions in the `reorder` unit tests. Both
  bounds on C − Q of `doc/credit.rst` are proven on the credit intake to depth 9, with the
  destination's grant rule and the start rule assumed, the lower bound (Q − C below 144) with
  packets of at most 4 units. The start rule that the lower bound assumes is checked in
  simulation only (`dv/README.rst`).
- **Reorder limits:** during the skew hold, arrivals more than 2,048 sequence numbers from the first
  are dropped. A peer reset never waits for a purge walk, but each running walk takes
  one operation in three of its slice until it has found the held cells of its tag (at most 1,024
  steps), so arrivals of other contexts keep their rate beside one walk only up to two thirds of a
  cell a cycle (`doc/reorder.rst`, Resets and resynchronization). The bound from a timer expiry to
  its decision is counted in cycles in which the engine can take an operation, and while eight
  purge walks fill the follow-on queue of a slice no cycle counts, so a gap timeout can then wait
  for thousands of cycles (found by review, `doc/design_review.rst` H6, no test).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design: `afa_pkg.sv`, interfaces in `rtl/if/`, RAM and synchronizer wrappers and the SECDED codec in `rtl/lib/`, checker modules in `rtl/check/`, file lists `afa_top.f` and `afa_check.f` |
| `dv/` | unit testbenches in `dv/unit/`, top-level testbenches in `dv/top/`, the Python reference and fabric models in `dv/model/`, the mutants in `dv/mutants/`, test inputs in `dv/tests/cases/` |
| `doc/` | specification (`interface.rst`, `registers.rst`, `credit.rst`), unit guides, design review and implementation guide |
| `model/` | rumur models of the credit protocol |
| `formal/` | SymbiYosys proofs, their harnesses and the deliberate test faults of `make formal-faults` |
| `syn/` | elaboration script, flow configuration and constraints, layout report check |
| `sw/` | register header |

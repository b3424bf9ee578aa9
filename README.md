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
| `afa_pkt_in` | 2,048-bit ingress at one beat a cycle, system-port table and class map, admission drops at the first beat, cut-through cells, packing of up to three packets of at most 192 bytes, per-cell CRC-32, abort and over-length poisoning |
| `afa_ibuf` | two banks of single-port RAM with SECDED and write steering, read yield, duplicated SECDED next pointers, four interleaved lists per queue, 2,048 VOQs and 8 multicast queues, packet lengths announced 16 packets ahead of the head, multicast walks and sends by buffer, flush free path with a report of every cell it frees |
| `afa_req` | E and C tables written by events, paced status scanner and idle-to-backlogged priority queue, VOQ group table, dormancy count per VOQ and repeated status of dormant groups |
| `afa_isched` | credit intake of one entry a cycle with session check, start rules with the idle-start overdraft, forfeit of the idle credit of dormant VOQs, class weights, stream lock, one cell a cycle from one VOQ behind any backlog, link slot reservation, multicast walked ahead into per-link descriptor FIFOs and moved to the new link when its link is lost, abandon and flush of unreachable destinations |
| `afa_spray` | per-destination round robin over eligible links, slot counts, sequence numbers per (destination, class), control lane, multicast flow-hash buckets, mesh loopback lane |
| `afa_link` x 24 | framing, CRC-16 and CRC-32 checks, flow control in headers and idle words, receive FIFO with rollback of bad cells, link state with hysteresis, counters |
| `afa_rxarb` | data and control cell arbiters, peer epoch reports, link register window |
| `afa_reach` | reachability rows replaced whole with timeout, peer epoch and generation, mesh beacons |
| `afa_reorder` | 2,048 contexts, banked two-choice reorder store with stash and hold, release of up to four held cells with the arrival that fills a gap, gap and open-packet timeouts, resynchronization after resets, multicast reassembly in 32 entries with a counted drop when full |
| `afa_ebuf` | egress buffer with SECDED, reassembly, output queues per port and class, weighted output arbiter, three early staging slots that copy open packets as their cells are released, whole-packet check before the first beat, unpacking to lane zero, counted drop of a multicast group without a port |
| `afa_esched` | flow table applied eight entries a cycle, self-synchronizing adoption, 32 port shapers, idle-credit budget that no grant passes, packed credit cells with per-flow session echo, resend rule in half-period ticks |
| `afa_csr` | APB slave with clock-domain bridge, PSLVERR during core reset, mode and timer registers, session register, interrupts, ECC error injection |

## Build and test

You need Verilator 5.052, slang, Verible, Yosys with `read_slang`, the ASAP7 platform of the
OpenROAD flow scripts in `$FLOW_HOME` (for the macro models), GNU make and Python 3.11. The Python
packages are pinned in `dv/requirements.txt`. The test command is:

```
python3 -m pip install -r dv/requirements.txt
make lint test elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size top with its checkers, and a Verible format check of every RTL file |
| `make test` | every pytest entry under `dv/`: the model self-tests, the unit testbenches, the two-instance top-level tests and the mutants, on Verilator with assertions on, in parallel |
| `make elab` | Yosys elaborates the full-size design (no latch allowed) and checks every net of the flattened reduced design (no undriven or multiply driven net, no combinational loop, no latch) |
| `make model` | the rumur models of the credit protocol, outside CI (needs Debian's `rumur`) |
| `make perf` | the throughput cases on two full-size adapters through the fabric model, outside CI (`doc/performance.rst`) |
| `make synth`, `make pnr` | synthesis with timing, and place and route, in the OpenROAD flow, outside CI (`doc/implementation.rst`) |

`bash .ci/run` installs the Python packages and runs `make lint test elab`.

Unit testbenches run at the reduced size `afa_pkg::SIZE_SMALL` (8 links, 16 adapters, 4 ports,
512 buffers each way). Some reorder, isched and ebuf tests also run at full size. The top-level
tests connect two `afa_top` instances at the reduced size through a Python model of a three-stage
Clos fabric with Python peer adapters (`dv/top/test_top.py`, `test_top_faults.py` and
`test_top_features.py`), or back to back in direct mesh mode (`dv/top/test_mesh.py`). A short
version of the full-size environment of `make perf` also runs in `make test`
(`dv/perf/test_perf.py`). `dv/README.rst` describes the environment.

## Measured results

| Figure | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Ingress latency, first beat to first link word, empty VOQ holding credit | at most 48 cycles | 26 cycles (Clos), 26 to 28 cycles (mesh, 64 to 1,500 bytes) | `make test` (top `latency`, mesh `latency`) |
| Egress latency, last word of the last cell to the first output beat | at most 40 cycles | 32 cycles (Clos, 600 bytes), 24 to 30 cycles (mesh, 64 to 1,500 bytes), 46 cycles for a 36-cell packet | `make test` (top `latency`, mesh `latency`, `ebuf` unit `latency_and_throughput`) |
| Delivered over offered, admissible uniform, permutation and hot-spot traffic | at least 99 percent at 800 Gb/s | 100 percent at 0.2 to 0.4 of the reduced build's line rate | `make test` (top `random_*`) |
| One VOQ with back-to-back packets | one cell a cycle | 1.000 cells a cycle while at most eight complete packets wait | `make test` (`isched` unit `one_voq_line_rate`) |
| Link exclusion after a link-down indication | within 32 cycles | the cycle after the link reports it | `make test` (`spray` unit `test_slots_and_link_loss`) |
| Credit protocol model checking | no violation | 4 runs pass, 1.1 to 1.7 million states each | `make model` |

## Known issues

Each line is a test that fails, a target that is missed or a feature not yet built, with its
reason. A test that fails here is marked as an expected failure in pytest with the same reason, so
it runs in every CI pass without failing it.

- **Egress latency of long packets:** every packet is checked whole before its first beat, so a
  36-cell packet takes 46 cycles from the release of its last cell to its first beat, against the
  40-cycle target. Packets of up to about 1,500 bytes meet it.
- **Throughput at 800 Gb/s:** not measured. The top-level random tests run at 0.2 to 0.4 of the
  reduced build's line rate for 6,000 to 12,000 cycles, because the Python fabric model runs at
  about 500 cycles a second. There is no run with 4 links failed and none at 256 adapters.
- **Deep VOQ backlogs:** `afa_isched` keeps the lengths of the next eight complete packets of a VOQ.
  Behind a deeper backlog each packet start waits about eight cycles for the ingress buffer's head
  announcement, so a single stream of small packets (permutation traffic) is expected to fall short
  of one cell a cycle. This is reasoned from the unit test `backlog_deeper_than_length_list`, not
  measured at the top.
- **Flush race:** a cell enqueued after a `DEQ_FLUSH` leaves `afa_isched` but before `afa_ibuf` runs
  it is freed without being counted in Q.
- **Multicast:** one multicast packet at a time, started only after its head announcement. A full
  multicast reassembly table in `afa_reorder`, and a group without an `MC_PORT` entry in
  `afa_ebuf`, drop the packet without a counter.
- **Idle credit of dormant flows:** idle credit left on flows that stop sending is never reclaimed,
  so after enough traffic the idle-credit budget is used up and an empty VOQ no longer holds credit.
  The 48-cycle ingress latency is then only met on a freshly started system.
- **Timing:** `make synth` has timed `afa_ibuf`, `afa_spray`, `afa_link` and `afa_csr` at the slow
  corner with positive slack. `afa_req` and `afa_reach` failed on one-cycle CRC-32 paths before the
  CRC functions became XOR trees. The other units, the whole top and the full size are not yet
  timed, and no unit is routed (`doc/implementation.rst`).
- **Mutants:** of the 30 drawn faults in `dv/mutants/mutants.tsv`, 25 run in CI. 24 are caught.
  m08 (the port-full threshold compared with `>=` instead of `>`) survives and runs as an expected
  failure, because no test counts a port's cells exactly at the threshold, and the specification
  does not say whether cells in the output staging buffer count. Four are proved equivalent (m20
  and m27 by Yosys equivalence passes, m21 and m26 by eqy) and one (m24) is waived on a written
  argument that its condition cannot occur. The reasons are in `dv/mutants/test_mutants.py`.
- **Coverage and formal proofs:** not yet in CI.
- **Both pointer copies uncorrectable:** the affected list lane of the ingress buffer is lost until a
  core reset, reported by an interrupt event.
- **Reorder limits:** during the skew hold, arrivals more than 2,048 sequence numbers from the first
  are dropped, and the 3-bit purge tag can repeat after eight peer resets within one purge walk.
- **Credit scheduler approximations:** the idle budget is checked against a sum about six cycles
  old, and a lost credit can be resent up to one refresh period later than the rule allows.
- **Review findings without a test:** the rows of `doc/design_review.rst` marked not yet written.
- **CI time:** `make lint test elab` takes about 20 minutes on 8 cores, against an aim of ten,
  because every top-level and mutant build is a separate Verilator compile.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the design: `afa_pkg.sv`, interfaces in `rtl/if/`, RAM and synchronizer wrappers and the SECDED codec in `rtl/lib/`, checker modules in `rtl/check/`, file lists `afa_top.f` and `afa_check.f` |
| `dv/` | unit testbenches in `dv/unit/`, top-level testbenches in `dv/top/`, the Python reference and fabric models in `dv/model/`, the mutants in `dv/mutants/`, test inputs in `dv/tests/cases/` |
| `doc/` | specification (`interface.rst`, `registers.rst`, `credit.rst`), unit guides, design review and implementation guide |
| `model/` | rumur models of the credit protocol |
| `syn/` | elaboration script, flow configuration and constraints |
| `sw/` | register header |

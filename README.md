# Enif-PSN

Enif-PSN is a packetized scan-delivery and memory-repair subsystem. A 32-bit test bus runs
through a ring of 64 nodes with one register per hop. Each node takes a slice of every bus word
for its partition's scan chains, runs March BIST with redundancy analysis on its memories, and
holds the repair registers that the fuse distributor loads at boot. The specification is
`doc/interface.rst`, the verification plan `doc/verification.rst` and the review table
`doc/design_review.rst`. Software sees the block through `include/enf_regs.h`.

This is release 1.0 with the fixes made after it. It contains every unit of the requirements,
the three build options, the testbenches with their reference model, the proofs, the mutant
table, the synthesis, layout and gate-level scripts for ASAP7, and the documents. It does not
contain the later work of the requirements (logic BIST, scan compression, in-field MBIST,
ECC-driven repair, a second ring direction), and no netlist, layout or log. What the release
misses or leaves unchecked is in Known issues.

```
  test port ──┐                                                       ┌──> test port out
  AXI4-Stream ┼─> ingress ──> node 0 ──> node 1 ──> ... ──> node 63 ──┴──> egress ──> AXI4-Stream out
  TAP bridge ─┘   (owner,       │          │                  │
                  checks,       │          │                  │
                  CRC-32)       │          │                  │
  APB4 ──> registers, scheduler ──> control ring ──> ... ─────┘
  eFuse <── fuse and repair distributor ──┘

  node (enf_node)
  ┌───────────────────────────────────────────────────────────────────────────────────┐
  │ always on (enf_node_aon)        isolation           partition (enf_node_part)     │
  │ ring router, bypass,            (enf_node_iso)      configuration, scan host,     │
  │ hop register, control-ring      clamps every        capture, compare, fail log,   │
  │ stop, node registers, repair    partition output    MBIST lanes with collars,     │
  │ registers, status pages,                            memory fail log, four BIRA    │
  │ interrupts, results_lost                            lanes, result store           │
  └───────────────────────────────────────────────────────────────────────────────────┘
```

## Features

- Ingress arbiter with the parallel test port, the AXI4-Stream port and the TAP bridge as
  requesters: exactly one owner, fixed priority and release time, ownership lock, header checks,
  CRC-32 on 32 bits a cycle, stall truncation, error counters with an interrupt event, the
  controller STATUS frame and CTRL command decode.
- Ring of `NODE_COUNT` identical nodes: one hop register, unicast, group and broadcast matching,
  always-on bypass for powered-off or disabled partitions with fixed latency, STATUS pages 0 to
  15 and the summary word, the always-on `results_lost` bit, node configuration from CFG packets
  or staged node registers.
- Each node is split at its power boundary into an always-on part, an isolation module that
  clamps every partition output, and the switchable partition.
- Scan path in every node: slice extraction of stimulus, expected and mask fields, up to 64
  chains with the shift divider, overlapped load and unload, compare under mask with sticky fails
  and the 16-entry fail log, the return serializer, the capture controller, segmented patterns
  with invalid and unobserved pattern lists.
- Memory test in every node: MBIST packet decode with every refusal, four March lanes with
  programmable elements, March C- and MATS+, both address orders, four data backgrounds, one
  operation a cycle on every lane, fixed-latency collars and the 16-entry memory fail log.
- Repair: one BIRA per lane with must-repair analysis, an eight-entry fail CAM and an exhaustive
  final allocation over the free spare orders that replaces a failing applied spare only from a
  higher slot, the result store, the always-on repair registers with fused bits and unrepairable
  flags, and the REPAIR actions from packets and registers.
- Fuse side: eFuse controller, boot and run-time load of the repair record, analyze, burn with
  read-back and a done bit blown last, headers that survive a reset at any point of a burn, and
  the four-deep repair command queue that starts a command only after the last session settles.
- Control ring with a stop and a register file in every node, the APB4 register block with the
  node window, block and node interrupts, and the chip-wide test scheduler with its lane cap.
- TAP bridge (IEEE 1149.1 controller, PACKET, TAPSTATUS and BYPASS, asynchronous word FIFO)
  and the AXI4-Stream ingress and 96-word egress FIFO with its credit loop.
- Egress with CRC regeneration and routing by the source tag.
- Wrappers for synchronizers, reset synchronizers, the 1R1W RAM (with its macro model) and FIFOs,
  and bound checkers on every unit.

`ENABLE_COMPARE`, `ENABLE_BIRA` and `ENABLE_AXIS` remove the comparator and fail log, the BIRA
and result store, and the AXI4-Stream port. Each reduced build is linted, elaborated and tested.

## Use

The test command is `.ci/run`. It installs the packages it needs, runs the stages below as
sub-makes of one make with one job slot per core, and ends by printing each stage's time from
the common start with its CPU time, and the name of every failed test, mutant row and check.

```
make lint
make elab
make test COVERAGE=1
make formal
make mutants
make coverage COVERAGE_RUN=0
```

The suite thus runs once, on images built with coverage, and the coverage stage reports on its
files. A failing test fails CI whichever stage ran it. The targets can be run alone:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the four shipped builds (default at 64 nodes, each option off at 8 nodes), every waiver with its reason in `rtl/lint/enf_waivers.vlt`; the register header against the specification's tables; the review table against the suite |
| `make elab` | Yosys with `read_slang` on each build; fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | the suite of `dv/tests/suite.txt` (unit and top-level tests) from random initial state on fixed seeds, with assertions on, and the figures of targets 1, 3 and 4; with `COVERAGE=1` on images built with line and user coverage |
| `make coverage` | the report on the files of the last `make test COVERAGE=1` (it runs that suite first when they are missing or stale, unless `COVERAGE_RUN=0`); fails below 90 % of lines or branches, on an unhit cover property, on a missing or unreadable file, and on an exclusion that is covered or matches nothing |
| `make formal` | nine property sets with SymbiYosys (verification plan, section Formal proofs) |
| `make mutants` | each row of `dv/mutants/mutants.tsv` on a copy of the RTL against its test, equivalent rows proved again with eqy |
| `make targets` | target 2, kept out of `make test` for its run time |
| `make synth`, `make pnr`, `make gates` | synthesis, layout and gate-level checks, outside CI |

Most top-level tests run on an eight-node build with every feature (`top_small`). The 64-node
build runs the tests that need the full ring: targets 1 and 4, the scan and memory-test
operations of the example configuration (specification, section Example configuration), random
three-port traffic and one random run. The top-level images link the node as a library that
Verilator builds once per pair of node parameters (verification plan, section Test builds).

The test cores of the scan tests are written in `dv/tests/cases/cores`, synthesized with Yosys
and stitched into scan chains at build time, and their expected responses are computed with
kyupy 0.0.5 in a virtual environment in the build folder. The requirements name kyupy 0.0.6,
which PyPI does not serve for Python 3.11 here, so the nearest served version is used.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| 1. Ingress to node k | exactly k+3 cycles | k+3 for every k from 0 to 63, with 0 and 8 nodes bypassed | `make test` (`top_latency`) |
| 1. STATUS packet to egress | within 70 cycles | 68 cycles, with 0 and 8 nodes bypassed | `make test` (`top_latency`) |
| 2. Scan payload fraction over 200 patterns | at least 95% | 99.84% (2,469,888 of 2,473,892 words) for the example configuration with compare on, at 64 nodes and at eight nodes | `make targets` (`top_efficiency`, `top_efficiency_small`) |
| 3. BIRA repair rate | at least 99% of 10,000 maps | 10,000 of 10,000 maps (100.00%), and 2,000 of 2,000 maps with a failing applied spare, against two exhaustive allocators | `make test` (`bira_target3`) |
| 4. Repair load | within 4,096 cycles | 3,509 cycles for a full array of 652 merges at 64 nodes in the top-level testbench (`FUSE_LOAD_CYCLES` reads 3,567); 3,568 cycles to the last merge returning at the 12-cycle read latency in the fuse testbench | `make test` (`top_fuse_target4`, `fuse_target4`) |

Targets 1, 3 and 4 are printed by every `make test`, and the figures above are those of the CI
runs below. Target 2 was measured at 64 nodes on the RTL of release 1.0 (commit 86d206d), in
69 minutes, with 12,800 captures and 19,759,104 shifts matched and no error, and at eight nodes
on the same RTL. Neither row was run again on the RTL of this version.

The AXI4-Stream return path carries 1.0000 words a cycle into a ready sink, and with the sink
held off the ingress admits exactly 96 words and holds `axis_in_tready` low for 4,876
cycles against a stall limit of 1,024 with no abort, at eight nodes (`top_axis_throughput`) and
at 64 nodes, where 972 words return in 972 cycles with at most 71 words in flight and no credit
stall (`top_axis_throughput_64`), both in `make test`.

A clean clone of this version (commit e44e641, whose later commits change only this README and
the verification plan) ran `.ci/run` with an empty home folder, alone on an 8-core machine, and
passed in 17.5 minutes. The stages share one make, so each time below runs from the common
start to the end of the stage, with the stage's own CPU time.

| Stage | End | CPU time | Result |
| --- | --- | --- | --- |
| lint | 102 s | 127 s | passed |
| elab | 62 s | 230 s | passed |
| test (`COVERAGE=1`) | 1,037 s | 5,895 s | 163 passed, 0 failed |
| formal | 278 s | 351 s | 27 tasks passed |
| mutants | 633 s | 1,610 s | passed |
| coverage | 1,050 s | 12 s | passed |

`make coverage` merged the files of all 163 tests over the four shipped builds and `top_small`:
lines 99.68 % (4,059 of 4,072, 2 excluded) and branches 98.79 % (1,716 of 1,737) of the shipped
RTL, against 90 % required, and 91 of 91 cover properties of the bound checkers hit. `make
mutants`: 27 of 30 rows killed, 1 proved equivalent by eqy, 2 waived with their reasons in
`dv/mutants/mutants.tsv`. `make formal`: nine property sets, 27 tasks, each with a limit of
1,200 s. The time of `abc pdr` differs from run to run of one model: on the fuse-load model
without lemmas, `make formal-enf_fuse_load.prove` passed in 5 to 13 s in 13 of 16 runs and had
not finished after 400 s in three. That proof is therefore by k-induction on lemmas, at 64 and
at 8 nodes, in about a second each, and the other slower `abc pdr` proofs race two folds of
their model (verification plan, section Formal proofs). The bounded read rule of the fuse-load
set (`reads`, depth 13) took about 210 s.

Clean clones of earlier commits ran in the same way on other 8-core machines. Commit 2d81d6f
passed in 25.1 minutes (test 8,121 s CPU). Commit 0c77ea1, whose changes since 2d81d6f are
documents and test-model comments alone, passed in 33.4 minutes on a slower machine, where every
stage took more CPU time for the same work (test 11,062 s, elab 498 s) and single tests ran 20
to 30 % longer (`top_mbist_example` 484 s). Commit a1be8ec, which differs from this version only
in the fuse-load proof, its checker assertions and their documents, failed in its formal stage
in 25.0 minutes: the fuse-load proof, then raced by two runs of `abc pdr`, had not finished
after its limit of 1,200 s. In this version that proof is by k-induction (verification plan,
section Formal proofs).

An earlier clean clone of the RTL of 2d81d6f, before its last coverage-table and README
changes, ran beside two layout runs and failed only in its coverage stage (an exclusion left on
a moved line and two new cover properties not in the plan's table, both mended) in 32.1
minutes.

### Synthesis

`make synth` takes the full-size default build through the synthesis step of the OpenROAD flow
for ASAP7 (slang front end, `-noabc`), once for `enf_node` and once for the top with the node as
a black box, because 64 flattened nodes are too large to time in one piece. OpenSTA times the
whole node alone for its internal paths, including those that cross between its always-on part
and its partition and back within one cycle (status fill, node-register reads, a `CFG_COMMIT`
write meeting a header), writes a timing model of the node's ports, and then times the top with
that model in every ring position, at the slow corner with `syn/enf_top.sdc` (`clk` at 384 MHz,
`tck` at 50 MHz). The gray pointers of the TAP FIFO into their synchronizers, and the FIFO words
into the read register, are held to a maximum delay of one core period, the smaller of the two,
with no hold check between the clocks. The flags that cross through single-bit synchronizers are
false paths, and so is the core reset into the `tck`-side reset synchronizer of the FIFO's write
side, which it clears asynchronously. Each of these exceptions runs from the launching clock to
the first stage of its synchronizer only, so the paths between the stages are timed. Any other
path between `clk` and `tck` is timed as a synchronous one. The step fails on a timer warning other than the library's own, a clock without
a timed path, an unclocked register, a combinational loop, or a failing endpoint in a clock or
among the TAP crossings. On the RTL of this version it took 14 minutes, beside a layout run, and
printed:

| Figure | Value |
| --- | --- |
| Cells | 9,138,505 (64 nodes of 142,190, head and tail 38,409) |
| Area | 1,170,080 um2 (64 nodes of 18,193.5 um2, head and tail 5,694.8 um2) |
| Node, worst setup slack | +1,189 ps (into `march_lane_shape` of March lane 0), no failing endpoint |
| `clk`, worst setup slack | +799 ps (into the eFuse controller's pulse counter), no failing endpoint |
| `tck`, worst setup slack | +5,911 ps, no failing endpoint |
| TAP crossings, worst slack against the maximum delay | +2,275 ps, 41 endpoints, none failing |

The total negative slack of every clock is zero. Hold timing, recovery and removal are checked in
layout, not in synthesis, because the reset nets are unbuffered before placement. The core reset
reaches each node only through the node's own reset synchronizer, so no run times it from the
head to the nodes.

### Layout

`make pnr` runs the stock OpenROAD flow for ASAP7 to a routed layout at the WC and BC corners,
from `syn/config.mk` and `syn/enf_top.sdc`, and `syn/pnr_report.sh` reads each piece's reports
and fails on a missing report, corner or line it cannot parse, and on any violation. The block
is far above 40,000 cells, so it is laid out unit by unit, each piece a module of the design
under 40,000 cells after synthesis (35,153 for the memory test, the largest): the head (`enf_head`, every unit of the top outside the node ring), and
from the node the always-on part (`enf_node_aon`), the scan host with the configuration
(`enf_node_scan`), the memory test with collars and memory fail log (`enf_mbist`), one BIRA
lane of four (`enf_bira`) and the result store with the status pages and repair actions
(`enf_node_store`). `make pnr PIECES="scan mbist"` runs a subset. Every piece takes `clk` at
384 MHz and `tck` at 50 MHz, and every port a maximum delay of 520 ps and a minimum of 50 ps
against a clock whose latency is the piece's own clock insertion delay at that corner, because
the registers on the other side of a port sit on the same balanced clock tree. The reset ports
of the partition pieces (`rst_n` of the memory test and BIRA, `partition_rst_n` of the scan host
and result store) take the same budgets, and recovery and removal are checked at every flop
that they reach. Only the raw resets into their synchronizers (`rst_n` of the head and of the
always-on part, `trst_n`) and `node_power_on` into its synchronizer are false paths. Placement is
timing- and routability-driven, and timing is repaired after the clock tree and after global
route, with a hold margin of 20 ps. Pieces with many ports for their cells get a larger core
(`syn/config.mk` gives each utilization with its reason).

| Piece | Cells | Area (um2) | Setup WNS/TNS WC (ps) | Hold WNS/TNS WC (ps) | Setup WNS/TNS BC (ps) | Hold WNS/TNS BC (ps) | Nets routed, unrouted | DRC | Run time |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| head | 40,438 | 5,984.4 | +420.4 / 0 | +34.1 / 0 | +1,102.6 / 0 | +10.4 / 0 | 40,666, 0 | 0 | 79 min |
| aon | 18,217 | 2,077.1 | +871.4 / 0 | +34.5 / 0 | +1,241.0 / 0 | +25.2 / 0 | 19,620, 0 | 0 | 42 min |
| scan | 27,051 | 3,559.7 | +888.6 / 0 | +31.0 / 0 | +1,409.3 / 0 | +27.8 / 0 | 26,995, 0 | 0 | 67 min |
| mbist | 41,160 | 5,003.7 | +1,008.2 / 0 | +57.6 / 0 | +1,384.6 / 0 | +23.8 / 0 | 42,461, 0 | 0 | 97 min |
| bira | 16,126 | 1,824.9 | +641.9 / 0 | +42.5 / 0 | +1,603.3 / 0 | +25.6 / 0 | 17,990, 0 | 0 | 21 min |
| store | 24,455 | 2,644.6 | +342.2 / 0 | +48.4 / 0 | +920.1 / 0 | +38.3 / 0 | 26,726, 0 | 0 | 54 min |

Cells are counted after layout, with buffers and tie cells. Run times are on four cores of an
8-core machine that ran other builds beside them, and only one detailed route ran at a time, so
a piece's time includes its wait for another's route. Every piece except the result store was
laid out from the RTL and constraints of this version, with the partition reset timed at the
memory test and BIRA ports and the synchronizer exceptions limited to their first stage. The
result store and its constraints did not change since release 1.0, and its row is that
release's run. `syn/pnr_report.sh` printed the figures of each run.

The node was split at its power boundary so that its pieces are modules of the design. The
signals between the partition and the always-on part went from 3,563 bits to 1,411 bits
(partition to always-on) and from 1,347 to 1,364 bits (always-on to partition), counted from the
port lists, because the status pages now select one 32-bit word in the partition for each read
port instead of taking whole logs across. Two buses wider than 64 bits still cross, both of
them 32 memories of 38 bits (1,216 bits): the result store's pending slots into the repair
registers, because a soft repair merges every memory's slots in one cycle, and the applied
repair registers into the BIRA lanes, because each lane looks up the applied slots of the
memory that it starts in the cycle it starts. In no piece are the isolation (`enf_node_iso`,
1,411 two-input AND functions) and the node's own wiring, which holds no cells.

### Gate-level checks

`make gates` synthesizes the top flattened, with its node, at `NODE_COUNT` 1 through the flow's
synthesis (`syn/config.mk` with `SYN_NODE_COUNT`). `make gates-test` runs `top_unicast` on that
netlist in Verilator with the cells' Liberty functions, and `make gates-reset` starts the
netlist from unknown values in Icarus with the ASAP7 cell models. On the RTL of this version it
printed:

| Figure | Value | Make target |
| --- | --- | --- |
| Cells | 175,299 (20,542 flops, 2 register-file macros), 23,335.6 um2, 6 minutes | `make gates-synth` |
| `top_unicast` on the netlist | passed (248 cycles compared, 226 checks, 7 returned packets and 1 dropped packet checked) | `make gates-test` |
| Control outputs after reset from X | 204 bits known in each of 200 cycles after release, no settling cycle allowed, no unknown data output sample | `make gates-reset` |

The whole of `make gates` took 19 minutes on a shared 8-core machine. An earlier version of the
gate-level test was shown to fail on a scratch copy of the netlist with one hop-register output
inverted; that was not repeated on this netlist.

## Known issues

- The head meets hold at the fast corner by +10.4 ps, inside the 20 ps margin that the hold
  repair aims at, though not negative.
- Each layout piece is timed alone against the port budget. The paths that leave a piece and
  come back within one cycle (status fill, node-register reads, a `CFG_COMMIT` write meeting a
  header) are timed end to end only by `make synth`, on the whole node at the slow corner, so
  their hold and their routed delay are not checked across pieces.
- Target 2 is measured by `make targets`, not by `make test`. Its 200 patterns are 2.47 million
  bus cycles, about fifteen minutes at eight nodes and hours at 64, which does not fit the CI
  time. The 64-node row (`top_efficiency`) took 69 minutes on the RTL of release 1.0.
  `make test` runs the example configuration at 64 nodes for a few patterns
  (`top_scan_example`) and checks its results, but does not print the payload fraction.
- The gate-level check runs one test (`top_unicast`) at one node. The bound checkers are left
  out, because the netlist no longer has the modules they bind to, the hop monitors sit on flops
  found by name, and a test that forces the node enable vector fails on the netlist.
- `.ci/run` met the aim of half an hour in 17.5 and 25.1 minutes on two 8-core machines and
  missed it in 33.4 minutes on a slower one with the same RTL and tests (Measured results), and
  its lint, elab and test took 17.3 minutes in the fastest run against the aim of ten minutes.
  The suite on the coverage images takes the most time, and its 64-node tests are among the
  longest (`top_mbist_example` 227 s, `top_random_seed1` 154 s, `top_scan_example` 152 s,
  `top_fuse_target4` 151 s in the fastest run). This is the second attempt that misses the
  ten-minute aim.
- The time of an `abc pdr` proof differs from run to run of one model, and a proof that has
  not finished by its limit of 1,200 s fails `make formal`. Eight runs of each of the eight
  `abc pdr` tasks, four at a time on an 8-core machine (`make formal-<set>.<task>`), all passed,
  the longest in 53 s (`enf_fifo_async.prove`), but that does not rule out a rare run that does
  not finish, as three of 16 runs of the fuse-load proof with `abc pdr` did (that proof is by
  k-induction).
- The default build is elaborated by `make elab` at eight nodes, because the flattened 64-node
  design needs about 18 GB in Yosys. Verilator's checks on the flattened design (case coverage,
  latches, ordering, combinational loops, reset use) see the ring-sized units of the default
  build (ingress, register block, scheduler, fuse side) at eight nodes only. The 64-node default
  build is linted by Verilator through elaboration, and by slang in full.
- The top-level images and the node, node-register and scan-host testbenches simulate the node
  through the library wrapper that Verilator writes (`--lib-create`), not as part of one model.
  The node's RTL, checkers and random initial state are the same.
- The specification does not give the length of a repair command to the cycle, so the
  reference model keeps the end of a running command as a window. Its earliest end follows the
  control ring's access rate for an analyze and the bits actually pulsed for a burn, and a
  command that ends earlier fails the test. `FUSE_STATUS` busy and `BIST_STATUS` are compared in
  full outside the windows. After a command, grants have no known cycle until the scheduler is
  idle, and meanwhile only the scheduler pointer of `BIST_STATUS` is compared. The window of a
  load follows the words that the specification says are read, the answer of the last merge
  and the 4,096-cycle budget, which leaves 768 cycles for the parse and the control-ring tail.
  `top_fuse_end` polls `FUSE_STATUS` around the end of loads whose blocks end at a slot mask of
  zero or with fewer than 16 bits left.
- At a node past node 11 the reference model holds an MBIST stop until its scheduler model has
  decided the grants of the stop cycle, at most as many cycles as the node number, and leaves
  the session's page 4 words, status bits, unrepairable flags and interrupt events open until
  then. A packet, an `ACTION` or `STORE_REMOVE` write or a soft repair that reaches the node in
  that time leaves the outcome of the stop open. Page 4 is left open for 24 cycles after every
  stop. The rise of the `mbist_fail` interrupt from a done pulse within three cycles before a
  power-off stays open, because the specification gives no cycle for it.
- A fuse header that a core reset cut short is walked over as one word, so each such reset costs
  one word of the array. A header with a reserved bit, or with the done bit beside a wrong
  complement, stops a load with `header_error`, and burns are refused until a load finds no such
  header. The eFuse model blows the bit of a pulse that a reset cuts, or leaves it clear, at
  random (`top_fuse_cut_blow`), and knows no marginal bit.
- After a record with bad parity the reference models accept reads of the rest of its block,
  where the specification allows at most two further words, so no test checks that bound.
- While a test generator was being written, one random boot at a read latency of 12 over records
  filling words 64 to 255 (366 merges) showed 18 eFuse reads 15 cycles apart instead of 13 and
  ended 17 cycles after the reference model's window, on the release RTL. The kept generator does
  not make that image, `top_fuse_end_full` ends within 16 cycles of the same window, and target 4
  holds. The cause was not looked into.
- The scan model starts a capture sequence that follows a held shift in cycle X, where the
  specification gives cycle X+1, so `top_scan_en_commit` combines no held shift with a second
  CAPTURE.
- The reference model decides ring ownership, the ownership errors and `axis_in_tready` under
  the credit rule, and checks them under random traffic (`top_ports_random`). It accepts either
  answer only where the specification leaves one free: `axis_in_tready` in the grant cycle, and
  the edge of a TAP word whose Update-DR falls on a `clk` edge, and the first edge that samples
  a Test-Logic-Reset flag that rises at a `clk` edge. It does not check `axis_in_tready` while
  `axis_in_tvalid` is low, where the specification leaves it free. The specification does not order the last
  error of a test-port word dropped at the edge of another error, and the model accepts either.
  The controller frame's order against a drop is checked for frame words 1 to 5.
- `top_reset_traffic` asserts `trst_n` through a testbench call that does not give its phase, so
  there the model also accepts the abort one edge early. No test cuts a TAP packet with a TCK
  reset just before its trailer, because `top_ports_random` leaves at least two words of a cut
  packet unsent. Only `top_tap_abort` has a TAP word due at the edge after the abort.
- The reference model compares every `TAPSTATUS` read except the ownership bit, which the
  specification lets lag by a few `tck` periods. It does not take the freedom of bits 1, 2 and
  8:5 at the `tck` edge at which the core reset falls, nor that of bit 0 at that edge and the
  next two rising edges, where the specification allows 0, so a read at those edges could fail
  a test on a right design. The reference model takes the TAP words that the ingress discards
  itself, in every test, a discarded header only at its grant (`top_tap_bad`, `top_tap_wait`,
  `top_tap_stall`). A discarded word whose Update-DR fell on a `clk` edge is
  taken at the later of its two offer edges. A word whose Update-DR outcome is open is placed by
  the TAPSTATUS model, which frames it without knowing a stall closure. A Capture-DR of
  `TAPSTATUS` comes at least 11 `tck` edges after an Update-DR of PACKET, because an IR scan separates them,
  so a level that counted a new word only some edges after its Update-DR would not be caught.
  After an Update-DR whose outcome the specification leaves open, the model keeps one state per
  outcome, up to eight, and the next read must fit one of them (`top_tap_bad`).
- The node testbench's random traffic with memories (`node_random_memories`) holds fuse merges,
  `REPAIR_CLEAR` and `STORE_REMOVE` away from sessions, takes the memories as cleared at a
  power-off, and leaves node interrupt bits 1 and 2 open through a session. Its seeds do not
  start or free two lanes in one cycle with records of one cycle on both, so only
  `node_lane_order` checks that lane order. The busy and done bits of page 4 are left open for
  four cycles after a command, and the event of node interrupt bit 7 is compared once it has
  settled, not in its cycle. Its SRAM
  model draws a random number at the first clock edge for the memories not read then, so every
  seed depends on the design's random initial state, and a change of hierarchy or flops gives a
  seed another stimulus.
- The node answers every partition access in the three cycles after power-on in which the
  specification allows either answer with the error bit (`node_power_window`, 72 accesses), so a
  write taken in that window is never seen.
- The egress credit loop is proved with rings of 1, 2, 8 and 64 stages. The return of each
  credit within N+6+96(W+1) cycles, for a ring of N stages and a sink that holds a word back at
  most W cycles, is proved at eight stages with W = 2 only, and in simulation the bound checkers
  check the return within `NODE_COUNT`+103 cycles, not that bound. The TAP bridge FIFO is
  proved at four words with synchronizers that capture settled values.
- A pattern whose unload was carried by a STREAM that the ingress refused is named in no node
  list. The next STREAM reports the lost pattern unobserved, and the one before it shows only in
  the ingress header-error count and last-error header (`top_scan_lost_both`), so the tester must
  take it as lost from the refused STREAM.
- The BIRA's failed-spare rule and its checker assume two spares of each kind.
- In simulation a reset net that starts low has no falling edge, so its flops reset only at their
  first clock edge. The testbench clocks the TAP three times with both resets low at power-up,
  the SRAM models skip their protocol check at the first edge, and every bound checker starts at
  the first clock edge inside a reset, so a checker whose first reset holds no clock edge stays
  off until the next reset.
- Some assertions cannot fail as the RTL is written (for example `a_one_strobe` and
  `a_strobe_busy` of the REPAIR action checker, `a_request_held` of the fuse load checker, whose
  read `make formal` proves never to wait, and the pass-through checks of the AXI4-Stream input),
  and `a_absent_node_at_once` can only fire in builds with fewer than 64 nodes.
- Mutant rows m005 and m013 are waived as equivalent by reasoning; m029 is proved equivalent by
  eqy in `make mutants`. A row whose test runs past 300 s counts as survived. The mutant runner
  gives Verilator's unchanged output files their old times back, so that only the C++ files a
  fault changes are compiled again, and it takes two files that differ only in whole-line
  comments as unchanged.

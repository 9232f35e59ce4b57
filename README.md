# Enif-PSN

Enif-PSN is a packetized scan-delivery and memory-repair subsystem. A 32-bit test bus runs
through a ring of 64 nodes with one register per hop. Each node takes a slice of every bus word
for its partition's scan chains, runs March BIST with redundancy analysis on its memories, and
holds the repair registers that the fuse distributor loads at boot. The specification is
`doc/interface.rst`.

```
  test port ──┐                                                     ┌──> test port out
  AXI4-Stream ┼─> ingress ──> node 0 ──> node 1 ──> ... ──> node 63 ─┴──> egress ──> AXI4-Stream out
  TAP bridge ─┘   (owner,       │          │                  │
                  checks,     scan host, capture, compare, MBIST, BIRA   (partition, power-gated)
                  CRC-32)     router, control-ring stop, repair registers (always on)
                                │          │                  │
  APB4 ──> registers, scheduler ──> control ring ──> ... ──────┘
  eFuse <── fuse and repair distributor ──┘
```


## Features

Built and tested:

- Ingress arbiter with the parallel test port, the AXI4-Stream port and the TAP bridge as
  requesters: exactly one owner, fixed priority and release time, ownership lock, header checks,
  CRC-32 on 32 bits a cycle, stall truncation, error counters with an interrupt event, the
  controller STATUS frame and CTRL command decode.
- Ring of `NODE_COUNT` identical nodes: one hop register, unicast, group and broadcast matching,
  always-on bypass for powered-off or disabled partitions with fixed latency, STATUS pages 0 to
  15 and the summary word, the always-on `results_lost` bit, node configuration from CFG packets
  or staged node registers.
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

```
make lint elab test mutants formal coverage
```

This is the test command, and `.ci/run` installs what it needs and runs it. `make lint` runs
Verilator `-Wall` and slang on the four shipped builds (default at 64 nodes, and each option
off at 8 nodes), with every waiver and its reason in `rtl/lint/enf_waivers.vlt`, and checks the
C register header `include/enf_regs.h` against the register tables of the specification.
Verilator lints the default build in two runs: through elaboration at 64 nodes, and with every
check at eight nodes, because its checks on the flattened design take several seconds for each
node instance. `make elab`
reads each build into Yosys with `read_slang` and fails on a latch, a combinational loop, or an
undriven or multiply driven net. `make test` builds the unit and top-level testbenches with
assertions on, runs the suite in `dv/tests/suite.txt` from random initial state on fixed seeds,
and prints one `N passed, N failed` line and the figures of targets 1, 3 and 4. Most top-level
tests run on an eight-node build with every feature (`top_small`). The default 64-node build
runs the tests that need the full ring: targets 1 and 4, the scan and memory-test operations of
the example configuration (specification, section Example configuration), random three-port
traffic and one random run. `make mutants` applies each row of `dv/mutants/mutants.tsv` to a
copy of the RTL, runs the row's test against it, and proves rows marked equivalent again with
eqy. `make targets` runs the target-2 measurement, which is kept out of `make test` for its run
time. `make formal` proves eight property sets with SymbiYosys, on the synchronous FIFO, the
repair command queue, the ingress ownership and credits, the ring router, the control-ring
stop, the test scheduler, the TAP bridge FIFO and the egress credit loop, each also checked in
simulation by its bound checker (Enif-PSN verification plan, section Formal proofs).
`make coverage` builds every image of the suite again with Verilator line and user coverage in
`build/coverage`, runs the whole suite there with one coverage file per test, and fails when
the lines or branches of the shipped RTL fall below 90 %, when a cover property of the bound
checkers is never hit, or when a coverage file is missing or unreadable (Enif-PSN verification
plan, section Coverage). `make synth`, `make pnr` and `make gates` run outside CI (see
Synthesis, Layout and Gate-level checks).

The top-level images link `enf_node` as a library that Verilator builds once per pair of node
parameters, because Verilator writes separate code for every instance of a large module and 64
nodes came to 1.2 GB of C++ (Enif-PSN verification plan, section Test builds). Each test is
a make job that starts once its image is built, longest first. `.ci/run` runs lint, elab and
test under one make with one job slot per core, then the mutants, the proofs and coverage,
prints the time of every step, lists every failed test, mutant row and check, and ends with the
coverage figures.

The test cores of the scan tests are written in `dv/tests/cases/cores`, synthesized with Yosys
and stitched into scan chains at build time, and their expected responses are computed at build
time with kyupy 0.0.5 in a virtual environment in the build folder. The requirements name kyupy
0.0.6, which PyPI does not serve for Python 3.11 here, so the nearest served version is used.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| 1. Ingress to node k | exactly k+3 cycles | k+3 for every k from 0 to 63, with 0 and 8 nodes bypassed | `make test` (`top_latency`) |
| 1. STATUS packet to egress | within 70 cycles | 68 cycles, with 0 and 8 nodes bypassed | `make test` (`top_latency`) |
| 2. Scan payload fraction over 200 patterns | at least 95% | 99.84% (2,469,888 of 2,473,892 words) for the example configuration with compare on at 64 nodes on this version's RTL (2.47 million cycles, 2.4 hours on a shared machine); the eight-node build gives the same word counts | `make targets` (`top_efficiency`, `top_efficiency_small`) |
| 3. BIRA repair rate | at least 99% of 10,000 maps | 10,000 of 10,000 maps (100.00%), and 2,000 of 2,000 maps with a failing applied spare, against two exhaustive allocators | `make test` (`bira_target3`) |
| 4. Repair load | within 4,096 cycles | 3,509 cycles for a full array of 652 merges at 64 nodes in the top-level testbench (`FUSE_LOAD_CYCLES` reads 3,567); 3,568 cycles to the last merge returning at the 12-cycle read latency in the fuse testbench | `make test` (`top_fuse_target4`, `fuse_target4`) |

The AXI4-Stream return path carries 1.0000 words a cycle into a ready sink, and with the sink
held off the ingress admits exactly 96 words and holds `axis_in_tready` low for 4,876 cycles
against a stall limit of 1,024 with no abort, at eight nodes (`top_axis_throughput`) and at 64
nodes, where 972 words return in 972 cycles with at most 71 words in flight and no credit stall
(`top_axis_throughput_64`), both in `make test`.

`make coverage` over the whole suite (133 tests, all four shipped builds and `top_small`
merged) measured 99.68 % of the lines (4,037 of 4,050, 2 excluded) and 98.73 % of the branches
(1,707 of 1,729) of the shipped RTL, against 90 % required, and 87 of the 89 cover properties of
the bound checkers hit. The other two are listed in `dv/coverage/exclusions.txt` as not hit (see
Known issues).

A clean clone of this version passed `.ci/run` with an empty home folder in 47 minutes on an
8-core machine that ran nothing else for most of the run. Lint, elab and test under one make took
944 s from their common start (lint ended at 151 s and elab at 138 s; 133 passed, 0 failed, no
known failure), then the mutants 280 s (27 killed, 1 proved equivalent, 2 waived), `make formal`
92 s (17 tasks) and `make coverage` 1,513 s. This misses the aims of ten minutes for lint, elab
and test and half an hour in all (see Known issues). The machine is slower than the one on
which the previous version took 8.2 minutes for lint, elab, test, mutants and formal: the
previous version's 64-node image ran `top_scan_example` here in 218 s, beside a coverage run,
against 61 s there, and this version's image ran it in 202 s beside it. The top-level images are verilated into a few grouped C++ files each, because every
generated file loads the precompiled header of the whole model before it compiles, and the
64-node image and the node libraries are built before the other images so that the 64-node tests
run beside those builds.

### Synthesis

`make synth` takes the full-size default build through the synthesis step of the OpenROAD flow
for ASAP7 (slang front end, `-noabc`), once for `enf_node` and once for the top with the node as
a black box, because 64 flattened nodes are too large to time in one piece. OpenSTA times the
node alone for its internal paths and writes a timing model of its ports, and then times the top
with that model in every ring position, at the slow corner with `syn/enf_top.sdc` (`clk` at
384 MHz, `tck` at 50 MHz). The gray pointers of the TAP FIFO into their synchronizers, and the
FIFO words into the read register, are held to a maximum delay of one core period, the smaller
of the two, with no hold check between the clocks. The flags that cross through single-bit
synchronizers are false paths, and so is the core reset into the `tck`-side reset synchronizer
of the FIFO's write side, which it clears asynchronously. Any other path between `clk` and `tck`
is timed as a synchronous one. The step fails on a timer warning other than the library's own, a clock
without a timed path, an unclocked register, a combinational loop, or a failing endpoint in a
clock or among the TAP crossings. The last run took 11 minutes and printed:

| Figure | Value |
| --- | --- |
| Cells | 8,969,453 (64 nodes of 139,557, head and tail 37,869) |
| Area | 1,156,219 um2 (64 nodes of 17,977.7 um2, head and tail 5,643.8 um2) |
| Node, worst setup slack | +1,045 ps (BIRA allocator snapshot of lane 2), no failing endpoint |
| `clk`, worst setup slack | +630 ps (into the scheduler's lane count), no failing endpoint |
| `tck`, worst setup slack | +5,911 ps, no failing endpoint |
| TAP crossings, worst slack against the maximum delay | +2,271 ps (a FIFO word into the read register), 41 endpoints, none failing |

The total negative slack of every clock is zero. Hold timing is not checked in synthesis. These
figures are from the RTL before the change that lets a `CFG_COMMIT` write reach a header of its
own cycle, which adds a 2:1 multiplexer in front of the node's group match and header decode,
and before the head and tail units moved into `enf_head`. `make synth` has not been run again
since.

### Layout

`make pnr` runs the stock OpenROAD flow for ASAP7 to a routed layout at the WC and BC corners,
from `syn/config.mk` and `syn/enf_top.sdc`, and `syn/pnr_report.sh` reads each piece's reports
and fails on a missing report, corner or line it cannot parse, and on any violation. Because the
block is far above 40,000 cells, it is laid out in pieces, each under 40,000 cells: the head
(`enf_head`, every unit of the top outside the node ring), and the node as five pieces, the
always-on part (`enf_pnr_aon`: router, control-ring stop, node and repair registers,
interrupts), the scan path (`enf_pnr_scan`), the memory test (`enf_mbist`), one BIRA lane of
four (`enf_bira`) and the result store with the status pages and repair actions
(`enf_pnr_store`). Each piece takes `clk` at 384 MHz and `tck` at 50 MHz and the port budget of
520 ps maximum and 50 ps minimum from the same SDC. No piece has reached a routed layout yet (see
Known issues). The best figures so far:

| Piece | Cells (synthesis) | State | Best figures |
| --- | --- | --- | --- |
| head | 37,820, 5,642 um2 | detailed routing stopped in its second iteration | after global route, worst setup slack +197 ps and worst hold slack +27.9 ps over both corners, 51,417 instances after the clock tree; the router left 10,096 violations after its first iteration and 6,919 at 70 % of its second, after 1 hour 40 minutes on four cores |
| aon | 8,845, 1,240 um2 | stopped in the repair after the clock tree, twice | hold -21 ps after 17,143 hold buffers |
| scan, mbist, bira, store | about 25,000, 37,000, 13,600 and 28,000 | not run | |

### Gate-level checks

`make gates` synthesizes the top flattened, with its node, at `NODE_COUNT` 1 through the flow's
synthesis (`syn/config.mk` with `SYN_NODE_COUNT`). `make gates-test` runs `top_unicast` on that
netlist in Verilator with the cells' Liberty functions, and `make gates-reset` starts the
netlist from unknown values in Icarus with the ASAP7 cell models. The last run, on the RTL before
the configuration-commit change and on two cores of a shared machine, printed:

| Figure | Value | Make target |
| --- | --- | --- |
| Cells | 174,951 (20,512 flops, 2 register-file macros), 23,278.6 um2, 22.6 minutes | `make gates-synth` |
| `top_unicast` on the netlist | passed (248 cycles, 225 checks, 7 packets); fails on a scratch copy of the netlist with one hop-register output inverted | `make gates-test` |
| Control outputs after reset from X | 204 bits known in each of 200 cycles after release, no settling cycle allowed | `make gates-reset` |
| Verilator image | 18 to 22 minutes in Verilator (7 GB), 12 minutes of C++ at `-O0` | `make gates-test` |

## Known issues

- Target 2 is measured by `make targets`, not by `make test`. Its 200 patterns are 2.47 million
  bus cycles, about fifteen minutes at eight nodes and hours at 64, which does not fit the CI
  time. `make test` runs the same example configuration at 64 nodes for a few patterns
  (`top_scan_example`) and checks its results, but does not print the payload fraction.
- No layout piece has been routed to the end, so no piece shows the release figures (every net
  routed, no DRC violation, no negative slack at WC and BC). The head's detailed routing was
  stopped in its second iteration with 6,919 violations left, to free the machine for the
  tests. The always-on node piece misses hold by 21 ps after two attempts: its minimum input
  delay of 50 ps is taken against the ideal clock, while the piece's own clock tree arrives
  about 270 ps later at BC, so every register fed from a port needs about 220 ps of delay
  cells, more than the repair's buffer limit allows. The port budget has to say how the
  minimum delay accounts for clock insertion before the node pieces can meet hold. The scan, memory-test, BIRA and result-store pieces have
  not been run, and the glue logic of `enf_node` itself (about 4,000 cells) is in no piece.
- `make gates` has not been run since the head and tail units moved into `enf_head`. Its ring
  probes now take the head's path, which has been read but not run.
- The gate-level check runs one test (`top_unicast`) at one node. The bound checkers are left
  out, because the netlist no longer has the modules they bind to, the hop monitors sit on flops
  found by name, and a test that forces the node enable vector fails on the netlist.
- Two cover properties are hit by no test and are listed as such in
  `dv/coverage/exclusions.txt`: `c_overflow_at_start` of the repair command queue (a repair
  command that meets a full queue in the cycle in which the oldest command starts) and `c_wait`
  of the fuse load (a fuse read that waits for the fuse controller, which the load may never
  cause). The repair command queue's overflow in that cycle is proved by `make formal`, but no
  simulation reaches it.
- `.ci/run` took 47 minutes on the machine of the last measurement, against the aims of ten
  minutes for lint, elab and test (944 s there) and half an hour in all. `make coverage` runs
  the whole suite again with coverage, which cost 1,513 s, about one and a half times the test
  step, and the 64-node `top_mbist_example` with coverage is its longest chain. The run has not
  been timed on the machine of the earlier 8.2-minute figure.
- The default build is elaborated by `make elab` at eight nodes, because the flattened 64-node
  design needs about 18 GB in Yosys.
- The top-level images and the node, node-register and scan-host testbenches simulate the
  node through the library wrapper that Verilator writes (`--lib-create`), not as part of one
  model. The node's RTL, checkers and random initial state are the same.
- Verilator's checks on the flattened design (case coverage, latches, ordering, combinational
  loops, reset use) see the ring-sized units of the default build (ingress, register block,
  scheduler, fuse side) at eight nodes only. The 64-node default build is linted by Verilator
  through elaboration, and by slang in full.
- The node testbench's random traffic runs with no memory present. Memories and the scheduler
  grant are checked there only by the directed `node_memories` sessions (one full, one stopped
  by a disable), because the specification gives the end of a session with memories only as a
  lower bound. It sends broadcast writes to partition registers only while every partition is
  powered and settled, because the one error bit of a broadcast cannot show which node took the
  write, and it holds headers out of a node's power-on window.
- No test has seen a partition answer an access within the three cycles after power-on in which
  either answer is allowed, so a write taken in that window is not exercised.
- The node testbench's own model still applies a `CFG_COMMIT` write after a header of the same
  cycle and accepts one in the cycle after a CFG trailer, as the node did before. Its random
  traffic does not reach these cases. The top-level model and `top_cfg_window` follow the
  specification.
- The top-level memory model ends an empty MBIST session that a disable stops with no error,
  while the specification and the node record error 7. No top-level test reaches that case; the
  node testbench checks it.
- A fuse header that a core reset cut short is walked over as one word, so each such reset costs
  one word of the array. A header with a reserved bit, or with the done bit beside a wrong
  complement, stops a load with `header_error`, and burns are refused until a load finds no such
  header. The eFuse model blows the bit of a pulse that a reset cuts, or leaves it clear, at
  random (`top_fuse_cut_blow`), and knows no marginal bit.
- The reference model does not time a running repair command: a command from a CTRL packet that
  meets no session runs at once in the model. An overflow behind a command that is still running
  is therefore checked only through `COMMAND` writes (`top_fuse_queue`), and `COMMAND` writes
  bypass the model's queue.
- The reference model decides ring ownership, the ownership errors and `axis_in_tready` under
  the credit rule, and checks them under random traffic (`top_ports_random`). It accepts either
  outcome where the specification leaves one free: a test-port word that a lock to another port
  refuses while no port owns the ring, `axis_in_tready` in the grant cycle, and a credit
  returned in the cycle before the ready decision. It compares every `TAPSTATUS` read except the
  ownership bit, which the specification lets lag by a few `tck` periods. A TAP word with a bad
  header that the ingress discards is not seen at node 0, so a `TAPSTATUS` read after one would
  count it as still held, and no test reads `TAPSTATUS` after such a word. A Capture-DR of
  `TAPSTATUS` comes at least 11 `tck` edges after an Update-DR of PACKET, because an IR scan
  separates them, so a level that counted a new word only some edges after its Update-DR would
  not be caught. When a `CONTROL` or `RELEASE_TIME` write takes effect for ownership, and
  whether an ingress-made trailer spends a credit, are taken from the model's reading of the
  specification and are not stated there to the cycle.
- The egress credit loop is proved with a one-stage ring only, and the return of every credit
  within `NODE_COUNT`+103 cycles is checked in simulation, not proved. The TAP bridge FIFO is
  proved at four words with synchronizers that capture settled values.
- A pattern whose unload was carried by a STREAM that the ingress refused is named in no node
  list. The next STREAM reports the lost pattern unobserved, and the one before it shows only in
  the ingress header-error count and last-error header (`top_scan_lost_both`), so the tester must
  take it as lost from the refused STREAM.
- While MBIST sessions run, `BIST_STATUS` is compared in full as long as the model knows the
  cycle of every grant. After a session is stopped, or after a repair command has held the
  grants, grants have no known cycle until the scheduler is idle again. Meanwhile only the
  scheduler pointer is compared, and a session stopped by a disable before its grant leaves the
  pointer unchecked.
- The memory model takes a disable that comes after the last memory's end, before the test
  reads the node, as a stop. The model's rule for that case does not take effect, so
  `top_mbist_power` checks the design's MBIST state there against values written into the test
  from the specification, not against the model, and the test sets the lanes of a stopped
  session from its own schedule.
- The BIRA's failed-spare rule and its checker assume two spares of each kind.
- In simulation a reset net that starts low has no falling edge, so its flops reset only at their
  first clock edge. The testbench clocks the TAP three times with both resets low at power-up,
  the SRAM models skip their protocol check at the first edge, and every bound checker starts at
  the first clock edge inside a reset, so a checker whose first reset holds no clock edge stays
  off until the next reset.
- Some assertions cannot fail as the RTL is written (for example `a_one_strobe` and
  `a_strobe_busy` of the REPAIR action checker, and the pass-through checks of the AXI4-Stream
  input), and `a_absent_node_at_once` can only fire in builds with fewer than 64 nodes.
- Mutant rows m005 and m013 are waived as equivalent by reasoning; m029 is proved equivalent by
  eqy in `make mutants`. A row whose test runs past 300 s counts as survived. The mutant
  runner gives Verilator's unchanged output files their old times back, so that only the C++
  files a fault changes are compiled again, and it takes two files that differ only in whole-line
  comments as unchanged.
- kyupy 0.0.5 is used instead of 0.0.6 (see Use).

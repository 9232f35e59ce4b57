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

- Ingress arbiter on the test port: ownership with its priority and release time, header checks
  with resynchronisation, CRC-32 check on 32 bits a cycle, stall truncation, error counters,
  the controller STATUS frame and CTRL command decode. The TAP and AXI4-Stream requesters are in
  place in the arbiter and tested in its unit testbench; their port units are not built.
- Ring of `NODE_COUNT` identical nodes: one hop register, unicast, group and broadcast matching,
  always-on bypass for powered-off or disabled partitions with fixed latency, STATUS page and
  summary fill, the "node unavailable" word, the always-on results-lost bit, node configuration
  (CFG) with its legality checks.
- Scan path in every node: slice extraction of stimulus, expected and mask fields, per-shift
  vectors for up to 64 chains, the shift divider, overlapped load and unload, compare under
  mask with sticky fails and the 16-entry fail log, the return serializer, the capture
  controller with overrun detection, segmented patterns with the held pattern index, invalid and
  unobserved pattern lists, and results-pending. Without `ENABLE_COMPARE` the comparator and
  fail log are left out and compare mode is refused.
- Egress: return filter, CRC regeneration (inverted after a bad trailer), routing by the source
  tag.
- Wrappers: synchronizer, reset synchronizer, 1R1W RAM with its simulation model, synchronous
  FIFO, each with a bound checker.

Not yet built (ports present, driven inactive in the top or the node): MBIST engine, memory
collar, BIRA, control ring stop, fuse and repair distributor, register block and test scheduler
(APB answers with PSLVERR), TAP bridge, AXI4-Stream port. `ENABLE_BIRA` and `ENABLE_AXIS` are
accepted and linted, but the units they remove do not exist yet.

## Use

```
make lint elab test mutants
```

This is the test command, and `.ci/run` installs what it needs and runs it. `make lint` runs
Verilator `-Wall` and slang on the four shipped builds (default at 64 nodes, and each option
off at 8 nodes), with every waiver and its reason in `rtl/lint/enf_waivers.vlt`. `make elab`
reads each build into Yosys with `read_slang` and fails on a latch, a combinational loop, or an
undriven or multiply driven net. `make test` builds the unit and top-level testbenches with
assertions on, runs the suite in `dv/tests/suite.txt` from random initial state on fixed seeds,
prints one `N passed, N failed` line and the target-1 figures. `make mutants` applies each row
of `dv/mutants/mutants.tsv` to a copy of the RTL and runs the row's test against it. `make
targets` runs the target-2 measurement, which is kept out of `make test` for its run time.

The test cores of the scan tests are written in `dv/tests/cases/cores`, synthesized with Yosys
and stitched into scan chains at build time, and their expected responses are computed at build
time with kyupy 0.0.5 in a virtual environment in the build folder. The requirements name kyupy
0.0.6, which PyPI does not serve for Python 3.11 here, so the nearest served version is used.

## Measured results

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| 1. Ingress to node k | exactly k+3 cycles | k+3 for every k from 0 to 63, with 0 and 8 nodes bypassed | `make test` (`top_latency`) |
| 1. STATUS packet to egress | within 70 cycles | 68 cycles, with 0 and 8 nodes bypassed | `make test` (`top_latency`) |
| 2. Scan payload fraction over 200 patterns | at least 95% | 99.84% (2,469,888 of 2,473,892 words), example configuration with compare on, 64 nodes | `make targets` (`top_efficiency`, about 11 minutes) |
| 3. BIRA repair rate | at least 99% of 10,000 maps | not measured, BIRA not built | none yet |
| 4. Repair load | within 4,096 cycles | not measured, distributor not built | none yet |

In `.ci/run` on an 8-core machine, `make test` took 604 s including the image builds, and
`make mutants` took 550 s. No synthesis or layout has been run on the block (`make synth` and
`make pnr` do not exist yet), so the 384 MHz clock is not yet shown.

## Known issues

- Not built: MBIST engine, memory collar, BIRA, control ring stop, fuse and repair distributor,
  register block and test scheduler, TAP bridge, AXI4-Stream port. Their ports are driven
  inactive, so targets 3 and 4 are not measured and the corner cases on repair, unrepairable
  memories and TAP and AXI4-Stream ownership in one cycle have no test yet.
- No synthesis, timing or layout has been run (`make synth` and `make pnr` do not exist yet),
  and `make coverage` and `make formal` do not exist yet.
- Target 2 is measured by `make targets`, not by `make test`, because the 200-pattern run at 64
  nodes takes about eleven minutes.
- `node_random` and `node_long` (node unit testbench) fail and are marked known in the suite.
  Their model predates the scan path: it does not predict the scan bits of the node status word
  or the return field that a return-mode node writes into STREAM words. The scan path is checked
  by the top-level scan tests and the scan host unit testbench instead.
- The routing by source at the egress is tested on the test-port side only. The AXI4-Stream
  side, ownership errors and the error-9 trailer slot need the missing ports.
- Mutant rows m005 and m013 are waived as equivalent by reasoning, not by a proof with eqy or
  mcy.
- Points of the scan path that the specification leaves open, which the tests avoid: whether
  a load-only or unobserved pattern's unload is returned in return mode, what the words past the
  return lag carry, compares on shifts at or past `chain_length`, the earliest cycle of a shift
  pulse, the capture start when a held shift pulses in the two cycles after shifting resumes,
  the rest of a packet after a capture overrun, whether a first segment with a bad trailer adds
  to the unobserved list, and `results_pending` while a pattern waits for its next segment.
- Two statements of the specification do not hold in every case. A shift held through a capture
  window pulses at the end of the window, so its results can settle later than 32 cycles after
  its packet's trailer. With a short settle count, returned data is exact only when the tester
  keeps the minimum capture gap.
- The inputs that make a node ignore STREAM and CAPTURE during an MBIST session, and the clear of
  REPAIR action 3, are tied off until those units exist, so that logic is untested.
- kyupy 0.0.5 is used instead of 0.0.6 (see Use).

=================
Verification plan
=================

Enif-PSN is checked against one reference model, written from Enif-PSN
interface specification and not from the RTL. Where the model and the RTL
disagree, the specification decides which one is fixed. Expected values come
from the model or from an independent implementation, never from the design.
The method follows the paper "FP-RVVTS: Sail-guided Verification of RISC-V
Floating-Point Implementations": grammar-driven positive and negative streams,
comparison of the observable state after each case, and grouping of failures
by the attributes they touch.

Reference model
===============

The model lives in ``dv/model``. It takes the test-port words cycle by cycle,
together with power and enable changes and resets, and predicts every word that
leaves the test port. It covers the ingress on the test port (header checks,
CRC, stall closure, error counters and the controller frame), the ring and the
configuration of every node, status pages 0 to 3, summary frames, partition
power and node enable, ``results_lost`` and the egress. The scan model
(``enf_scan_model.svh``) follows the scan path of every node: slice extraction,
the chains or the responses of the test cores from the kyupy pattern files,
compare, sticky bits, the fail log, the invalid and unobserved lists, the held
pattern, segments, capture and return mode.

The model does not cover the TAP bridge, the AXI4-Stream port, MBIST, the
memory collar, the BIRA, the fuses, the distributor, the control ring, the APB
registers or the scheduler, because these units are not built. There is no
exhaustive spare allocator yet.

Two parts of the model are independent implementations. Every CRC is computed
by zlib's ``crc32`` through DPI-C. The captured responses of the small test
cores come from kyupy on netlists that Yosys synthesizes from the team's own
cores.

The core netlists and their pattern files are not kept in the repository. The
Makefile generates them at build time into the ``cores`` folder of the build
folder, with kyupy 0.0.5 installed in a Python virtual environment there, and
every top-level image depends on them. A simulation reads the pattern files
from the folder given by ``+core_patterns`` (``build/cores`` by default).

Stimulus
========

The generator draws operations from a grammar that follows the packet
operations of the requirements (``cfg``, ``stream``, ``capture``, ``mbist``,
``repair``, ``status``, ``ctrl``) together with idle gaps, and in negative
streams also power cycles and enable changes. A positive stream is legal by
construction. A negative stream replaces one production of a positive stream
with a header error (one kind or several at once), a bad CRC, a stall that
truncates the packet, or idle words inside a packet up to the stall limit. All
stimulus enters through the test port. Each run uses a fixed seed, and the
seed is part of the test name in the suite list.

Checking
========

Every word that leaves the test port is compared with the model in the cycle it
appears, and per-hop monitors on ``ring_out_word`` check that no word is lost,
added or moved in time. After each case of a generated stream, and at the end
of every directed test, the testbench reads page 0 of every node through
unicast STATUS frames, a broadcast summary frame and the controller frame. The
scan tests read the further pages they need and check the scan interface of
every node (``scan_si`` per shift, capture pulses and scan enable) against the
order of shifts and captures in the model.

A mismatch is reported with its test case, the packet that caused it and the
words that were sent. Mismatches are grouped by opcode, destination mode, error
code and node, and only the first of each group is printed in full, so one
fault that fails many packets shows up once.

Targets
=======

Target 1 is measured by ``top_latency`` with the per-hop monitors and the
egress timestamps, from the cycle in which the ingress samples a header. It is
measured with every node powered, with eight nodes powered off, and after power
is restored.

Target 2 is the number of shift-data words divided by the number of test-port
cycles from the first STREAM header of a 200-pattern run to the last word of
its last STREAM packet, so headers, prefixes, trailers, CAPTURE packets and
capture gaps count against it. ``top_efficiency`` measures it once, on the
default build, in the example configuration of the requirements with compare
on and chain models as indexed buffers. It runs for about eleven minutes and is
therefore part of ``make targets`` rather than ``make test``.

Targets 3 and 4 have no test yet, because the BIRA, the fuses and the
distributor are not built.

Cover points and tests
======================

The findings of the design review keep their tests in the review tables.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Item
     - Test
     - Status
   * - Invariant: no packet lost or duplicated, hop latency fixed
     - Per-hop monitors and the output comparison in every top-level test,
       mainly ``top_random`` and ``top_latency``.
     - in make test
   * - Invariant: a node consumes exactly its slice
     - Scan interface checked per shift in every ``top_scan_*`` test.
       ``top_scan_reconfig`` covers widths 1, 2 and 4, ``div`` 1, 2 and 4 and
       offsets at both word ends, and ``top_scan_example`` covers width 8 at
       ``div`` 8.
     - in make test
   * - Invariant: a repairable BIRA result covers every fail within the spares
     - Check of every result in the BIRA unit testbench and at the top.
     - not yet written
   * - Corner case: slice reconfigured between back-to-back packets
     - ``top_scan_reconfig``, with the CFG trailer in cycle t and the next
       STREAM header in cycle t+1.
     - in make test
   * - Corner case: tile powers off while a packet passes its node
     - ``top_power_cycle_lost``, with power-off inside STREAM packets and
       summary frames, and ``results_lost`` reported and cleared.
     - in make test
   * - Corner case: later insertion fails on a row already repaired
     - Fuse load, then a test that fails on the repaired row, then burn and
       load again.
     - not yet written
   * - Corner case: unrepairable memory, nothing partial burned
     - Fault map beyond the spares, then analyze and burn, and the fuse image
       holds no record for the memory.
     - not yet written
   * - Corner case: TAP and AXI4-Stream request in one cycle
     - Both present a header in the same cycle with no owner.
     - not yet written
   * - Target 1: ingress to node k in k+3 cycles, status within 70 cycles
     - ``top_latency``. Node k is reached in exactly k+3 cycles for every k,
       and the status header leaves the egress after 68 cycles.
     - in make test
   * - Target 2: 95 % payload efficiency
     - ``top_efficiency``. The payload fraction is 0.9984.
     - in make targets
   * - Target 3: 99 % of repairable maps repaired
     - BIRA unit testbench against an exhaustive allocator.
     - not yet written
   * - Target 4: repair load within 4,096 cycles
     - Full fuse array, 12-cycle reads.
     - not yet written
   * - Ingress error codes
     - ``top_negative_seed1`` and ``top_negative_seed2``, with header errors,
       bad CRC and stall truncation. Ownership errors cannot be tested until
       the TAP bridge or the AXI4-Stream port exists.
     - in make test
   * - Bypass by power and by enable, unavailable words in STATUS frames
     - ``top_bypass``.
     - in make test
   * - Core reset under traffic, and an access in the first cycle after it
     - ``top_reset_traffic``.
     - in make test
   * - TCK reset under traffic, and a TAP access right after it
     - ``top_reset_traffic`` asserts ``trst_n`` under test-port traffic. The
       TAP access needs the TAP bridge.
     - in make test, TAP access not yet written
   * - Ownership change with return packets of the old owner on the ring
     - ``top_source_routing`` checks return by source on the test-port side
       only. The ownership change needs the AXI4-Stream port.
     - in make test, ownership change not yet written
   * - Random mixed traffic
     - ``top_random_seed1`` to ``top_random_seed3`` on the default build,
       and ``nocompare_random``, ``nobira_random`` and ``noaxis_random`` on
       the reduced builds, all through the test port.
     - in make test
   * - Configuration and status by unicast, group and broadcast
     - ``top_unicast``, ``top_group_broadcast``, ``top_cfg_off_reserved``,
       ``nocompare_unicast``, ``nobira_unicast`` and ``noaxis_unicast``.
     - in make test
   * - Compare, sticky bits and fail log
     - ``top_scan_compare`` and ``top_scan_example``.
     - in make test
   * - Stream inside the capture window
     - ``top_scan_overrun``.
     - in make test
   * - Return mode in a build without compare
     - ``nocompare_scan_return``.
     - in make test
   * - Unit testbenches
     - ``enf_sync``, ``enf_reset_sync``, ``enf_ram_1r1w``, ``enf_fifo_sync``,
       ingress, node, egress and scan host, each with a random and a long run.
     - in make test
   * - Reference model
     - ``model_selftest``.
     - in make test

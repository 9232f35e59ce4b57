=================
Verification plan
=================

Enif-PSN is checked against one transaction-level reference model, written from
Enif-PSN interface specification by engineers who do not read the RTL. Where
the model and the RTL disagree, the specification decides which one is fixed.
Expected values come from the model or from an independent implementation,
never from the design. The method follows the paper "FP-RVVTS: Sail-guided
Verification of RISC-V Floating-Point Implementations": grammar-driven positive
and negative streams, comparison of the whole observable state after each case,
reduction of a failure to its setup and one packet, and grouping of failures by
the attributes they touch.

Reference model
===============

The model lives in ``dv/model`` and takes packets, APB accesses, power and
enable changes and resets in order. It holds the ingress owner and counters,
every node's configuration, held pattern state, sticky bits, fail logs and
lists, the MBIST engine over SRAM fault models, the BIRA with its result store,
the repair registers with their fused bits, the fuse array and the distributor,
and the block registers. From these it predicts every returned packet and every
register read.

Three parts of the model are independent implementations. Every CRC is computed
by zlib's ``crc32`` through DPI-C. The captured responses of the small test
cores come from kyupy on netlists that Yosys synthesizes from the team's own
cores. The target of the BIRA is measured against an exhaustive spare allocator
that tries every assignment of the two spare rows and two spare columns.

Stimulus
========

The generator draws operations from a grammar that follows the packet
operations of the requirements (``cfg``, ``stream``, ``capture``, ``mbist``,
``repair``, ``status``, ``ctrl``) together with APB accesses, ownership
changes, power cycles and resets. A positive stream is legal by construction. A
negative stream mutates exactly one production of a positive stream, for
example an undefined opcode, a bad destination or length, a reserved bit, a bad
CRC, a truncated packet, a test-port word while another port owns the ring, an
out-of-sequence segment or a short capture gap. Each run uses a fixed seed, and
the seed is part of the test name in the suite list.

Checking
========

After each test case the testbench compares the whole observable state with the
model: every page of every node through unicast STATUS frames, the controller
frame, the block registers and the node registers through APB, ``mem_repair``
of every memory, and the eFuse array image. Returned packets are compared word
by word as they leave, and per-hop monitors on ``ring_out_word`` check that no
word is lost, added or moved in time.

A failing case is reduced to the state setup (reset, configuration, fuse image
and fault maps) plus the one packet that fails, by replaying shorter prefixes
of the stream from the same setup. The reduced case is kept in
``dv/tests/cases`` and added to the suite. Failures are grouped by the
attributes they touch (opcode, destination mode, source port, error code, scan
mode, page and field, build option), so that one fault that fails many cases
shows up once.

Targets
=======

Target 1 is measured by ``top_latency`` with the per-hop monitors and the
egress timestamps, with and without bypassed nodes. Target 2 is the number of
shift-data words divided by the number of test-port cycles from the first
STREAM header of a 200-pattern run to its last trailer, so headers, prefixes,
trailers, CAPTURE packets and capture gaps count against it. It runs once, on
the default build, in the example configuration of the requirements with
compare on and chain models as indexed buffers. Target 3 runs 10,000 seeded
fault maps with up to six failing cells at the BIRA unit testbench, with the
fail records in March order, and a few of them through the whole March path at
the top. Target 4 reads ``FUSE_LOAD_CYCLES`` and checks ``mem_repair`` after a
reset with a full fuse array and reads that take 12 cycles.

Cover points and tests
======================

Status is one of "planned in this round" or "not yet written", and no test in
this table has run yet. The findings of the design review keep their tests in
the review tables.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Item
     - Cover point or test
     - Status
   * - Invariant: no packet lost or duplicated, hop latency fixed
     - Per-hop monitors in ``top_random`` and ``top_latency``. Cover every
       opcode in every destination mode, and idle words inside packets.
     - planned in this round
   * - Invariant: a node consumes exactly its slice
     - Scoreboard of ``scan_si`` per shift in ``top_unicast`` and
       ``top_group_broadcast``. Cover every width, offsets at both word ends,
       and ``div`` 1 and 64.
     - planned in this round
   * - Invariant: a repairable BIRA result covers every fail within the spares
     - Check of every result in the BIRA unit testbench and at the top.
     - not yet written
   * - Corner case: slice reconfigured between back-to-back packets
     - CFG trailer in cycle t, next STREAM header in cycle t+1.
     - not yet written
   * - Corner case: tile powers off while a packet passes its node
     - ``top_power_cycle_lost``. Power-off inside STREAM and STATUS packets,
       ``results_lost`` reported and cleared.
     - planned in this round
   * - Corner case: later insertion fails on a row already repaired
     - Fuse load, then a test that fails on the repaired row, then burn and
       load again.
     - not yet written
   * - Corner case: unrepairable memory, nothing partial burned
     - Fault map beyond the spares, then analyze and burn, and the fuse
       image holds no record for the memory.
     - not yet written
   * - Corner case: TAP and AXI4-Stream request in one cycle
     - Both present a header in the same cycle with no owner.
     - not yet written
   * - Target 1: ingress to node k in k+3 cycles, status within 70 cycles
     - ``top_latency``, with and without bypassed nodes.
     - planned in this round
   * - Target 2: 95 % payload efficiency
     - Payload run in the example configuration.
     - not yet written
   * - Target 3: 99 % of repairable maps repaired
     - BIRA unit testbench against the exhaustive allocator.
     - not yet written
   * - Target 4: repair load within 4,096 cycles
     - Full fuse array, 12-cycle reads.
     - not yet written
   * - Every ingress error code, and CRC errors on returned packets
     - ``top_negative``.
     - planned in this round
   * - Bypass by power and by enable, unavailable words in STATUS frames
     - ``top_bypass``.
     - planned in this round
   * - Core reset under traffic, and an access in the first cycle after it
     - ``top_reset_traffic``.
     - planned in this round
   * - TCK reset under traffic, and a TAP access right after it
     - TAP packet in flight when ``trst_n`` falls.
     - not yet written
   * - Ownership change with return packets of the old owner on the ring
     - ``top_source_routing``, in both directions, at the shortest release
       time.
     - planned in this round
   * - Random mixed traffic from all ports
     - ``top_random``.
     - planned in this round

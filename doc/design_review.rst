=============
Design review
=============

The design was reviewed before design work began, by reviewers who had taken
no part in it. They worked concrete cases through it and reported only faults
that they could show with a failing case. Every finding below except R10 is
closed by a rule of Enif-PSN interface specification, and the fix column states
that rule. R10 concerns the verification runs and is closed by the way the
targets are measured.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 33 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - In return mode on a shared slice, node 0 writes its unload bits over
       the stimulus bits, node 1 shifts them in as its own stimulus, and the
       tester sees only the unload of the last node.
     - high
     - Every node returns data in a return field of its own. CFG refuses a
       return field that overlaps the node's own fields, and the
       specification states the chip-wide rule for fields read downstream.
     - ``top_scan_return``, which also checks that CFG refuses an
       overlapping return field
   * - R2
     - A bad trailer on the packet that loads pattern N and unloads N-1
       marked only N invalid, so a real fail of N-1 was dropped. The compare
       results of the last shift drained after the trailer and were counted
       under the next packet.
     - high
     - Both the loaded and the unloaded pattern become invalid. Every result
       carries the tag of the pattern whose shift produced it, and the
       verdict is applied by tag.
     - ``top_scan_crc``
   * - R3
     - The egress chose its output by the current owner. After ownership
       moved, an AXI4-Stream status request left on the test port, its
       credits never came back and the AXI4-Stream port hung. A test-port
       return packet still on the ring overflowed the AXI4-Stream FIFO.
     - high
     - The ring word carries its source port, and the egress routes and
       returns credits by source.
     - ``top_source_routing`` (packets from all three ports),
       ``top_axis_route``, ``top_ports_ownership`` and
       ``top_ports_handover`` (owners change at a release time of one cycle
       with replies of the last owner on the ring, and test-port replies pass
       while the AXI4-Stream sink holds 95 words)
   * - R4
     - A 64-word credit loop was shorter than the round trip of about 70
       cycles, which capped AXI4-Stream throughput near 93 %. A TREADY held
       low for lack of credit counted toward the stall limit and aborted the
       packet.
     - medium
     - A 96-word FIFO with 96 credits. Only cycles in which the source offers
       nothing count toward the release time and the stall limit.
     - ``top_axis_backpressure``, ``axis_random``,
       ``top_axis_throughput`` and ``top_ports_handover`` (every credit
       returns after a stall of 3,000 cycles)
   * - R5
     - A second MBIST session overwrote the new slots of the first, and a
       retest after soft repair found nothing new, so a burn wrote nothing and
       the repair was gone after the next boot.
     - high
     - A fused bit per repair-register slot. The result store gathers slots
       until a burn or a clear, and a burn writes every slot that is not
       fused. Pending slots cover new fails and applied slots do not.
     - ``top_repair_state`` (two sessions gather the slots of one memory,
       then a soft repair, a retest and a burn, and a core reset loads the
       burned slots back), ``top_mbist_repair``, ``top_fuse_soft``,
       ``top_fuse_burn``, ``bira_smoke`` and ``fuse_random``
   * - R6
     - A bad header dropped STREAM N and its capture, so STREAM N+1 unloaded
       chains that still held the response of N-1 and reported false fails
       under N. A tile power cycle did the same.
     - high
     - The prefix carries the unload index. The node holds the index of the
       pattern in its chains with a valid bit and compares only on a match.
       Otherwise it reports the pattern unobserved.
     - ``top_scan_lost`` and ``top_scan_lost_both`` (a stream and its
       capture refused at the ingress, then both passing a powered-off
       tile)
   * - R7
     - A burn stopped by a read-back mismatch left a partial record, which
       loaded a wrong row or stopped every later load at its parity error.
     - high
     - Each burn is a block with a length and a done bit that is blown last,
       and the loader skips a block without its done bit. A header that a
       reset cut short fails its complement check and is walked over as one
       word.
     - ``top_fuse_stuck``, ``top_fuse_header_stuck`` (a stuck bit in the
       header word), ``top_fuse_burn``, ``top_fuse_cut`` and
       ``top_fuse_cut_blow`` (core resets in mid-burn, with cut pulses that
       blow or not), ``fuse_random`` and ``fuse_long``, which also cut burns
       with a core reset at every step
   * - R8
     - With four lanes requested and a cap of two, the node at the pointer was
       never granted and strict round robin hung every node. A node disabled
       by APB gave its grant back while its engine kept running, above the
       cap.
     - high
     - The grant carries a lane count clipped to the cap. A disable or
       power-off stops the engine first, and the grant returns only then.
     - ``top_mbist_cap``, ``top_mbist_power``, ``sched_random``,
       ``sched_long`` and ``mbist_random``
   * - R9
     - The example configuration (8-bit slice, 64 chains, div 8, compare on)
       needed 192 bits a shift and got 64, so every node
       refused it and the payload-efficiency run carried no data.
     - high
     - Expected and mask data come from fields of their own in the same
       words, so the example uses 24 bits at div 8 (Enif-PSN interface
       specification, section Example configuration).
     - ``top_scan_example`` (the example configuration with compare on at
       64 nodes, three patterns) and ``top_efficiency`` in make targets
   * - R10
     - Measuring every target at full size in every build did not fit the CI
       time. The payload run on 48 tiles with real shift arrays took 2.46
       million cycles, and the BIRA target through March C- on the largest
       memory took 819 million.
     - medium
     - Payload efficiency is measured once, on the default build in the
       example configuration, with chain models as indexed buffers. Reduced
       builds run at a small node count. The BIRA target runs at the BIRA
       unit testbench with fail records in March order, and a few maps go
       through the whole March path at the top.
     - ``bira_target3`` in make test, which measures target 3 at the BIRA
       testbench. Target 2 is measured by ``top_efficiency`` in make targets,
       outside CI. The README gives the CI time.

Second review
=============

A second review, under the same rules, found six more cases.

.. list-table::
   :header-rows: 1
   :widths: 6 32 9 35 18

   * - Case
     - Failing case
     - Severity
     - Rule in the specification
     - Test
   * - 1
     - A middle segment of a pattern is lost to a header error or arrives with
       a bad trailer. The later segments shift on, and the pattern commits
       with part of its stimulus and expected data missing.
     - high
     - The second prefix word carries the segment's start shift. A pattern
       commits, and the held valid bit is set, only when every segment from
       the first arrived in sequence with a good trailer. Otherwise the
       pattern is invalid and ``stream_error`` is set (section Pattern
       validity).
     - ``top_scan_segments``
   * - 2
     - A burn, a fuse load or a soft repair runs while an MBIST session is
       allocating slots, or two such commands overlap, so slots that the BIRA
       counted as free or taken change under it.
     - high
     - Repair commands queue in order, four deep. Each starts only when the
       earlier commands have finished and no session has held a grant for
       eight cycles, no session is granted while one is queued or running,
       and a queue overflow is counted and reported (section Command queue).
     - ``top_fuse_queue`` and ``fuse_random`` for the queue and the wait of
       eight cycles after the last grant, ``sched_random`` and ``sched_long``
       for the held grants, ``top_fuse_session`` for commands that meet a
       session at the top, ``top_fuse_first`` for commands that arrive in the
       first cycles after a core reset and wait for the load after reset.
   * - 3
     - A STATUS frame right behind the last STREAM packet passes the node
       before the verdict of the last shifts and the last log entries, and
       the tester reads incomplete results as final.
     - medium
     - Every result of a STREAM packet settles within a fixed number of
       cycles after its trailer, and the node status word has
       ``results_pending`` while a result awaits its verdict or the log queue
       is not empty (section Settling and results_pending).
     - ``top_scan_pending``
   * - 4
     - A burned slot left the result store before it reached the repair
       register as fused, so the next test saw it free and allocated it
       again.
     - high
     - After a burn verifies, each burned slot is merged into its repair
       register with its address and fused bit set, and only then removed
       from the result store (section Analyze and burn).
     - ``top_fuse_retest``, ``top_fuse_flow`` (two insertions on every node,
       each burned, booted and tested again without a fail, the second block
       checked against the slots fused before it), ``top_fuse_burn`` and
       ``fuse_random``
   * - 5
     - The unrepairable flag sat with the BIRA results in the partition and
       was lost over a power cycle, so a later burn wrote a partial repair
       for the memory.
     - high
     - The flag is kept in the always-on part beside the repair register,
       and a clear removes it only together with the memory's unfused slots
       (section Result store).
     - ``top_repair_state`` for a flagged memory with soft-repaired slots
       over a power cycle, the burn and boot that leave it out, and a flag
       that only REPAIR action 2 (packet or ``ACTION``) and a core reset
       clear, ``top_mbist_power`` for the flag over a power cycle in
       mid-session, ``top_fuse_power`` for a burn after the flagged
       memory's partition was power-cycled, and ``fuse_random``
   * - 6
     - A tile power-cycles during a scan run. Its results and configuration
       are gone, and its status afterwards looks clean.
     - high
     - The always-on ``results_lost`` bit is set at power-off and reported
       in every status word of the node until it is cleared (section
       Partition power).
     - ``top_power_cycle_lost``, ``top_scan_lost`` and
       ``top_scan_lost_both``

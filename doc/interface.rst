================================
Enif-PSN interface specification
================================

Design
======

Enif-PSN carries scan data, memory tests and repair commands from a tester or a
boot processor to the partitions of a chip, and brings their results back.
Packets enter at the head of a data ring from one of three ingress ports (the
parallel test port, the AXI4-Stream port and the TAP bridge), pass every node
with one register per hop and leave at the tail. Packets that carry the return
flag go out through the egress. The ring never stalls, so a tester can drive
the test port at full rate.

Each node (``enf_node``) serves one partition and has three parts. The
always-on part (``enf_node_aon``) contains the router with its bypass, the
control-ring stop, the always-on node registers, the repair registers with
their fused bits and unrepairable flags, the status pages and the interrupts.
The partition (``enf_node_part``) can be powered off. It contains the node
configuration and the scan host with its capture controller, response
comparator and fail log (``enf_node_scan``), the MBIST engine with four lanes
(``enf_mbist``), the BIRA of each lane (``enf_bira``), and the repair actions,
the result store and the partition's words of the status pages
(``enf_node_store`` with ``enf_node_part_status``). The isolation
(``enf_node_iso``) holds every signal from the partition to the always-on
part, and the node's scheduler request, at zero while the partition is in
reset and in the first cycle after its reset releases.

A second, narrower ring (the control ring) carries register accesses from the
APB bridge and from the fuse and repair distributor to the nodes. A test
scheduler at the head grants memory test sessions within a chip-wide cap.

Scan chains, partition clock gates, SRAMs with their spare rows and columns and
the eFuse macro are testbench models. This specification gives the timing that
those models must present at their digital interfaces.

Clocks
------

The core clock ``clk`` runs at 384 MHz and clocks everything except the TAP
controller, the packet data register of the TAP bridge and the write side of
its FIFO, which run on ``tck`` at up to 50 MHz. APB4 runs on ``clk``. Each
domain has an active-low asynchronous reset (``rst_n`` and ``trst_n``) whose
release is synchronized in its own domain.

Cycle n is the ``clk`` period that follows rising edge n. A register loaded at
edge n holds its value in cycle n, and a testbench samples it at edge n+1.
Reserved fields of a packet must be zero wherever this specification says so.
Reserved register bits read as zero and ignore writes.

Parameters and sizes
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Parameter
     - Default
     - Meaning
   * - ``NODE_COUNT``
     - 64
     - Number of nodes, 1 to 64. Node k is the k-th hop after the head.
   * - ``ENABLE_COMPARE``
     - 1
     - On-chip compare of unload data.
   * - ``ENABLE_BIRA``
     - 1
     - Built-in redundancy analysis, result stores, analyze, burn and soft
       repair.
   * - ``ENABLE_AXIS``
     - 1
     - AXI4-Stream ingress and egress.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Size
   * - Bus word
     - 32 bits
   * - Slice field
     - 1 to 8 bits at any offset, per node
   * - Scan chains per node
     - 64, each up to 65,535 shifts long
   * - Multicast groups
     - 16
   * - Memories per node
     - 32, tested by up to 4 lanes at a time
   * - Largest memory
     - 4,096 words of 32 bits, 512 physical rows by 256 physical columns
   * - Spares per memory
     - 2 rows and 2 columns
   * - Scan fail log, memory fail log
     - 16 entries each, per node
   * - BIRA fail CAM
     - 8 entries per lane
   * - eFuse array
     - 256 words of 32 bits
   * - TAP bridge FIFO
     - 8 words
   * - AXI4-Stream egress FIFO
     - 96 words

Ports
=====

Every port is synchronous to ``clk`` except where the table says otherwise.
Per-node ports are arrays indexed by node, and memory ports are indexed by node
and memory.

.. list-table::
   :header-rows: 1
   :widths: 24 8 20 48

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock.
   * - ``rst_n``
     - in
     - 1
     - Core reset, asynchronous, active low.
   * - ``tck``, ``trst_n``, ``tms``, ``tdi``
     - in
     - 1 each
     - TAP clock, TAP reset (asynchronous, active low), mode select and data
       in, all in the TCK domain.
   * - ``tdo``, ``tdo_en``
     - out
     - 1 each
     - TAP data out and its output enable, TCK domain.
   * - ``tp_in_valid``, ``tp_in_data``
     - in
     - 1, 32
     - Test port input. A word is presented when ``tp_in_valid`` is high and
       is never stalled.
   * - ``tp_out_valid``, ``tp_out_data``
     - out
     - 1, 32
     - Test port output. ``tp_out_data`` is zero while ``tp_out_valid`` is
       low.
   * - ``axis_in_tvalid``, ``axis_in_tready``, ``axis_in_tdata``,
       ``axis_in_tlast``
     - in, out, in, in
     - 1, 1, 32, 1
     - AXI4-Stream ingress.
   * - ``axis_out_tvalid``, ``axis_out_tready``, ``axis_out_tdata``,
       ``axis_out_tlast``
     - out, in, out, out
     - 1, 1, 32, 1
     - AXI4-Stream egress.
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr``,
       ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 1, 1, 1, 16, 32, 4, 3
     - APB4 requester signals.
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - APB4 completer signals.
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level.
   * - ``node_power_on``
     - in
     - ``NODE_COUNT``
     - Partition powered, asynchronous.
   * - ``scan_si``
     - out
     - ``NODE_COUNT`` × 64
     - Scan chain inputs.
   * - ``scan_so``
     - in
     - ``NODE_COUNT`` × 64
     - Scan chain outputs.
   * - ``scan_en``, ``cg_en``
     - out
     - ``NODE_COUNT`` each
     - Scan enable and partition clock-gate enable.
   * - ``mem_req``
     - out
     - ``NODE_COUNT`` × 32 × 58
     - Memory request (``enf_mem_req_t``).
   * - ``mem_rdata``
     - in
     - ``NODE_COUNT`` × 32 × 32
     - Memory read data.
   * - ``mem_desc``
     - in
     - ``NODE_COUNT`` × 32 × 14
     - Static memory descriptor (``enf_mem_desc_t``).
   * - ``mem_repair``
     - out
     - ``NODE_COUNT`` × 32 × 38
     - Repair register (``enf_repair_reg_t``).
   * - ``fuse_read_en``, ``fuse_program_en``
     - out
     - 1 each
     - eFuse read strobe and program pulse.
   * - ``fuse_addr``, ``fuse_bit``
     - out
     - 8, 5
     - eFuse word address and bit index.
   * - ``fuse_read_valid``, ``fuse_read_data``
     - in
     - 1, 32
     - eFuse read data and its strobe.

The memory structures are packed with the first field listed at the most
significant end.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Field
     - Bits
     - Meaning
   * - ``rd_en``
     - 57
     - Read request.
   * - ``rd_addr``
     - 56:45
     - Read word address.
   * - ``wr_en``
     - 44
     - Write request.
   * - ``wr_addr``
     - 43:32
     - Write word address.
   * - ``wr_data``
     - 31:0
     - Write data. Bits at and above the data width are zero.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Descriptor field
     - Bits
     - Meaning
   * - ``present``
     - 13
     - A memory is connected.
   * - ``two_port``
     - 12
     - One read and one write port. Otherwise a single port.
   * - ``addr_bits``
     - 11:8
     - The memory has 2^addr_bits words.
   * - ``column_mux_log2``
     - 7:6
     - Column mux of 1, 2, 4 or 8.
   * - ``data_width_minus_one``
     - 5:0
     - Data width less one.

A descriptor is valid when ``present`` is set, ``addr_bits`` is at most 12,
``data_width_minus_one`` is at most 31, and ``addr_bits - column_mux_log2``
lies between 0 and 9. A memory with an invalid descriptor is treated as absent.
The descriptor must not change while the core is out of reset.

The repair register layout is given in Repair registers.

Data ring and packets
=====================

Ring word
---------

The data ring carries ``enf_ring_word_t``. Idle words (``valid`` low) have
every other field zero, and nodes forward them unchanged.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 37
     - A word is present.
   * - ``kind``
     - 36:35
     - 1 header, 2 payload, 3 trailer. 0 only on idle words.
   * - ``trailer_ok``
     - 34
     - On a trailer, high when the CRC was good and the packet complete. Zero
       on every other word.
   * - ``source``
     - 33:32
     - Port that sent the packet. 0 test port, 1 TAP bridge, 2 AXI4-Stream.
       3 is never used.
   * - ``data``
     - 31:0
     - Packet word.

The ingress marks the kinds from the header length, so the nodes never count
length. A packet can have idle words between its words.

Packet format
-------------

A packet is a header word, ``length`` payload words and a trailer word.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Header bits
     - Field
   * - 31:28
     - Opcode.
   * - 27:26
     - Destination mode. 0 unicast, 1 group, 2 broadcast, 3 controller.
   * - 25:20
     - Node number (unicast, below ``NODE_COUNT``) or group number (group
       mode, 0 to 15). Zero in broadcast and controller modes.
   * - 19
     - Return flag. The tail sends the packet to the egress instead of
       dropping it.
   * - 18:16
     - Reserved, zero.
   * - 15:0
     - Payload length in words.

.. list-table::
   :header-rows: 1
   :widths: 10 14 34 42

   * - Opcode
     - Name
     - Destination modes
     - Payload length
   * - 1
     - CFG
     - unicast, group, broadcast
     - 3
   * - 2
     - STREAM
     - unicast, group, broadcast
     - 2 to 65,535
   * - 3
     - CAPTURE
     - unicast, group, broadcast
     - 0
   * - 4
     - STATUS
     - unicast, group, broadcast, controller
     - 17 for unicast and controller, ``NODE_COUNT`` + 1 for group and
       broadcast. The return flag must be set.
   * - 5
     - MBIST
     - unicast, group, broadcast
     - 10
   * - 6
     - REPAIR
     - unicast, group, broadcast
     - 1
   * - 7
     - CTRL
     - controller
     - 1

Opcodes 0 and 8 to 15 are undefined. The return flag may be set on any opcode.
CFG, CAPTURE, MBIST, REPAIR and CTRL packets act only when their trailer
arrives with ``trailer_ok`` high.

The trailer holds the CRC-32 that zlib's ``crc32`` returns over the header and
the payload, each word taken as four bytes with the least significant byte
first (reflected polynomial 0xEDB88320, initial value and final XOR
0xFFFFFFFF). For example, a broadcast CAPTURE packet is the header 0x38000000
followed by the trailer 0x09466782.

Latency
-------

A word sampled on the test port at edge t is held by the ingress port register
in cycle t, by the check register in cycle t+1 and by the hop register of node
k in cycle t+k+2. A testbench that samples the node output ``ring_out_word`` of
node k sees it at edge t+k+3, so ingress to node k takes exactly k+3 cycles.
For the AXI4-Stream port and the TAP bridge, t is the edge at which the word
transfers into the ingress. Testbench monitors may sample ``ring_out_word`` of
every ``enf_node`` instance.

The egress has two stages after the tail. With N for ``NODE_COUNT``, a word of
a returned packet is held by the return filter in cycle t+N+2 and by the output
register in cycle t+N+3, and the tester samples it on ``tp_out`` at edge t+N+4,
which is 68 cycles at 64 nodes. A word of a returned AXI4-Stream packet is
offered on ``axis_out`` with ``axis_out_tvalid`` high in exactly cycle t+N+5
when the egress FIFO holds no earlier word, so a ready sink takes it at edge
t+N+6, 70 cycles at 64 nodes. These latencies do not change when nodes are
bypassed.

Ingress
-------

Ownership
~~~~~~~~~

Exactly one of the test port, the TAP bridge and the AXI4-Stream port owns the
data ring, or none. The owner is coded as 0 none, 1 test port, 2 TAP bridge and
3 AXI4-Stream (``enf_owner_e``). With no owner, a port that presents a word is
granted in that cycle, and the word is taken as the header of a packet. When
several ports present a word in one cycle, the fixed priority is test port,
then TAP bridge, then AXI4-Stream. While the ownership lock is set (register
``CONTROL``), only the locked port can be granted, and a lock to owner 0 lets
no port be granted. A change of the lock does not take the ring from the
present owner and applies from the next grant. A ``CONTROL`` write that
completes at edge w is in force from cycle w, so a word that a port presents in
cycle w or later is granted under the new lock, and the first word that it
decides transfers at edge w+1.

The owner keeps the ring until its source has been idle outside a packet for
``RELEASE_TIME`` cycles (a value of 0 acts as 1). The ring has no owner from
the next cycle. A source is idle in a cycle when it offers nothing, which means
``tp_in_valid`` low, a TAP bridge word with ``valid`` low or ``axis_in_tvalid``
low. A cycle in which the ingress holds ``axis_in_tready`` low while
``axis_in_tvalid`` is high is never idle. A ``RELEASE_TIME`` write that
completes at edge w is compared from cycle w. The idle cycles counted before w
are kept, so when the run of idle cycles up to and including cycle w already
reaches the new value, the ring has no owner from cycle w+1.

Inside a packet, a source that has been idle for ``STALL_LIMIT`` consecutive
cycles has its packet closed early (error 7). The run of idle cycles starts
again after the cycle that completes the limit. A value of 0 disables the limit.
The TAP bridge delivers at most one word per 37 TCK periods, which is about 284
cycles at 50 MHz, so software must keep the limit above the word interval of
the TCK in use, or disable it, while the TAP bridge sends.

A packet whose remaining words the ingress discards after an error lasts until
the discard ends (see Header and trailer checks), and its port keeps the ring
until then. The stall limit applies to a discard as to the rest of the packet.
When the limit completes during a discard, the discard ends without an error
and the next word of the port is taken as a header. The idle cycle in which a
discard ends, or in which the stall limit closes a packet, still belongs to the
packet, so the release time counts idle cycles from the cycle after it. With
the stall limit at 0, an AXI4-Stream port that stops sending keeps the ring
until it sends the word with ``axis_in_tlast`` high, and the TAP bridge until
it sends the word with ``last`` set or is aborted.

A test-port word that the ring does not take is dropped and counted (error 10).
This happens while another port owns the ring, and also while no port owns it
and the ownership lock refuses the test port, a lock to owner 0 included.
Each dropped word counts once. The AXI4-Stream port waits with
``axis_in_tready`` low, and the TAP bridge keeps its words in its FIFO.

Test port
~~~~~~~~~

Every cycle with ``tp_in_valid`` high presents one word. Outside a packet the
word is a header. The following words with ``tp_in_valid`` high are the payload
and the trailer.

AXI4-Stream ingress
~~~~~~~~~~~~~~~~~~~

A word transfers at a rising edge where ``axis_in_tvalid`` and
``axis_in_tready`` are both high. ``axis_in_tlast`` must be high on the trailer
and low on every other word. ``axis_in_tready`` may be low in the cycle in
which the port is granted. After that, it is high while the port owns the ring
and ``axis_in_tvalid`` is high, except that a word of a packet whose header has
the return flag set waits while the ingress holds no egress credit. Outside a
core reset, ``axis_in_tready`` is free while ``axis_in_tvalid`` is low. The
ingress holds 96 credits after reset,
spends one for every word of a returning AXI4-Stream packet that it admits
(header, payload and trailer) and regains one for every word that transfers on
``axis_out``. A credit whose pulse comes in cycle e can be spent from cycle e+1.
Words discarded after an error need no credit.

A trailer that the ingress makes itself also spends a credit when it closes a
returning AXI4-Stream packet, because it leaves on ``axis_out`` like any other
trailer. Only the stall trailer (error 7) is such a case. An abort (error 9)
closes TAP bridge packets only, and the trailer of error 8 is the word with
``axis_in_tlast`` high, which transfers and spends its credit as a word. When
the stall limit completes in a cycle in which the ingress holds no credit, the
ingress holds ``axis_in_tready`` low and places the trailer in the first cycle
in which it holds a credit.

The port has no register slice. ``axis_in_tready`` depends combinationally on
``axis_in_tvalid``, because a port with no owner is granted in the cycle of its
word, and on the return flag of the packet, which for a header is bit 19 of
``axis_in_tdata`` in the same cycle. The first transfer after a core reset can
complete at edge 7 (see Core reset).

TAP bridge words
~~~~~~~~~~~~~~~~

The TAP bridge presents the words of its FIFO in order, each with a ``last``
bit that the host sets on the final word of a packet. A word transfers when the
bridge offers it and the ingress is ready, which it is while the TAP bridge
owns the ring. The ingress uses ``last`` only to find the end of a packet that
it discards.

Header and trailer checks
~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress checks every header in the check stage (defined opcode, a
destination mode and node or group number that are legal for the opcode,
reserved bits zero, a length that is legal for the opcode, and the return flag
on STATUS). A header that fails never enters the ring. The ingress then
discards the port's words until a cycle with ``tp_in_valid`` low (test port),
through the word with ``axis_in_tlast`` high (AXI4-Stream) or through the word
with ``last`` set (TAP bridge). A discard also ends when the stall limit
completes (see Ownership).

The trailer always enters the ring. Its ``trailer_ok`` is high when the trailer
equals the CRC over the header and payload as received. When a packet stops
early (error 7, 8 or 9), the ingress closes it with a trailer whose
``trailer_ok`` is low and whose data is zero. For error 8, the word with
``axis_in_tlast`` high becomes that trailer. A header that carries
``axis_in_tlast`` never enters the ring, whatever its length, and is counted as
error 8 with that header. For error 7 the trailer takes the place of the idle
word that completes the limit, or comes later in a returning AXI4-Stream packet
while the ingress holds no credit (see AXI4-Stream ingress). For error 9 it
takes the place of the cycle in which the abort is seen.
After error 7 the remaining
words of an AXI4-Stream packet are discarded through the word with
``axis_in_tlast`` high, and those of a TAP packet through the word with
``last`` set. The test port has been idle for the whole stall limit by then,
so its next word is taken as a header. The error codes, their priority and
their counters are given in Errors.

Controller frames and commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress fills a controller STATUS frame as it passes the check stage (see
Controller frame). A CTRL packet passes its command to the fuse and repair
distributor when its trailer is good, and command 5 is carried out by the
ingress itself in that cycle.

Routing in the nodes
--------------------

On a header, node k takes the packet when the mode is unicast and the node
number is k, when the mode is group and its membership mask has the group's bit
set, and always in broadcast mode. Controller packets are taken by no node. A
node delivers the header, payload and trailer of a packet that it takes to its
partition while it is available (powered and enabled).

A node never adds or removes a word. It replaces bits only in two places: its
return field in STREAM payload words in return mode, and the words that it owns
in STATUS frames. Every packet reaches the tail, where a packet without the
return flag becomes idle words.

A node is bypassed while its partition is powered off or it is disabled
(register ``NODE_ENABLE``). A bypassed node keeps its hop register and forwards
every word unchanged, except that it writes the unavailable word into the
STATUS words that it would own. The exact switching times are given in Resets
and power.

Egress
------

The egress forwards the words of packets that have the return flag, one by one,
and drops the others. It replaces each trailer by the CRC over the header and
payload as they left the ring, inverted bitwise when ``trailer_ok`` was low, so
the tester sees a bad CRC. It routes each packet by its ``source``. Packets
from the test port and the TAP bridge leave on ``tp_out``, and packets from the
AXI4-Stream port enter the AXI4-Stream egress FIFO and leave on ``axis_out``,
with ``axis_out_tlast`` high on the trailer. A change of owner while packets
are on the ring therefore sends none of them astray. The credits of the
AXI4-Stream ingress keep the FIFO from overflowing however long
``axis_out_tready`` stays low. A word that transfers on ``axis_out`` at edge e
returns its credit to the ingress as a one-cycle pulse in cycle e.

Node configuration
==================

A CFG packet carries three payload words (``enf_cfg_t``).

.. list-table::
   :header-rows: 1
   :widths: 10 12 20 58

   * - Word
     - Bits
     - Field
     - Meaning
   * - W0
     - 4:0
     - ``stim_offset``
     - Lowest bit of the stimulus field.
   * - W0
     - 8:5
     - ``width``
     - Field width, 1 to 8, shared by every field of the node.
   * - W0
     - 13:9
     - ``exp_offset``
     - Lowest bit of the expected field.
   * - W0
     - 18:14
     - ``mask_offset``
     - Lowest bit of the mask field.
   * - W0
     - 23:19
     - ``ret_offset``
     - Lowest bit of the return field.
   * - W0
     - 25:24
     - ``mode``
     - 0 off, 1 compare, 2 return, 3 load (stimulus only, unload discarded).
   * - W0
     - 31:26
     - reserved
     - Zero.
   * - W1
     - 15:0
     - ``chain_length``
     - Shifts per pattern, 1 to 65,535.
   * - W1
     - 22:16
     - ``chain_count``
     - Chains in use, 1 to 64. Chains from ``chain_count`` up are not driven.
   * - W1
     - 29:23
     - ``div``
     - Payload words per shift, 1 to 64.
   * - W1
     - 31:30
     - reserved
     - Zero.
   * - W2
     - 7:0
     - ``se_settle``
     - Scan-enable settle time in cycles.
   * - W2
     - 10:8
     - ``pulse_count``
     - Launch and capture pulses, 1 to 4.
   * - W2
     - 15:11
     - ``pulse_spacing``
     - Cycles from one pulse to the next, 1 to 31.
   * - W2
     - 31:16
     - ``groups``
     - Group membership mask. Bit g set makes the node a member of group g.

Every mode needs the reserved bits of W0 and W1 zero. A configuration with
mode 0 needs nothing else, and its other fields are stored but not checked. Any
other mode also needs ``width`` 1 to 8,
``chain_count`` 1 to 64, ``chain_length`` at least 1, ``div`` 1 to 64, ``div ×
width`` at least ``chain_count``, ``pulse_count`` 1 to 4, ``pulse_spacing`` at
least 1, and every field that the mode uses inside the word (offset plus width
at most 32). Compare mode uses the stimulus, expected and mask fields, which
must not overlap one another. Return mode uses the stimulus and return fields,
which must not overlap. Load mode uses the stimulus field only. Fields that the
mode does not use are ignored.

A configuration that fails a check is refused. It is stored all the same and
reads back on page 0 with ``config_error`` set, and the node neither shifts nor
captures until a legal configuration commits, except to complete a capture
sequence or a shift accepted before the commit (see Capture). Its group
membership applies.
Across the chip the tester must keep every return field clear of every field
that a node downstream reads, because the nodes do not check this.

A CFG packet commits when its trailer is good. A configuration that commits
with the trailer in the node's hop register in cycle t is in force for a header
that reaches the node in cycle t+1. Software can also stage a configuration in
the node registers ``CFG_STAGE0`` to ``CFG_STAGE2`` and commit it through
``CFG_COMMIT``, with the same checks, and it is then in force for a header that
reaches the node in the cycle after the commit write reached the node. A word
of a STATUS packet in the node's hop register in that cycle still shows
``config_valid``, ``config_error`` and page 0 words 2 to 4 of the configuration
before the commit, while a register read sampled in that cycle shows the
committed one. A commit write that reaches the node in the cycle before a
CFG trailer that commits is in its hop register, or in the trailer's own cycle,
is discarded without an error. The staged configuration then never shows in a
status word and never raises node interrupt bit 4, which rises only when the
packet's configuration is refused and the one before the write was not. The
configuration is kept in the partition. Its reset value is all zero (mode 0, no
group).

Scan path
=========

STREAM packets
--------------

A STREAM payload starts with two prefix words, followed by shift data.

.. list-table::
   :header-rows: 1
   :widths: 10 12 20 58

   * - Word
     - Bits
     - Field
     - Meaning
   * - P0
     - 11:0
     - ``load_index``
     - Index of the pattern that the packet loads.
   * - P0
     - 23:12
     - ``unload_index``
     - Index of the pattern whose response the packet unloads.
   * - P0
     - 24
     - ``first_segment``
     - The packet is the first segment of its pattern.
   * - P0
     - 25
     - ``last_segment``
     - The packet is the last segment of its pattern.
   * - P0
     - 26
     - ``load_valid``
     - The packet loads a pattern. Low in an unload-only final packet.
   * - P0
     - 27
     - ``unload_valid``
     - The packet unloads a pattern. Low in a load-only first pattern.
   * - P0
     - 31:28
     - reserved
     - Zero.
   * - P1
     - 15:0
     - ``segment_start_shift``
     - Shift number of the first shift in this packet.
   * - P1
     - 31:16
     - reserved
     - Zero.

Nodes ignore the reserved prefix bits. The second prefix word lets a node
prove that every segment of a pattern arrived in order (see Pattern validity).

A pattern can span several STREAM packets (segments), and its shifts are
numbered from 0 across them. The shift-data word i of a segment belongs to
shift ``segment_start_shift + i / div`` (integer division). Words at the end of
a segment that do not fill a shift are ignored. Nodes that share a pattern of
several segments must share ``div`` so that every segment ends on a shift
boundary for each of them.

Nodes with mode 0 or a refused configuration ignore STREAM and CAPTURE packets
without a report, also during an MBIST session. Nodes with a scan configuration
in force ignore them during an MBIST session too, and report them as given in
Pattern validity. The session is tested when the header is delivered to the
node, and an ignored packet sets ``stream_error`` at that header, whatever its
trailer and also when it is cut. An accepted MBIST packet holds its session in
progress in at least the cycle after its trailer is delivered, also when it
selects no memory with a valid descriptor, so a STREAM or CAPTURE header
delivered in that cycle is always ignored. An ignored STREAM packet passes
unchanged, return field included.

Shifts
------

Each node takes its fields from the shift-data words and packs them lowest bit
first into per-shift vectors. For shift s with words w0 to w(div-1), bit j of
the stimulus vector (j below ``div × width``) is bit ``stim_offset + (j mod
width)`` of word w(j / width). The expected and mask vectors are packed the
same way from their own offsets. Chain i (below ``chain_count``) takes bit i of
each vector, and the rest of the vector is ignored.

The node shifts its chains for the first ``chain_length`` shifts of a pattern.
Later shifts of the pattern give no pulse, and in return mode they carry
returned data only. Let t be the cycle in which the word completing a shift is
in the node's hop register. The shift's clock pulse comes in exactly cycle t+2.
When a capture sequence whose trailer came before that word has not reached its
cycle X by cycle t+2, the shift is held and pulses in cycle X of the last such
sequence instead (see Capture).

Chain and clock-gate interface
------------------------------

``scan_si``, ``scan_en`` and ``cg_en`` are register outputs. The testbench
clock-gate model gives the partition one clock pulse for every cycle in which
``cg_en`` is high, with its rising edge at the ``clk`` edge that ends that
cycle. On a pulse with ``scan_en`` high every chain shifts by one bit, taking
``scan_si[i]`` at its scan-in end. On a pulse with ``scan_en`` low the test
core captures its response into the chains. ``scan_so[i]`` shows the bit at the
scan-out end of chain i and changes only after a pulse. The unload bit of chain
i for a shift is ``scan_so[i]`` before the shift's pulse.

Each shift is one cycle with ``cg_en`` high, with the stimulus bits on
``scan_si`` in that cycle. Outputs for chains from ``chain_count`` up are low.
``scan_en`` is low in reset, with mode 0 or a refused configuration (apart from
the pulse of a shift, held or not, accepted before that configuration
committed), and in the capture window. It is high otherwise.

Compare mode
------------

In compare mode chain i fails at shift s when its mask bit is 1 and its unload
bit differs from its expected bit. A shift that has at least one failing chain
produces one sticky fail bit and one fail-log entry per failing chain. The node
compares only the shifts of an observed pattern (see Pattern validity), and
only its first ``chain_length`` shifts. The expected and mask fields of later
shifts are ignored.

Return mode
-----------

In return mode the node writes the unload bits of shift s into the return field
of the words of shift s+R, where R is ``ceil(8 / div)`` (1 for ``div`` of 8 or
more). Bit j of the unload vector (chain j for j below ``chain_count``, zero
above) goes to bit ``ret_offset + (j mod width)`` of word w(j / width) of that
shift. The tester pads each pattern with R shifts after the last one. The
return field of the words of shifts 0 to R-1 of a pattern passes unchanged, and
so does that of the words of shift ``chain_length + R`` and later. Words at the
end of a segment that do not fill a shift follow the same rule by their shift
number.

The lag is at least 8 words rather than one shift. The unload bits of a shift
are known only after the previous shift's pulse, and with fewer than 8 words
per shift the words of the next shift pass the node before that.

Every segment in sequence returns its unload bits, also when its
``unload_valid`` bit is low or its pattern is unobserved, so the tester always
gets the chain content as it is. The lists in Pattern validity tell which
patterns the data belongs to. A segment out of sequence returns nothing, except
a last segment that falls short of ``chain_length`` shifts (see Pattern
validity).

Load mode
---------

In load mode the node shifts the stimulus and discards the unload bits. It
tracks patterns as in the other modes.

Capture
-------

A CAPTURE packet with a good trailer makes every node that takes it run the
capture sequence. Let T be the cycle in which the trailer is in the node's hop
register, and S the ``se_settle`` value, n the ``pulse_count`` and P the
``pulse_spacing`` of the configuration in force for the packet's header. The
sequence starts in cycle C, the latest of T+2, the cycle after the pulse of
every shift completed before the trailer, and cycle X of the previous capture
sequence. A shift held through the previous window pulses in that window's
cycle X (see Shifts), so a capture whose trailer follows the held shift then
starts one cycle after X. The sequence is exact. A capture sequence and a
shift (held, or of a packet whose header met the earlier configuration) that
were accepted before a configuration commits complete with their own settings,
whatever the new configuration. Only ``scan_en`` follows the
configuration in force (see Chain and clock-gate interface).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cycles
     - Outputs
   * - C to C+S-1
     - ``scan_en`` low, ``cg_en`` low.
   * - C+S+i·P for i from 0 to n-1
     - ``cg_en`` high (one pulse each), ``scan_en`` low.
   * - Other cycles up to L+S, where L = C+S+(n-1)·P
     - ``scan_en`` low, ``cg_en`` low.
   * - From L+S+1
     - ``scan_en`` high.
   * - From X = L+2S+1
     - Shifting is allowed again.

From cycle T+1 to cycle X-1 the node can hold one complete shift that waits for
shifting to resume. A shift past the first ``chain_length`` shifts of its
pattern gives no pulse and is never held. A shift-data word that is in the node's hop register in
that window while a complete shift is already held is a capture overrun. The
word is dropped and the node treats the packet that carries it as if its
trailer were bad, sets ``capture_overrun``, and clears its held valid bit. The
held shift still pulses in cycle X. The overrunning word and the rest of its
packet are neither shifted nor compared. In return mode the return fields of
the overrunning word and of the word after it are undefined, and the later
words of the packet pass unchanged. Later segments of the pattern are out of
sequence (see Pattern validity).

A tester that leaves at least ``3·S + (n-1)·P`` cycles between a CAPTURE trailer
and the next STREAM header at the ingress never causes an overrun, and no shift
is held. This is the minimum capture gap in words. A shorter gap is allowed,
and every result is then exact except in two cases. A pattern that overruns is
reported invalid. In return mode with R of 1, the words of shift 1 of a
pattern that starts after a capture sequence carry the unload bits of shift 0,
which are the captured response. The chain outputs reach the return path only
three cycles after the last capture pulse, so such a word that is in the node's
hop register in cycle L+3 of that sequence or earlier carries zeros in its
return field, whether shift 0 was held or not. This happens only when S is 0
or 1.

A CAPTURE that arrives while a pattern awaits further segments ends that
pattern as invalid and sets ``stream_error``, and the capture still runs.

Pattern validity
----------------

Each node holds the index of the pattern that its chains contain (the held
index) with a held valid bit, and a loaded flag. Reset, partition power-up, a
STREAM segment with a bad trailer, a segment-sequence error and a capture
overrun clear both bits. At a good last segment of a pattern whose
``load_valid`` is set, the held index takes ``load_index`` and the loaded flag
is set. When a capture sequence completes, the held valid bit takes the loaded
flag and the loaded flag is cleared, so a capture of chains that were not
loaded since the last capture leaves the held valid bit low.

On the first segment of a pattern whose ``unload_valid`` is set, the pattern
named by ``unload_index`` is observed when the held valid bit is set and the
held index equals ``unload_index``. Otherwise the node appends ``unload_index``
to its unobserved list and compares none of the pattern's shifts. The decision
uses the held state that every earlier packet has left, including a capture
sequence that is still running when the first segment arrives. It is made when
the second prefix word of the first segment arrives in sequence, and it stands
however the segment ends, so a first segment with a bad trailer, a cut or an
overrun still appends to the unobserved list. On the first segment of every
pattern the held valid bit is then cleared, because the shifts change the
chains.

A pattern commits only when every segment from the first arrived in sequence,
each with a good trailer. A segment is in sequence when it is a first segment
with ``segment_start_shift`` 0, or when it continues the pattern in progress
with the same indices and valid flags and with ``segment_start_shift`` equal to
the number of shifts received for the pattern so far. A last segment with a good
trailer that leaves the pattern short of ``chain_length`` shifts is out of
sequence. The node finds this only at the trailer, so such a segment is compared
and returns its unload bits as a segment in sequence does, and its trailer ends
the pattern with a segment-sequence error that appends the pattern's indices
once. A segment out of sequence sets ``stream_error``. A first segment, or a
later segment out of sequence, that arrives while a pattern awaits further
segments ends that pattern with a segment-sequence error. The ended pattern no
longer awaits segments, and a following first segment or CAPTURE raises no
second error for it. After a segment with a bad trailer the pattern ends, so its
later segments are out of sequence.

When a pattern fails, its ``load_index`` (when ``load_valid`` is set) and its
``unload_index`` (when ``unload_valid`` is set) are appended to the invalid list
in that order, because a bad packet corrupts both the stimulus of the pattern
that it loads and the expected and mask data of the pattern that it unloads. The
same holds for a STREAM packet that an MBIST session makes the node ignore,
which also sets ``stream_error``, and for a packet that is cut by the node
becoming unavailable. A STREAM packet that the node does not ignore appends
nothing when it is cut before its second prefix word. An ignored STREAM packet
appends the indices of its first prefix word when that word is delivered,
whatever its trailer, and appends nothing when it is cut before that word. It
does not become the pattern that failed last (see below), so a later segment of
its pattern appends again. An ignored CAPTURE packet only sets ``stream_error``.
A segment out of sequence counts as a failed pattern of its own and appends its
indices in the same way when it ends, whether its trailer is good or bad or the
packet is cut. The one exception is a later segment (``first_segment`` low)
whose indices and valid flags equal those of the pattern that failed last, which
appends nothing more. A first segment out of sequence always appends. A pattern
whose first segment was lost is therefore still reported. A segment out of
sequence is still shifted, with the shift numbers that its
``segment_start_shift`` gives, but it is not compared and its return field
passes unchanged.

Every compare result and fail-log entry carries the tag of the pattern whose
shift produced it, and the pattern's verdict is applied by that tag, never by
arrival time. The sticky fail bits of a committed pattern are set, and its log
entries become valid. The sticky bits of a failed pattern are dropped, and its
log entries become valid with their invalid bit set. Pattern indices come from
the prefix only, so no later result can take the index of an invalid pattern.

The invalid and unobserved lists hold the first 8 indices appended since the
last clear, duplicates included, and each has a count of appended indices that
saturates at 15.

Scan fail log
-------------

Fail-log entries are produced in shift order, and within a shift in order of
increasing chain number. An entry takes the next log position when one is free,
whatever its verdict will be, and otherwise it is dropped and counted in the
fail-log overflow count, which saturates at 255. Entries become visible on
pages 2 and 3 once their verdict is applied. The log queue writes one entry a
cycle.

Settling and results_pending
----------------------------

Let T be the cycle in which the trailer of a STREAM packet is in the node's hop
register and P the cycle of the pulse of the packet's last shift. Every effect
of the packet on the node (verdict, sticky bits, fail-log entries, lists and
held state) is complete by its settle time, which is cycle T+32 or cycle P+31,
whichever is later. This covers the compare pipeline and 16 log entries at one
a cycle with margin. P is at most T+1 unless the last shift is held through a
capture window (see Shifts), so the settle time is T+32 for a tester that keeps
the minimum capture gap. A STATUS header that reaches the node at or after the
settle time of the last STREAM packet reports every result of that packet. A
frame that follows a STREAM packet more closely can pass the node before the
verdict of the last shifts is applied.

The ``results_pending`` bit of the node status word is set while any result of
a packet awaits its verdict or the log queue is not empty, so a frame that
follows more closely shows that it is incomplete. While a pattern awaits its
next segment, its compared shifts that failed await their verdict, so the bit
stays set when at least one of them failed and is clear otherwise.

Status frames
=============

STATUS frames return node and block state. Every word that a frame shows is the
value current when that word passes the node (or the check stage), and a writer
replaces all 32 bits of a word that it owns. Words that nobody owns pass
unchanged.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Frame
     - Content
   * - Unicast
     - Word 0 is the page select. The addressed node fills words 1 to 16 with
       the page. An unavailable addressed node writes the unavailable word
       into all 16.
   * - Group and broadcast summary
     - Word 0 passes unchanged. Node k writes its node status word into word
       k+1. In group mode a non-member available node leaves its word
       unchanged. A bypassed node writes the unavailable word into its word
       of every summary frame, because it cannot know its membership.
   * - Controller
     - Word 0 is the page select. The ingress fills words 1 to 16 in the
       check stage. Only page 0 is defined, and other pages read as zero.

The page select word has the page in bits 3:0 and ``clear_lost`` in bit 31.
Bits 30:4 pass unchanged and are not checked. When a unicast frame with
``clear_lost`` set has a good trailer and its node is available, the node
clears its ``results_lost`` bit. The frame itself shows the value from before
the clear.

Node status word
----------------

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``node_id``
     - Node number.
   * - 6
     - ``available``
     - 1.
   * - 7
     - ``results_lost``
     - The partition has powered off since the bit was last cleared.
   * - 8
     - ``results_pending``
     - A result awaits its verdict or the log queue is not empty.
   * - 9
     - ``config_valid``
     - A legal configuration with a mode other than 0 is in force.
   * - 10
     - ``config_error``
     - The last configuration committed was refused.
   * - 11
     - ``scan_fail``
     - A sticky fail bit is set.
   * - 12
     - ``invalid_pattern``
     - The invalid list is not empty.
   * - 13
     - ``unobserved_pattern``
     - The unobserved list is not empty.
   * - 14
     - ``capture_overrun``
     - A capture overrun occurred.
   * - 15
     - ``fail_log_overflow``
     - The scan or the memory fail log dropped an entry.
   * - 16
     - ``mbist_busy``
     - An MBIST packet was accepted and its session has not ended.
   * - 17
     - ``mbist_done``
     - The session of the last accepted MBIST packet has ended.
   * - 18
     - ``mbist_fail``
     - A memory test completed with a fail record.
   * - 19
     - ``unrepairable``
     - An unrepairable flag of the node is set.
   * - 20
     - ``repair_pending``
     - A result store entry has a pending slot, or a repair register has an
       enabled slot that is not fused.
   * - 21
     - ``stream_error``
     - A segment-sequence error occurred, or a STREAM or CAPTURE packet was
       ignored because of an MBIST session.
   * - 23:22
     - reserved
     - Zero.
   * - 31:24
     - marker
     - 0xA5.

Bits 11 to 15, 18 and 21 stay set until the node's results are cleared (REPAIR
action 3), and bit 17 until the next MBIST packet is accepted or the results
are cleared. The unavailable word has ``node_id`` in bits 5:0, zero in bit 6,
``results_lost`` in bit 7, zero in bits 23:8 and 0x5A in bits 31:24.

Node pages
----------

A unicast frame carries one of 16 pages of the addressed node. Word numbers run
from 1 to 16. Words that a table does not list are zero.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Page
     - Word
     - Content
   * - 0
     - 1
     - Node status word.
   * - 0
     - 2 to 4
     - CFG W0 to W2 as stored.
   * - 0
     - 5
     - Held index in bits 11:0, held valid bit in bit 12.
   * - 0
     - 6
     - Enabled in bit 0, powered in bit 1.
   * - 1
     - 1, 2
     - Sticky fail bits of chains 31:0 and of chains 63:32.
   * - 1
     - 3
     - Number of entries on pages 2 and 3 in bits 4:0, fail-log overflow
       count in bits 15:8.
   * - 1
     - 4
     - Invalid-list count in bits 3:0, unobserved-list count in bits 7:4.
   * - 1
     - 5 to 8
     - Invalid list, two indices a word (bits 11:0 then 27:16), oldest first.
   * - 1
     - 9 to 12
     - Unobserved list, in the same format.
   * - 2, 3
     - 1 to 16
     - Scan fail-log entries 0 to 7 (page 2) and 8 to 15 (page 3), two words
       each. The first word has the shift number in bits 15:0, the chain in
       bits 21:16, the invalid bit in bit 22 and the valid bit in bit 23. The
       valid bit is set once the entry's verdict is applied, and the invalid
       bit as well when its pattern failed. The second word has the pattern
       index (the ``unload_index`` of the compared pattern) in bits 11:0.
   * - 4
     - 1
     - MBIST state. Lanes requested in bits 2:0 (the request that the node
       sent), lanes granted in bits 5:3 (the grant that it took), busy in bit
       6, done in bit 7, fail in bit 8, last command error code in bits 12:9,
       command error count (saturating at 255) in bits 23:16. The lane counts
       stay after the session and clear when the next MBIST packet is
       accepted.
   * - 4
     - 2
     - Memory select mask of the last accepted MBIST packet.
   * - 4
     - 3
     - Tested mask. Bit m is set when a test of memory m completed.
   * - 4
     - 4
     - Failed mask. Bit m is set when a test of memory m completed with a
       fail record.
   * - 4
     - 5
     - Memory fail-log entry count in bits 4:0, memory fail-log overflow count
       (saturating at 255) in bits 15:8.
   * - 4
     - 6
     - MBIST W1 of the last accepted MBIST packet.
   * - 5, 6
     - 1 to 16
     - Memory fail-log entries 0 to 7 (page 5) and 8 to 15 (page 6), two
       words each, in the format below.
   * - 7
     - 1
     - Repairable mask. Bit m is set when the last test of memory m failed
       and ended repairable.
   * - 7
     - 2
     - Unrepairable flags.
   * - 7
     - 3
     - Pending mask. Bit m is set when the result store entry of memory m
       has a pending slot.
   * - 7
     - 4
     - Unfused mask. Bit m is set when the repair register of memory m has an
       enabled slot that is not fused.
   * - 8 to 11
     - 1 to 16
     - Repair registers. Memory 8·(p-8)+i of page p takes words 2i+1 and 2i+2
       in the repair word pair format.
   * - 12 to 15
     - 1 to 16
     - Result store entries. Memory 8·(p-12)+i of page p takes words 2i+1 and
       2i+2 in the repair word pair format.

A memory fail-log entry is two words.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - first
     - 8:0
     - Physical row.
   * - first
     - 13:9
     - Memory.
   * - first
     - 14, 15
     - First and second failing column valid.
   * - first
     - 16
     - Three or more failing bits in the word.
   * - first
     - 19:17
     - March element.
   * - first
     - 21:20
     - Background (0 solid, 1 checkerboard, 2 row stripe, 3 column stripe).
   * - first
     - 31
     - Entry valid.
   * - second
     - 7:0
     - First failing physical column.
   * - second
     - 15:8
     - Second failing physical column, zero when its valid bit is low.
   * - second
     - 27:16
     - Word address.

The repair word pair describes the four slots of one memory. In the repair
registers, ``enable`` marks an applied slot and ``fused`` a slot loaded from
the fuses. In the result store, ``enable`` marks a pending slot and ``fused``
is zero.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Word
     - Bits
     - Field
   * - rows
     - 8:0, 9, 10
     - Slot 0 (row 0) address, enable, fused.
   * - rows
     - 24:16, 25, 26
     - Slot 1 (row 1) address, enable, fused.
   * - rows
     - 31
     - Result store only. The last test of the memory failed and ended
       repairable. Zero in the repair registers.
   * - columns
     - 7:0, 9, 10
     - Slot 2 (column 0) address, enable, fused.
   * - columns
     - 23:16, 25, 26
     - Slot 3 (column 1) address, enable, fused.
   * - columns
     - 31
     - Unrepairable flag of the memory, in the repair registers and in the
       result store.

Controller frame
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Content
   * - 1
     - CRC errors in bits 31:16, header errors in bits 15:0.
   * - 2
     - Ownership errors in bits 31:16, truncations in bits 15:0.
   * - 3
     - Framing errors in bits 15:0.
   * - 4
     - Last error code in bits 3:0, owner in bits 5:4, lock valid in bit 6,
       lock owner in bits 8:7.
   * - 5
     - Header of the last error.
   * - 6
     - Fuse status word (register ``FUSE_STATUS``).
   * - 7
     - Scheduler status word (register ``BIST_STATUS``).
   * - 8
     - ``NODE_COUNT`` in bits 7:0, ``ENABLE_AXIS`` in bit 8.

Words 9 to 16 are zero. The ingress checks the CRC of a controller frame on the
words as sent, and the egress regenerates it over the filled words.

Memory test
===========

MBIST packets
-------------

.. list-table::
   :header-rows: 1
   :widths: 10 12 20 58

   * - Word
     - Bits
     - Field
     - Meaning
   * - W0
     - 31:0
     - memory select
     - Bit m selects memory m.
   * - W1
     - 2:0
     - lanes
     - Lanes requested, 1 to 4.
   * - W1
     - 7:4
     - backgrounds
     - Bit 0 solid, bit 1 checkerboard, bit 2 row stripe, bit 3 column
       stripe. At least one must be set.
   * - W1
     - 8
     - order
     - 0 fast row, 1 fast column.
   * - W1
     - 11:9
     - algorithm
     - 0 program, 1 March C-, 2 MATS+. Codes 3 to 7 are refused.
   * - W1
     - 15:12
     - element count
     - 1 to 8, used by algorithm 0 only.
   * - W1
     - 3, 31:16
     - reserved
     - Zero.
   * - W2 to W9
     - 1:0
     - direction
     - March element 0 to 7. 0 up, 1 down, 2 either (run as up). 3 is
       refused.
   * - W2 to W9
     - 3:2
     - operation count
     - Operations in the element, less one.
   * - W2 to W9
     - 6:4, 9:7, 12:10, 15:13
     - operations
     - Operations 0 to 3 in order. 0 r0, 1 r1, 2 w0, 3 w1. Codes 4 to 7
       are refused.
   * - W2 to W9
     - 31:16
     - reserved
     - Zero.

Elements beyond the element count and operations beyond the operation count are
ignored, and so are W2 to W9 and the element count when a built-in algorithm is
chosen. March C- is the six elements ⇕(w0), ⇑(r0,w1), ⇑(r1,w0), ⇓(r0,w1),
⇓(r1,w0), ⇕(r0), and MATS+ is ⇕(w0), ⇑(r0,w1), ⇓(r1,w0), where ⇕ runs up.

A node accepts an MBIST packet with a good trailer when its fields are legal
(every code defined, every count in range and reserved bits zero) and no scan
pattern, capture sequence, MBIST session or repair action is in progress.
Otherwise the packet is refused with a command error code (see Node errors),
and the node state does not change. Acceptance sets ``mbist_busy`` and clears
``mbist_done``, the lanes requested and the lanes granted on page 4.

The node delivers each word of a packet that it takes to its partition in the
cycle before its hop register holds the word. The timing of memory tests and
REPAIR actions counts from that delivery, so the cycle of a trailer in this
section and in section Repair is the cycle in which the trailer is delivered.
The session is in progress from the cycle of its accepting trailer.

Test sequence
-------------

The selected memories with valid descriptors are tested. When there are none,
the node raises no request, ``mbist_busy`` is high for one cycle and
``mbist_done`` is then set. Otherwise the node requests a session with
``min(lanes, selected memories)`` lanes from the scheduler. With g lanes
granted, lanes 0 to g-1 each take the next untested selected memory in order of
increasing memory number whenever they are free, and lanes that become free in
the same cycle take their memories in lane order. The session ends when every
selected memory has completed.

The lanes start two cycles after the grant first appears, and each lane runs
its memories back to back at one operation a cycle. Let a lane start a memory
in cycle s, and let T be the number of operations of the memory's test over
all its backgrounds and elements. Operation k of the test (k from 0 to T-1) is
on the memory's ``mem_req`` in cycle s+3+k, and the lane starts its next
memory in cycle s+9+T. Exactly 9 cycles without an operation of the lane
therefore lie between the last operation of one memory and the first operation
of the next.

A memory test runs the algorithm once for each selected background, in order of
increasing background bit. Each element visits every address in the element's
direction and applies its operations to that address in order. A memory of 2^a
words (descriptor field ``addr_bits``) tested with b backgrounds therefore has
``T = b × 2^a × p`` operations, where p is the number of operations of all
elements together: 10 for March C-, 5 for MATS+ and the sum of the operation
counts for a programmed algorithm. The data width, the column mux and the
``two_port`` field do not change T. The engine
starts one operation a cycle on both single- and two-port memories and never
raises ``rd_en`` and ``wr_en`` in the same cycle. It does not read the
``two_port`` field. Reads use ``rd_en`` and ``rd_addr`` and writes use
``wr_en``, ``wr_addr`` and ``wr_data``, so a two-port memory gets its reads on
its read port and its writes on its write port.

A memory of 2^a words with column mux 2^c has 2^(a-c) physical rows and ``width
× 2^c`` physical columns. Address A lies in physical row ``A >> c``, and its
data bit d lies in physical column ``d × 2^c + (A mod 2^c)``. In fast-column
order the up direction visits addresses 0, 1, 2 and so on, so the column offset
changes fastest. In fast-row order it visits, for each offset o from 0 to
2^c-1, the rows 0 upward at address ``row × 2^c + o``. The down direction
visits the same addresses in reverse.

The background value of the cell in physical row r and physical column k is 0
for solid, ``(r + k) mod 2`` for checkerboard, ``r mod 2`` for row stripe and
``k mod 2`` for column stripe. A w0 writes the background into every bit of the
word below the data width, a w1 writes its complement, and r0 and r1 expect the
background and its complement.

Memory interface
----------------

The testbench SRAM model takes at most one request a cycle on a single-port
memory, where ``rd_en`` and ``wr_en`` are never high together. A two-port
memory takes one read and one write a cycle. A write at edge e updates the word
at that edge. A read at edge e returns its word on ``mem_rdata`` in cycle e, so
it is sampled at edge e+1. A read and a write of one address at the same edge
return the old word. Bits at and above the data width read as zero.

The model applies the repair register of the memory to every access after the
register changes. An enabled row slot replaces its physical row by a spare row,
and an enabled column slot replaces its physical column by a spare column. When
two row slots (or two column slots) name the same address, the higher slot
wins. Spare cells can hold faults of their own.

Collar and memory fail log
--------------------------

Each lane's collar compares every read word below the data width with the
expected word and sends one fail record a cycle to its BIRA. A record holds the
physical row of the address, the lowest two failing physical columns with their
valid bits, and a flag for three or more failing bits. The second column is
zero when its valid bit is low, in the record and in the memory fail log. The
same records go to the node's memory fail log, which takes the records of one
cycle in lane order while it has room and counts the others in its overflow
count.

The collar latency is 4 cycles. The record of a read that the memory samples at
edge e is sent in cycle e+4, which is cycle s+8+k for operation k of a memory
that its lane started in cycle s. The lane's done pulse for the memory comes in
the cycle after the memory's last record, in cycle s+8+T.

A memory's test completes with its done pulse, when all its backgrounds have
run. It then sets the memory's bit in the tested mask, and a memory with at
least one fail record sets its bit in the failed mask and sets ``mbist_fail``.
A memory whose test is stopped sets neither, even when some of its records are
in the memory fail log. The tested and failed masks, ``mbist_fail`` and the
memory fail log build up across sessions until REPAIR action 3 or a reset
clears them.

Test scheduler
--------------

Each node has a 3-bit request to the scheduler and a 3-bit grant from it, each
holding a lane count with 0 meaning none. A node raises its request two cycles
after the accepting trailer, or later once its grant is 0, and holds it until
its engine has stopped. It lowers the request to 0 two cycles after the last
done pulse of the session. The grant holds the granted lane count,
``min(request, cap)``, until the request falls, and drops to 0 in the next
cycle, which frees its lanes. A node raises a new request only while its grant
is 0.

The session ends when the BIRA of every lane has stored its last result. The
engine reads the BIRAs from three cycles after the last done pulse. With that
pulse in cycle d, ``mbist_busy`` is high up to cycle d+6 and falls, with
``mbist_done`` set, in cycle d+7. In a build without the BIRA there is nothing
to wait for, and both change in cycle d+4.

The scheduler keeps a round-robin pointer to a node. In each cycle it looks at
the first node at or after the pointer, in ring order with wrap-around, that
requests without a grant. It grants that node when the lanes in use plus the
new grant stay within the cap and no repair command is queued or running, and
then moves the pointer to the following node. It never skips the node it looks
at, so no node starves, and a request above the cap runs with its grant
clipped. At most one grant is given a cycle. The cap is register ``BIST_CAP``,
where a value of 0 acts as 1. Lowering the cap takes no grant back, and the new
value applies to later grants.

A request that the scheduler sees in cycle n can hold its grant in cycle n+1.
The pointer moves only with a grant. The scheduler status word
(``BIST_STATUS``) shows the grants, requests and pointer of the cycle in which
it is read. The BIST idle event is a one-cycle pulse in the first cycle in
which no node holds a grant after a cycle in which one did.

A node that is disabled or powers off stops its engine and lowers its request,
and the lanes come back only then, so the chip never runs more memories at once
than the cap. A session stopped by a disable leaves the memories that had not
completed untested, discards their BIRA results and records command error 7.

A disable stops the session from the cycle of the accepting trailer up to and
including the cycle of the last done pulse, whether the node is still counting
its memories, waiting for its grant or testing. A later disable does not stop it
and records no error. Let the engine first see the disable in cycle t. The
records, done pulses and request of cycle t and earlier count. In cycle t+1 the
request falls, the lanes abort and issue no memory operation from then on, and
command error 7 is recorded. A memory whose done pulse came in cycle t or
earlier keeps its result, and only the memories still in test lose theirs.

A session with no memory to test counts its memories in the cycle after its
accepting trailer, which is its one cycle with ``mbist_busy`` high. A disable
that the engine first sees in that cycle stops it with command error 7, and the
stopped session then stays in progress for two more cycles before
``mbist_done`` is set.

Session timing
--------------

Every step of a session has a fixed latency, so its length follows from its
memories, its algorithm and the cycle of its grant. In the table, cycle a holds
the accepting trailer, cycle g is the first cycle in which the node holds its
grant, and cycle d holds the last done pulse of the session. The cycles of each
memory's operations, records and done pulse are given in Test sequence and in
Collar and memory fail log.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Event
   * - a+2
     - The request rises, and ``waiting`` is set in ``BIST_STATUS``.
   * - g
     - The grant appears, a+3 at the earliest. ``BIST_STATUS`` shows the
       added lanes in use, the added session and the moved pointer.
   * - g+2
     - Lanes 0 to G-1 start their first memories, for G granted lanes.
   * - d+2
     - The request falls.
   * - d+3
     - The grant is 0. ``BIST_STATUS`` no longer counts the session or its
       lanes, and the BIST idle pulse comes when no other node holds a grant.
   * - d+4
     - Another node can hold the freed lanes.
   * - d+7
     - ``mbist_busy`` falls and ``mbist_done`` is set (d+4 without the BIRA).

A lane that starts n memories of T1 to Tn operations in cycle g+2 runs them
back to back and gives its last done pulse in cycle
``g + 1 + (T1 + 9) + ... + (Tn + 9)``. A lane whose done pulse comes in cycle x
takes the lowest untested selected memory and starts it in cycle x+1, and lanes
whose done pulses come in the same cycle take theirs in lane order. When M
selected memories of T operations each share G lanes, the last done pulse is in
cycle ``d = g + 1 + ceil(M / G) × (T + 9)``. A session that is alone at the
scheduler has its grant in cycle a+3 and is in progress from cycle a up to
cycle ``a + 10 + ceil(M / G) × (T + 9)``. A lane that has no memory left stays
counted in use until the grant drops, so the scheduler gets the lanes of a
session back together.

For example, a node accepts in cycle 1000 an MBIST packet that selects memories
0 to 2 with March C-, the solid and checkerboard backgrounds and 2 lanes.
Memory 0 has 64 words of 32 bits on one port, memory 1 has 16 words of 8 bits
on two ports and memory 2 has 32 words of 16 bits on one port, so T is 1,280,
320 and 640. The cap is at least 2, and no other session and no repair command
is present.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Event
   * - 1002
     - Request of 2 lanes.
   * - 1003
     - Grant of 2 lanes.
   * - 1005
     - Lane 0 starts memory 0 and lane 1 starts memory 1.
   * - 1008
     - First operations of memories 0 and 1.
   * - 1333
     - Done pulse of memory 1.
   * - 1334
     - Lane 1 starts memory 2. Its operations follow in cycles 1337 to 1976.
   * - 1982
     - Done pulse of memory 2.
   * - 2293
     - Done pulse of memory 0, the last of the session.
   * - 2295
     - The request falls.
   * - 2296
     - The grant is 0, ``BIST_STATUS`` shows 2 lanes and 1 session fewer, and
       the BIST idle pulse comes.
   * - 2297
     - Another node can hold the lanes.
   * - 2300
     - ``mbist_busy`` falls and ``mbist_done`` is set.
   * - 2304
     - A waiting repair command can start.

A session stopped by a disable that the engine first sees in cycle t has its
request at 0 from cycle t+1 and its grant at 0 from cycle t+2, and another node
can hold the lanes from cycle t+3. A grant that the scheduler gives in cycle t
still appears in cycle t+1 and is 0 from cycle t+2, and the node never uses it.
``mbist_busy`` falls and ``mbist_done`` is set in cycle t+3, or in cycle x+7
when that is later, where x is the cycle of the last done pulse of the session
at or before t. Without the BIRA they change in cycle t+3.

A power-off whose first sampling edge is e (see Partition power) holds the
partition in reset from cycle e+1. The request is 0 from cycle e+1 and the
grant from cycle e+2, and another node can hold the lanes from cycle e+3. The
session and its results are lost with the partition state.

Repair
======

Repair registers
----------------

Each memory has a 38-bit repair register (``enf_repair_reg_t``) in the node's
always-on part, driven on ``mem_repair``, with a fused bit for each slot beside
it. The slots are numbered as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 16 18 56

   * - Slot
     - Spare
     - Bits
     - Content
   * - 0
     - row 0
     - 9, 8:0
     - Enable, physical row.
   * - 1
     - row 1
     - 19, 18:10
     - Enable, physical row.
   * - 2
     - column 0
     - 28, 27:20
     - Enable, physical column.
   * - 3
     - column 1
     - 37, 36:29
     - Enable, physical column.

A fused bit is set only by a merge from the fuses. A merge writes one slot
(enable, address and fused bit) and leaves the other slots alone, and the later
of two writes to one slot stands. Because the higher slot wins for the same
address, the newest repair of a row or column takes effect.

Writes that reach one memory's repair register in the same cycle apply in this
order: REPAIR action 2, the clear of the fused slots (``REPAIR_CLEAR``), the
merge, and soft repair. A slot that several of them touch therefore holds the
last one's value. An unrepairable flag that a BIRA result sets in the cycle of
an action 2 stays set.

BIRA
----

One BIRA serves each lane. When a memory's test starts, the BIRA marks as taken
every enabled slot of the memory's repair register and every pending slot of
its result store entry. Register slots never cover a new fail, because the test
ran with that repair applied, so a fail on a repaired row means that the spare
itself is bad. Pending slots do cover new fails, because the test ran without
them. The row slots that are not taken are the free row spares, and likewise
for columns. Allocation always takes the lowest free slot of the needed kind
(slot 0 before 1 and slot 2 before 3).

Because the higher slot wins for one address, a new repair of a row that an
enabled row slot already holds must take a free row slot with a higher index
than the enabled slot. When no such slot is free, the row is not repairable by
a row spare in this test, although column spares can still cover its fails.
Columns follow the same rule. With two slots of each kind, only the address of
an enabled slot 1 (or 3) is affected, and only while slot 0 (or 2) is free,
because an enabled slot 0 (or 2) can leave only the slot above it free. The
BIRA records these addresses when the test starts. Pending slots are not
affected and still cover new fails.

The BIRA takes one fail record a cycle without pausing the test and handles it
as follows:

1. A record whose row a row spare allocated in this test or a pending row
   slot already covers is dropped.
2. A record with three or more failing bits makes its row must-repair.
3. Otherwise each failing cell is dropped when its column is covered by a
   column spare allocated in this test or a pending column slot, or when the
   fail CAM already holds it. When the distinct failing columns of the row,
   counting CAM entries and the remaining cells, exceed the free column
   spares, the row becomes must-repair. This check runs for every record that
   reaches this step, even when all its cells were dropped, and a column that
   a record names twice counts once.
4. For each remaining cell, in column order, when the distinct failing rows
   of its column, counting CAM entries and this cell, exceed the free row
   spares, the column becomes must-repair.
5. The cells that are left enter the CAM in arrival order.

A must-repair row or column takes a spare at once and removes the CAM entries
and the cells of the record that it covers. A must-repair without a free spare
of its kind, a must-repair of an address that is not repairable in its kind, or
a ninth CAM entry makes the memory unrepairable, and the BIRA ignores its later
records.

When the memory's test completes, the final allocation covers the CAM entries
with the remaining free spares. It tries every order of the free spares, in
lexicographic priority with a row before a column (for two rows and two columns
the six orders RRCC, RCRC, RCCR, CRRC, CRCR, CCRR). Each order walks the CAM in
arrival order and covers the first uncovered entry with its next spare, a row
spare covering the entry's row and a column spare its column. An order fails
when that spare is of a kind in which the entry's address is not repairable,
and another order can still cover the entry with the other kind. The first
order that covers every entry is used, and the spares that it uses take the
lowest free slots in the order of use. When no order covers every entry, the
memory is unrepairable. The search is exhaustive over the CAM.

The BIRA delivers the result of a memory to the result store in cycle d+5 when
the memory's done pulse comes in cycle d. It takes the start of the lane's next
memory in cycle d+1, so one result can be in flight while the next memory's
records arrive, and it also accepts a done pulse in the same cycle as the
memory's last record. A session never tests a memory again while its result is
in flight. The BIRA counts as busy from the cycle after a start until its
result has left, cycle d+5 included.

When a session stops, the engine sends its lanes' BIRAs an abort. A BIRA
discards only the test in progress, and a result whose done pulse has passed is
still delivered. An abort in the same cycle as a done pulse is ignored.

A test without a fail record also delivers a result, which is neither failed
nor repairable. A result is unrepairable only when the test failed and did not
end repairable.

Result store
------------

Each node has a result store in its partition with one entry per memory. At the
end of a memory's test, a result that is repairable adds its new slots to the
entry as pending slots, and an unrepairable result sets the memory's
unrepairable flag and adds nothing, so nothing partial can be burned for it.
The entry's repairable bit is set when the test failed and ended repairable,
and cleared otherwise, so a test without a fail clears it and keeps the
pending slots. The entries gather slots across tests until a burn, a soft
repair or a clear removes them. Soft repair and ``STORE_REMOVE`` leave the
repairable bit alone. A removed or cleared slot reads back as zero, address
included. A result that arrives in the same cycle as a clear or a removal is
applied after it. A partition power-off loses the result store, and
``results_lost`` reports it.

The unrepairable flag is kept in the always-on part beside the repair register,
and only REPAIR action 2 and a core reset clear it. Kept with the BIRA results
in the partition, the flag would be lost over a power cycle, and a later burn
could write a partial repair for the memory.

REPAIR actions
--------------

A REPAIR packet carries the action code in bits 3:0 of its payload word, and
bits 31:4 are reserved and zero. Each node that takes the packet carries the
action out when the trailer is good. The node register ``ACTION`` starts the
same actions from APB.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Action
     - Effect
   * - 0
     - none
     - Nothing.
   * - 1
     - soft repair
     - For every memory without an unrepairable flag, merges each pending
       slot of its result store entry into its repair register with the
       fused bit clear, then removes it from the entry.
   * - 2
     - clear BIRA state
     - Clears the result store, the unrepairable flags and every enabled
       slot that is not fused, for every memory of the node. A flag is thus
       removed only together with the memory's unfused slots.
   * - 3
     - clear results
     - Clears the sticky fail bits, the scan fail log and its overflow count,
       the invalid and unobserved lists, ``capture_overrun``,
       ``stream_error``, the memory fail log and its overflow count, the
       tested and failed masks, ``mbist_fail`` and ``mbist_done``. The last
       command error code and the command error count stay.

A request for an action that the node accepts in cycle t runs as a one-cycle
action in cycle t+1, and the action is in progress in that cycle only. A
REPAIR trailer and an APB write of ``ACTION`` are both requests. Every field
that the action changes takes its new value in cycle t+2, so a read or a
STATUS word in cycle t+1 shows the state before the action on all of them, and
one in cycle t+2 shows the state after it on all of them.

A node refuses an action while an MBIST session or another action is in
progress, and refuses codes 4 to 15 and a reserved bit that is set. A refusal
records a command error code. When several reasons hold, the first in this
order gives the code: an MBIST session in progress (2), another action in
progress (4), a code of 4 to 15 or a reserved bit set (6), and soft repair in a
build without BIRA (5). Code 0 is refused under the same rules. A request in
cycle t+1 after an accepted request is therefore refused with code 4. An APB
request in the cycle of an MBIST trailer with a good CRC is refused with code
2, whether or not the node accepts the MBIST packet.

A REPAIR trailer and an APB ``ACTION`` write that reach a node in the same
cycle are handled packet first. The APB write is refused with code 4, or with
code 2 during a session, even when the packet is itself refused. When both are
refused, both refusals are recorded, one a cycle, the packet's first.

Action 3 acts on state whose verdict is known, so it must follow the last
STREAM trailer by the settle time given in Settling and results_pending.

Fuses and repair commands
=========================

Fuse array
----------

Every word of the eFuse array reads as zero before programming. A bit can only
be blown from 0 to 1. Each burn appends one block of a header word and its
record words.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Header bits
     - Field
   * - 7:0
     - Length, the number of record words that follow.
   * - 15:8
     - Bitwise complement of the length.
   * - 30:16
     - Zero.
   * - 31
     - Done. Blown last, after every word of the block read back correctly.

The loader and the burn sort every header word into one of four kinds.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Kind
     - Header word
     - Words walked over
   * - end
     - Zero.
     - None, the used array ends here.
   * - block
     - Bits 15:8 hold the complement of bits 7:0, bits 30:16 are zero, and the
       block ends at or before word 255.
     - The header and its record words.
   * - cut
     - Bits 15:8 do not hold the complement of bits 7:0, and bits 31:16 are
       zero.
     - The header only.
   * - bad
     - Any other non-zero word.
     - None, the walk cannot go past it.

A burn programs the header completely, and reads it back, before it programs
any record word. A header that a core reset cut short, or in which a bit
failed to blow, therefore has only unprogrammed words behind it. Its blown
bits are a proper subset of the bits of a block header, and no such subset
holds the complement of its own length, so it is a cut header or, when no bit
had blown yet, an end. The complement thus keeps the loader from trusting a
length with a missing bit, and a cut header costs one word of the array. A bad
header holds a bit that no burn programs at that point, such as a done bit
beside a wrong complement, so its length cannot be trusted at all.

The record words form one bit stream, in which stream bit b is bit ``b mod 32``
of record word ``b / 32``. Records follow one another without gaps, and the
bits after the last record are zero. A record has these fields, in stream
order, each with its lowest bit first.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - slot mask
     - 4
     - Bit s is set for each slot s that the record holds.
   * - memory
     - 11
     - Node in the upper 6 bits and memory in the lower 5.
   * - row 0
     - 9
     - Present when mask bit 0 is set.
   * - row 1
     - 9
     - Present when mask bit 1 is set.
   * - column 0
     - 8
     - Present when mask bit 2 is set.
   * - column 1
     - 8
     - Present when mask bit 3 is set.
   * - parity
     - 1
     - Makes the number of ones in the record even.

The first 15 bits of a record form ``enf_fuse_record_head_t``. A record
therefore takes 16 bits plus 9 for each row slot and 8 for each column slot. A
slot mask of zero, or fewer than 16 bits left in the block, ends the block's
records, and the block's remaining words are not read. A record that needs more
bits than its block has left counts as a record with bad parity. After a record
with bad parity the loader can still read up to two further words of its block.

Fuse load
---------

When the core leaves reset, the distributor walks the array from word 0. It
reads each block header. A block with its done bit is read word by word, its
records are parsed as the bits arrive, and each slot of a record goes to its
node as a repair-slot merge with the fused bit set, so later blocks add to
earlier ones. A block without its done bit is skipped by its length without
being read, and a cut header is skipped as one word. Records for a node at or
above ``NODE_COUNT`` are ignored. The walk ends at a zero header or after word
255, and the word after the last block or cut header is the end of the array.

A record with bad parity stops the merges with ``load_error``, and the slots
already merged stay. The walk goes on over the block headers so that the end of
the array is known. A bad header stops the load with ``header_error``, the end
of the array is then the address of that header, and burns are refused until a
later load finds no bad header.

With a read latency of at most 12 cycles and one read in flight, a full array
takes at most 256 × 13 cycles plus the parse and control-ring tail, so the load
is complete, with every merge applied to its repair register, within 4,096
cycles of the core leaving reset.

Register ``FUSE_LOAD_CYCLES`` gives the length of the last load, from the
cycle in which the load starts to the cycle in which it ends, both included.
The load after reset starts in the first cycle in which the core logic is out
of reset (see Core reset), and a run-time load starts when command 3 starts, so
its count includes the clear broadcast. A load ends once the walk has found the
end of the array or a bad header, every record it read is parsed and the
control-ring answer of its last merge has returned. It therefore never ends
before the cycle of that answer, and ends in that cycle when the walk has
already finished. A walk that still reads words behind the last merge (records
of absent nodes, a block after a bad parity, blocks without the done bit)
ends the load later. ``load_done`` and the register take their new values two
cycles after the cycle in which the load ends.

Command queue
-------------

Repair commands come from CTRL packets and from register ``COMMAND``.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Code
     - Command
     - Action
   * - 0
     - none
     - Nothing.
   * - 1
     - repair analyze
     - Reads every node and updates ``ANALYZE0`` to ``ANALYZE2``.
   * - 2
     - repair burn
     - Analyzes, then burns one block.
   * - 3
     - repair load src=fuse
     - Broadcasts a clear of the fused slots, then loads the array.
   * - 4
     - repair load src=bira
     - Broadcasts REPAIR action 1 (soft repair) to every node.
   * - 5
     - clear errors
     - Clears the ingress error counters and the last error at once.

Commands 1 to 4 are repair commands. They wait in a queue of four, in order of
arrival, and the fuse load after reset counts as a repair command that runs
ahead of them. A repair command starts when every earlier command has finished
and no MBIST session has held a grant in the last eight cycles. Let g be the
last cycle in which a node held a grant. A command that waits behind no running
command then starts in cycle g+9. With the last done pulse of a session in
cycle d, the grant is held up to cycle d+2, the last BIRA result is delivered
in cycle d+5, and the session ends, with ``mbist_busy`` falling, once that
result is stored (see Test scheduler and BIRA). A command therefore starts in
cycle d+11 or later, and its first access finds the session over and every
result stored. While a repair command is queued or running the scheduler grants
no session. The hold shows in bit 17 of ``BIST_STATUS``. A
``COMMAND`` write that completes at edge w reaches the queue in cycle w, and a
CTRL packet whose trailer is sampled at edge t reaches it in cycle t+1. The hold
is set from the next cycle, so a grant that the scheduler gives in the arrival
cycle appears one cycle later and the command waits for that session to end.
The hold is also set from the end of a core reset until the load after reset
finishes. It stays set between queued commands and falls in the cycle after the
done pulse of the last command, which is the cycle after busy falls in
``FUSE_STATUS``. A waiting node can therefore hold its grant two cycles after
busy falls at the earliest. The commands are ordered against MBIST because a burn, a load or a
soft repair that ran during a test would change slots that the BIRA has counted
as taken or free.

The queue level counts waiting commands only, so four commands can wait while
a fifth runs. A repair command that finds four waiting is dropped and counted
as a queue overflow. An arriving command sees the level from before any start
in that cycle, so it is dropped even when the oldest waiting command starts in
the same cycle. Codes 0 and 5 are neither queued nor counted, and codes 6 to 15
are counted as undefined commands. A CTRL payload with a reserved bit set
counts as an undefined command whatever its code, and a code 5 with a reserved
bit set does not clear the errors. Each queue overflow and undefined command
counts in ``COMMAND_ERRORS``, and gives its command error event, in the cycle
after it arrives.

Analyze and burn
----------------

Analyze reads the result store entries and the repair registers of every node
over the control ring, and takes each memory's unrepairable flag from bit 31 of
its columns word. A node that answers any access with an error is skipped whole
and counted, and ``node_error`` is set, so the command ends with the command
error interrupt. A memory needs repair when it has no unrepairable flag and has
slots not yet fused, which are the pending slots of its result store entry and
the enabled unfused slots of its repair register. Its record holds all of them,
and a slot that is both pending and enabled but unfused takes the pending
address. Analyze reports the memories that need repair, the unrepairable
memories, the record bits, the words that the block would take (one header word
plus the record words, or 0 when there is nothing to burn, saturating at 511)
and the free words, which are 256 less the end of the array at the time of the
analyze.

A burn writes one block at the end of the array, with a record for every memory
that needs repair, in order of node and then memory. The records are those that
the burn's own analyze step found, kept in a 256-word RAM until they are
programmed. The burn programs the header word with its length and complement and
the done bit clear, then the record words in address order. It reads each word
back after programming it and compares it with the intended word. Last it
programs the done bit and reads the header back. A mismatch stops the burn with
``burn_error``, and the done bit is then never blown.

A burn writes nothing when there is nothing to burn, when the block does not
fit (the end of the array plus the block's words exceeds 256), or while
``header_error`` is set. While ``header_error`` is set the burn is refused,
also when there is nothing to burn, so ``burn_done`` and ``no_space`` stay clear
and the command ends with the command error interrupt.

After the programming, whether it verified or not, the distributor walks the
new block's header through the load path, as a load would, but reads no word
past the block. The end of the array moves to where that walk ends. A mismatch
in a record word or the done
bit thus moves it past the block, and a mismatch in the header word one word
past the header. A bad header found by this walk sets ``header_error``. A
block that verified has its done bit, so its records are read back from the
fuses and every burned slot is merged into its repair register with its
address and fused bit set. After a record's merges the distributor removes the
record's slots from the result store with ``STORE_REMOVE``, using the record's
whole slot mask, and removing a slot that was not pending has no effect. A
burned slot can thus never look free to a later test.

A core reset can cut a burn short at any point. The load after the reset finds
the block in one of the states below, and the next burn starts at the end of
the array that this load finds. None of the states gives ``header_error``.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Reset during
     - Header word found by the load
     - End of the array
   * - the analyze step
     - End
     - The block's address
   * - the header's pulses
     - Cut, or end when no bit has blown
     - One word past the block's address, or the address
   * - the header's read-back, the record words and their read-backs
     - Block without its done bit
     - Past the block
   * - the done bit pulse
     - Block with or without its done bit
     - Past the block
   * - the last read-back or the merges
     - Block with its done bit, merged by the load
     - Past the block

A run-time load (command 3) first broadcasts a clear of every fused slot (node
register ``REPAIR_CLEAR``) and then walks the array as after reset. Unfused
slots and unrepairable flags stay, so the load loses no soft repair.

Command 4 writes ``ACTION`` of every node with one broadcast. A node whose
partition is off answers it with the error bit, which sets ``node_error``. A
node that refuses the action, such as one whose accepted MBIST session still
waits for its grant, records the refusal in its own command error (code 2) and
answers without the error bit. Its pending slots then stay, and ``node_error``
stays clear.

eFuse macro interface
---------------------

A read is ``fuse_read_en`` high for one cycle with ``fuse_addr``. The model
answers with ``fuse_read_valid`` high for one cycle and the word on
``fuse_read_data`` between 1 and 12 cycles later, and the distributor keeps at
most one read in flight. A program pulse is ``fuse_program_en`` high for the
number of cycles in ``FUSE_PULSE``, with ``fuse_addr`` and ``fuse_bit`` stable
throughout, followed by at least one cycle low. The model blows the bit at the
end of the pulse unless the testbench has marked it as stuck. A pulse cut short
by a core reset may leave its bit blown or not. Reads and pulses
never overlap, each pulse blows one bit, and every programmed word is read back
before the next word is programmed.

Control ring and node registers
===============================

Control ring
------------

The control ring is internal to the block. It carries ``enf_ctrl_word_t`` with
one register per node and returns to its master at the head. Its operations are
read, write, broadcast write (every node, node number ignored) and repair-slot
merge. Accesses complete in order, and one can start every cycle. An access
that the master accepts in cycle c returns to it as a response in cycle
c + ``NODE_COUNT`` + 2. Every access returns an error bit, and a read also
returns data.

An access that the master accepts in cycle c reaches node k in cycle c+k+1. A
read returns the value that the register has in that cycle, and a write acts
as a request in that cycle. A read therefore shows every change that the node
makes at edge c+k+1 or earlier.

The node that an access addresses sets the access's response bit, and so does
every node for a broadcast. An access that returns with the response bit clear
was answered by no node and completes with an error. The error bit of a
broadcast is set when any node answered with an error. Writes, broadcasts and
merges return their data unchanged, and only a read replaces the data at the
addressed node. An access answered with the error bit returns data zero.

A merge is addressed by the node number. It carries the slot in address bits
6:5 and the memory in bits 4:0, and the slot's address, enable and fused bit in
data bits 8:0, 9 and 10. A column slot takes its address from data bits 7:0.
A merge always answers without an error, also while the partition is off.

The APB bridge and the fuse and repair distributor share the master. The
distributor starts at most one access every other cycle. When both have an
access in one cycle, the distributor's access enters first and the APB access
in the next cycle. Because accesses pass every node in the order they enter,
the later one acts later at every node.

Node registers
--------------

Every node has 128 word registers. Registers in the always-on part (on in the
table) answer while the partition is off, and those in the partition (part)
then answer with the error bit. An unmapped address answers with the error bit.
Writes to read-only registers are ignored, and write-only registers read as
zero.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 8 54

   * - Address
     - Name
     - Part
     - Access
     - Content
   * - 0x00
     - ``INFO``
     - on
     - RO, W1C
     - Node number in bits 5:0, powered in bit 6, enabled in bit 7, available
       in bit 8, ``results_lost`` in bit 9 (write 1 to clear).
   * - 0x01
     - ``STATUS``
     - on
     - RO
     - Node status word, or the unavailable word while the node is
       unavailable.
   * - 0x02
     - ``IRQ_STATUS``
     - on
     - W1C
     - Node interrupt status (see Interrupts).
   * - 0x03
     - ``IRQ_ENABLE``
     - on
     - RW
     - Node interrupt enables. Reset 0.
   * - 0x04
     - ``UNREPAIRABLE``
     - on
     - RO
     - Unrepairable flags, bit m for memory m.
   * - 0x05
     - ``REPAIR_CLEAR``
     - on
     - WO
     - Writing bit 0 as 1 clears every fused slot of the node (enable,
       address and fused bit).
   * - 0x08 to 0x0A
     - ``CFG_STAGE0`` to ``CFG_STAGE2``
     - part
     - RW
     - Staged CFG W0 to W2. Reset 0, and cleared by a partition power-off.
   * - 0x0B
     - ``CFG_COMMIT``
     - part
     - WO
     - Writing bit 0 as 1 commits the staged configuration. A write with
       bit 0 at 0 does nothing.
   * - 0x0C
     - ``ACTION``
     - part
     - WO
     - Bits 3:0 start a REPAIR action. Any set bit in 31:4 is a reserved
       bit (see REPAIR actions).
   * - 0x0D
     - ``STORE_REMOVE``
     - part
     - WO
     - Removes the pending slots in the mask of bits 11:8 from the result
       store entry of memory bits 4:0. The other bits are ignored.
   * - 0x10 to 0x1F
     - ``PAGE``
     - part
     - RO
     - Word 0x10+i returns word i+1 of the page whose number the read access
       carries in its data bits 3:0.
   * - 0x40 to 0x7F
     - ``REPAIR``
     - on
     - RO
     - Repair registers. Memory m has its rows word at 0x40+2m and its
       columns word at 0x41+2m, in the repair word pair format. Word 0x40+j
       equals word (j mod 16)+1 of page 8+j/16, with integer division.

APB registers
=============

The APB4 completer decodes ``apb_paddr[15]``. With bit 15 low the address
selects a block register, and with bit 15 high it selects node register
``apb_paddr[8:2]`` of node ``apb_paddr[14:9]`` through the control ring. Bits
1:0 of the address, ``apb_pstrb`` and ``apb_pprot`` are ignored, and every
write writes all 32 bits.

Block registers complete without wait states, and a read returns the current
value. Writes to read-only registers are ignored without an error, and
write-only registers read as zero. An address in the block space that the table
does not list completes with ``apb_pslverr`` high and read data zero and has no
effect.

A node-window access to a node at or above ``NODE_COUNT`` completes at once
with ``apb_pslverr`` high. Any other node-window access enters the control ring
in the cycle after its first access cycle and holds ``apb_pready`` low until
its response returns, and ``apb_pslverr`` then reflects the error bit. With the
first access cycle a, ``apb_pready`` is high in cycle a + ``NODE_COUNT`` + 3,
so the transfer takes ``NODE_COUNT`` + 5 cycles with its setup cycle. It takes
one cycle more when a distributor access enters the control ring in the same
cycle. After a core reset the node window opens in cycle 6 (see Core reset), so
that no access finds the partition of a powered node still held in reset. A
node-window access to a node below ``NODE_COUNT`` whose first access cycle is
earlier is handled as if it started in cycle 6, and its ``apb_pready`` is high
in cycle ``NODE_COUNT`` + 9. An access to a node at or above ``NODE_COUNT``
does not wait for the window and completes as a block-register transfer does.
Every node-window read carries the page in register ``NODE_PAGE`` in data bits
3:0, and only register ``PAGE`` uses it.

A write of ``ERROR_CLEAR`` or ``COMMAND`` that completes at edge w acts as a
one-cycle pulse in cycle w. Every ``COMMAND`` write passes its code to the
command queue, which ignores code 5, and code 5 also clears the ingress error
counters and the last error in that cycle.

Block register map
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - build
     - ``NODE_COUNT`` in bits 7:0, ``ENABLE_COMPARE`` in bit 8,
       ``ENABLE_BIRA`` in bit 9, ``ENABLE_AXIS`` in bit 10, 0x454E in bits
       31:16.
   * - 0x004
     - ``CONTROL``
     - RW
     - 0x0
     - Ownership lock valid in bit 0, lock owner in bits 2:1.
   * - 0x008
     - ``RELEASE_TIME``
     - RW
     - 0x10
     - Release time in cycles, bits 15:0.
   * - 0x00C
     - ``STALL_LIMIT``
     - RW
     - 0x400
     - Stall limit in cycles, bits 15:0.
   * - 0x010
     - ``OWNER``
     - RO
     - 0x0
     - Current owner in bits 1:0.
   * - 0x014
     - ``ERRORS0``
     - RO
     - 0x0
     - CRC errors in bits 31:16, header errors in bits 15:0.
   * - 0x018
     - ``ERRORS1``
     - RO
     - 0x0
     - Ownership errors in bits 31:16, truncations in bits 15:0.
   * - 0x01C
     - ``ERRORS2``
     - RO
     - 0x0
     - Framing errors in bits 15:0.
   * - 0x020
     - ``LAST_ERROR``
     - RO
     - 0x0
     - Last error code in bits 3:0.
   * - 0x024
     - ``LAST_ERROR_HEADER``
     - RO
     - 0x0
     - Header of the packet of the last error, or the dropped word for an
       ownership error.
   * - 0x028
     - ``ERROR_CLEAR``
     - WO
     - 0x0
     - Writing bit 0 as 1 clears the ingress error counters and the last
       error.
   * - 0x030
     - ``NODE_ENABLE0``
     - RW
     - 0xFFFFFFFF
     - Enable of nodes 31 to 0.
   * - 0x034
     - ``NODE_ENABLE1``
     - RW
     - 0xFFFFFFFF
     - Enable of nodes 63 to 32.
   * - 0x038
     - ``NODE_IRQ0``
     - RO
     - 0x0
     - Interrupt line of nodes 31 to 0.
   * - 0x03C
     - ``NODE_IRQ1``
     - RO
     - 0x0
     - Interrupt line of nodes 63 to 32.
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 0x0
     - Block interrupt status (see Interrupts).
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0x0
     - Block interrupt enables, same bits.
   * - 0x050
     - ``BIST_CAP``
     - RW
     - 0x8
     - Chip-wide cap on memories under test, bits 8:0.
   * - 0x054
     - ``BIST_STATUS``
     - RO
     - 0x0
     - Scheduler status word.
   * - 0x060
     - ``COMMAND``
     - WO
     - 0x0
     - Bits 3:0 give a command code.
   * - 0x064
     - ``COMMAND_ERRORS``
     - RO
     - 0x0
     - Undefined commands in bits 31:16, queue overflows in bits 15:0.
   * - 0x070
     - ``FUSE_STATUS``
     - RO
     - 0x0
     - Fuse status word.
   * - 0x074
     - ``FUSE_PULSE``
     - RW
     - 0xF00
     - Program pulse width in cycles, bits 15:0. A value of 0 acts as 1.
   * - 0x078
     - ``FUSE_LOAD_CYCLES``
     - RO
     - 0x0
     - Cycles of the last fuse load, bits 15:0, saturating.
   * - 0x080
     - ``ANALYZE0``
     - RO
     - 0x0
     - Memories that need repair in bits 11:0, unrepairable memories in
       bits 23:12, skipped nodes in bits 30:24.
   * - 0x084
     - ``ANALYZE1``
     - RO
     - 0x0
     - Record bits needed, bits 17:0.
   * - 0x088
     - ``ANALYZE2``
     - RO
     - 0x0
     - Block words needed in bits 8:0, free words in bits 24:16.
   * - 0x090
     - ``NODE_PAGE``
     - RW
     - 0x0
     - Page for APB reads of node register ``PAGE``, bits 3:0.

In ``NODE_ENABLE0``, ``NODE_ENABLE1``, ``NODE_IRQ0`` and ``NODE_IRQ1`` the bits
of nodes at or above ``NODE_COUNT`` read as zero, so the reset value of the
enables is all ones only for the nodes that exist. The ingress counters are 16
bits wide and saturate, and so are the command error counters.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Fuse status field
     - Meaning
   * - 8:0
     - end
     - First free word of the array, 0 to 256.
   * - 9
     - ``load_done``
     - The last load completed.
   * - 10
     - ``load_error``
     - The last load met a record with bad parity.
   * - 11
     - ``header_error``
     - The last load, or the walk after the last burn, met a bad header.
   * - 12
     - busy
     - A repair command or the load after reset is running.
   * - 13
     - ``burn_done``
     - The last burn completed without error, or had nothing to burn.
   * - 14
     - ``burn_error``
     - The last burn stopped on a read-back mismatch.
   * - 15
     - ``no_space``
     - The last burn was refused because its block did not fit.
   * - 16
     - ``bira_absent``
     - The build has no BIRA. The bit is 1 in every cycle of such a build.
   * - 17
     - ``node_error``
     - A control-ring access of the last command answered with an error.
   * - 20:18
     - queue level
     - Repair commands waiting, 0 to 4.
   * - 24:21
     - command
     - Code of the running or last command, 3 for the load after reset.

The load bits clear when a load starts, and bits 13 to 15 when a burn starts.
Bit 17 clears when any repair command starts. Busy is low for one cycle between
two queued commands.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Scheduler status field
     - Meaning
   * - 8:0
     - lanes in use
     - Memories under test, the sum of the grants.
   * - 15:9
     - sessions
     - Nodes holding a grant.
   * - 16
     - waiting
     - A node requests without a grant.
   * - 17
     - hold
     - Grants are held for a repair command.
   * - 23:18
     - pointer
     - Round-robin pointer.

Interrupts
----------

``irq`` is a register. It is high in the cycle after any cycle in which a bit
of ``IRQ_STATUS`` and the same bit of ``IRQ_ENABLE`` are both set, so it
follows a change of the status or of the enables by one cycle. An event bit is
set at the edge that ends the cycle of its event pulse. The ingress error event
is a one-cycle pulse in the cycle in which the error counters first show the
error. The node interrupt lines are registered once at the head, and that
register feeds ``NODE_IRQ0``, ``NODE_IRQ1`` and bit 1, so a line that rises in
cycle n shows there in cycle n+1.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Block interrupt
     - Set when
   * - 0
     - ingress error
     - an ingress error occurs.
   * - 1
     - node
     - any node interrupt line is high. This bit is read-only and follows the
       lines.
   * - 2
     - command done
     - a repair command or the load after reset finishes.
   * - 3
     - command error
     - a repair command finishes with an error, the queue overflows or an
       undefined command arrives.
   * - 4
     - BIST idle
     - the number of sessions falls to zero (see Test scheduler).

A node's interrupt line is high while any bit of its ``IRQ_STATUS`` and the
same bit of its ``IRQ_ENABLE`` are both set, and it rises one cycle after the
status bit. A node bit is set when the named status flag changes from 0 to 1
or the named event occurs. A second refused configuration while
``config_error`` is already set therefore raises nothing. The partition flags
drop during a power-off, so a power cycle sets only bit 8 (``results_lost``),
which rises with the power-off.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Node interrupt
   * - 0
     - ``mbist_done``
   * - 1
     - ``mbist_fail``
   * - 2
     - ``unrepairable``
   * - 3
     - ``scan_fail``
   * - 4
     - ``config_error``
   * - 5
     - ``stream_error``
   * - 6
     - ``capture_overrun``
   * - 7
     - command error (a refusal, or a session stopped by a disable)
   * - 8
     - ``results_lost``

TAP bridge
==========

The TAP follows the IEEE 1149.1 state machine with a 4-bit instruction
register. It has no boundary-scan register and no IDCODE, so Test-Logic-Reset
selects BYPASS. The instruction register captures 0b0001. ``tdo`` changes on
the falling edge of ``tck``, and ``tdo_en`` is high in Shift-IR and Shift-DR.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 62

   * - Code
     - Instruction
     - Length
     - Data register
   * - 0x2
     - PACKET
     - 33
     - Bits 31:0 carry a packet word and bit 32 its ``last`` bit. Capture-DR
       loads bit 0 with 1 when the FIFO is not full and the core is out of
       reset, and all other bits with 0. Update-DR pushes the word into the
       FIFO.
   * - 0x3
     - TAPSTATUS
     - 32
     - Captured at Capture-DR. Core in reset in bit 0, FIFO full in bit 1,
       FIFO empty in bit 2, word dropped in bit 3, TAP bridge owns the ring
       in bit 4, FIFO level in bits 8:5.
   * - 0xF and others
     - BYPASS
     - 1
     - Bypass.

After ``trst_n`` rises, a reset synchronizer holds the TAP in Test-Logic-Reset
for the first two rising edges of ``tck``, so ``tms`` is first acted on at the
third edge. Update-DR and Update-IR act on the rising edge that leaves the
state.

Update-DR of PACKET is ignored while the core is in reset and does not set the
word-dropped bit. The ``tck`` side sees the end of a core reset through a
two-flop synchronizer, so an Update-DR at one of the first three rising edges
of ``tck`` after the core leaves reset is ignored in the same way. A Capture-DR
that leaves its state at one of those edges shows the core in reset. A
Capture-DR at the ``tck`` edge at which the core reset falls, or at one of the
next two rising edges, can still load bit 0 of TAPSTATUS with 0. A word that
finds the FIFO full is dropped and sets the word-dropped bit, which stays set
until Test-Logic-Reset. A word whose Capture-DR loaded bit 0 with 1 is never
dropped. The FIFO crosses into the core domain, where its words are offered to
the ingress in order. The 8 words of the FIFO include the word that waits in
the bridge's output register.

The FIFO's write pointer changes at the ``tck`` edge that leaves Update-DR and
crosses into the core domain through a two-flop synchronizer. Let edge E be the
first ``clk`` edge whose first synchronizer flop samples the new pointer. The
word is offered to the ingress from edge E+2, or from the edge at which the word
before it transfers when that is later. When the ingress is ready in the first
cycle of the offer, the word transfers at edge E+3, which is edge t of Latency.
With the ``tck`` edge clear of the setup and hold window of every ``clk`` edge,
E is the first ``clk`` edge after it, so the word is offered from the third
``clk`` edge after Update-DR and reaches the ingress at the fourth, 3 to 4 core
periods after Update-DR. A ``tck`` edge inside that window can be sampled at
either of the two ``clk`` edges around it, so no placement of the clock edges
makes the cycle exact there. The fastest PACKET loop passes Capture-DR, 33
Shift-DR states, Exit1-DR, Update-DR and Select-DR-Scan, which sets the word
rate given in Ownership. Packets that the TAP bridge sends return on ``tp_out``.

The read pointer changes at the ``clk`` edge at which a word transfers into the
ingress and crosses into the ``tck`` domain through a two-flop synchronizer.
The FIFO level is the write pointer less the synchronized read pointer, so a
word counts from the ``tck`` edge that leaves its Update-DR until the ``tck``
side has seen it taken. Capture-DR loads the level at the rising edge that
leaves the state, edge c. Let edge R be the first ``tck`` edge whose first
synchronizer flop samples the read pointer after a transfer. The level counts
the word when R is edge c-1 or later, and not when R is edge c-2 or earlier.
With the ``clk`` edge of the transfer clear of the setup and hold window of
``tck`` edge c-2, the word is therefore counted exactly when it transferred
after edge c-2, and a transfer inside that window can be counted or not. An
Update-DR finds the FIFO full when the level, taken in the same way at its own
edge, is 8. The full and empty bits of TAPSTATUS are set when the level that
they are loaded with is 8 and 0. The level is 0 while the core is in reset, and
after a TCK reset it counts only the words written after it. A Capture-DR at
the ``tck`` edge at which the core reset falls can load any value into bits 1,
2 and 8:5.

The level is never below the number of words that the FIFO holds at edge c, so
a host that reads level L can push 8 - L words without a drop. The ownership
bit comes from the core domain through a synchronizer and can lag by a few
``tck`` periods.

Errors
======

Ingress errors
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 16 40 38

   * - Code
     - Name
     - Condition
     - Counter
   * - 1
     - OPCODE
     - Opcode 0 or 8 to 15.
     - header errors
   * - 2
     - DEST
     - Destination mode not allowed for the opcode, node at or above
       ``NODE_COUNT``, group above 15, or a non-zero node field in broadcast
       or controller mode.
     - header errors
   * - 3
     - RESERVED
     - Header bits 18:16 not zero.
     - header errors
   * - 4
     - LENGTH
     - Length not allowed for the opcode and mode.
     - header errors
   * - 5
     - STATUS_NORET
     - STATUS without the return flag.
     - header errors
   * - 6
     - CRC
     - Trailer differs from the CRC.
     - CRC errors
   * - 7
     - STALL
     - Packet closed by the stall limit.
     - truncations
   * - 8
     - EARLY_LAST
     - ``axis_in_tlast`` before the trailer.
     - truncations
   * - 9
     - TAP_ABORT
     - TAP bridge reset while its packet is in flight.
     - truncations
   * - 10
     - OWNERSHIP
     - Test-port word dropped because another port owns the ring or the
       ownership lock refuses the test port, one per word.
     - ownership errors
   * - 11
     - NO_LAST
     - AXI4-Stream trailer without ``axis_in_tlast``. The trailer enters the
       ring with ``trailer_ok`` from its CRC, and the port's words are then
       discarded through the next word with ``axis_in_tlast``.
     - framing errors

When several conditions hold for one packet, the lowest code is counted and
recorded as the last error, and the actions of every condition apply. The last
error keeps the code and the header of the packet concerned. A core reset, CTRL
command 5, code 5 in register ``COMMAND`` and register ``ERROR_CLEAR`` clear
the counters and the last error.

The counters and the last error show an error from cycle t+1, where t is the
edge at which the word concerned transfers into the ingress or is sampled on
the test port. For a trailer that the ingress makes, t is the edge that ends
the cycle whose place the trailer takes. A controller frame word that transfers
at edge t shows the counters of cycle t, so it includes the errors of edges up
to t-1 and none of edge t.

Node errors
-----------

A node reports a refused configuration with ``config_error``, a segment
sequence error and an ignored STREAM or CAPTURE with ``stream_error``, and a
capture overrun with ``capture_overrun``. Refused MBIST packets and REPAIR
actions and stopped sessions record a command error code on page 4, count in
the node's command error count and raise node interrupt bit 7.

When several refusal conditions hold for one MBIST packet, the lowest code is
recorded. The order for actions is given in REPAIR actions. The last code and
the count, as a register read or a STATUS word samples them, show a refused
MBIST packet from the cycle after its trailer is delivered, a refused action
from the second cycle after its request reaches the node, and a stopped session
from cycle t+1, where t is the cycle in which its engine first sees the disable
(see Test scheduler). An action whose request reaches the node in cycle t-1
therefore lands in the same cycle as that stop. Every command error of a cycle
is counted. When a cycle has more than one, the last code is that of the action
refusal, else that of the MBIST packet, else that of the stop. The errors of one
cycle give one event for node interrupt bit 7, one cycle later.
The last code and the count are cleared only by a core reset or a partition
reset, and REPAIR action 3 leaves them.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Code
     - Command error
   * - 1
     - MBIST refused while a scan pattern or capture sequence is in progress.
       A pattern is in progress while it awaits further segments, and a
       capture sequence from its accepted CAPTURE trailer up to cycle X-1.
   * - 2
     - MBIST or action refused while an MBIST session is in progress.
   * - 3
     - MBIST refused for an illegal field.
   * - 4
     - MBIST or action refused while an action is in progress.
   * - 5
     - Soft repair refused without ``ENABLE_BIRA``.
   * - 6
     - Action code 4 to 15 or a reserved bit set.
   * - 7
     - Session stopped by a disable.

Command errors
--------------

A repair command that meets an error finishes with command error interrupt bit
3 and the matching fuse status bit (``load_error``, ``header_error``,
``burn_error``, ``no_space``, ``bira_absent`` or ``node_error``). Queue
overflows and undefined commands are counted in ``COMMAND_ERRORS``.

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Several ports present a word with no owner.
     - Test port, then TAP bridge, then AXI4-Stream.
   * - TAP bridge and AXI4-Stream request in one cycle.
     - The TAP bridge is granted. AXI4-Stream waits with
       ``axis_in_tready`` low until the TAP bridge releases the ring.
   * - APB commit (``CFG_COMMIT``) and a CFG packet trailer at one node, the
       commit reaching the node in the cycle of the trailer or the one before.
     - The packet's configuration is in force and the APB commit is
       discarded without an error. Otherwise the later commit is in force.
   * - APB and the distributor start a control-ring access in one cycle.
     - The distributor's access enters first and acts first at every node.
   * - Soft repair and a fuse merge write one slot in one cycle.
     - The merge is applied first and the soft repair after it, so the slot
       holds the soft-repair address with the fused bit clear.
   * - REPAIR action 2 and a fuse merge on one slot in one cycle.
     - Action 2 acts first. The merged slot is fused and stays.
   * - A clear of the fused slots and a fuse merge on one slot in one cycle.
     - The clear acts first. The merged slot is fused and stays.
   * - A clear of the fused slots and a soft repair on one slot in one cycle.
     - The clear acts first, so the slot holds the soft repair with the fused
       bit clear.
   * - REPAIR action 2 and a BIRA result that sets an unrepairable flag in one
       cycle.
     - The flag is set.
   * - A BIRA result and a clear (action 2), a soft repair or a
       ``STORE_REMOVE`` of its result store entry in one cycle.
     - The clear or removal acts first and the result is applied after it.
   * - A REPAIR packet action and an APB ``ACTION`` write at one node in one
       cycle.
     - The packet is handled first. The APB write is refused with code 4, or
       with code 2 during a session, even when the packet is refused. When
       both are refused, both codes are recorded, one a cycle, the packet's
       first.
   * - An action request in the cycle after an accepted action request.
     - The later request is refused with code 4.
   * - An APB ``ACTION`` write in the cycle of an MBIST trailer with a good
       CRC.
     - The write is refused with code 2, even when the MBIST packet is
       refused.
   * - A refused action, a refused MBIST packet and a stopped session at one
       node in one cycle.
     - Every error is counted. The last code is the action's, else the
       packet's, else the stop's, and interrupt bit 7 gets one event.
   * - The engine first sees a disable in the cycle of the session's last
       done pulse.
     - The session stops with command error 7, and the memory of that done
       pulse keeps its result and its tested and failed bits.
   * - Two lanes become free in one cycle.
     - They take the next memories in lane order.
   * - A repair command arrives while four wait, in the cycle in which the
       oldest starts.
     - The arriving command is dropped and counted as a queue overflow.
   * - A CTRL packet command and an APB ``COMMAND`` write in one cycle.
     - The packet's command enters the queue first.
   * - An MBIST request while a repair command is queued or running.
     - The command runs first and the request waits.
   * - A grant and a disable or power-off of the node in one cycle.
     - The node lowers its request, the grant is withdrawn in the next
       cycle, and no memory is tested.
   * - A STATUS header at a node within the settle time after a STREAM
       trailer.
     - Which results the frame includes is free, and ``results_pending``
       shows that some are missing.
   * - REPAIR action 3 within the settle time after a STREAM trailer, or
       while a STREAM or CAPTURE packet passes the node.
     - Which results of that packet survive the clear is free.
   * - An ingress error and a clear of the counters in one cycle.
     - The clear acts first, so the counter reads 1.
   * - A test-port word dropped for ownership at the edge at which a
       controller frame word that reads the ownership error count transfers.
     - The frame word shows the count without the dropped word.
   * - A W1C write and a new event on one interrupt bit in one cycle.
     - The bit stays set.
   * - A clear of ``results_lost`` that reaches the node in cycle e+1 of a
       power-off (see Partition power) or earlier.
     - The power-off sets the bit. A later clear clears it.
   * - A credit spent and a credit returned in one cycle.
     - The credit count does not change.
   * - A change of the ownership lock while a port owns the ring.
     - The owner keeps the ring, and the lock applies from the next grant.

Resets and power
================

Core reset
----------

While ``rst_n`` is low, every output of the core domain is zero. The test port
is not sampled, ``axis_in_tready`` and ``apb_pready`` are low, and the TAP
bridge ignores Update-DR of PACKET, empties its FIFO and shows the core in
reset after the delay given in TAP bridge. A core reset alone clears everything
except the TCK side, including the always-on parts of the nodes (repair
registers, fused bits, unrepairable flags, ``results_lost`` and the node
interrupt registers) and every register to its reset value.

Let edge 1 be the first rising edge of ``clk`` at which ``rst_n`` is sampled
high. The core logic leaves reset after edge 2, and the fuse load starts. The
first APB transfer to a block register can complete at edge 3, and one whose
first access cycle is earlier completes at that edge. The ingress
and the node window leave reset four edges later, after edge 6, because a
powered partition comes out of reset later than its router (see Partition
power). The test port samples its first
word at edge 7, and the first AXI4-Stream transfer can complete at edge 7. A
word sampled at edge 7 reaches node k at edge k+9, when every powered node is
available. The always-on part of each node synchronizes the core reset again
and leaves reset after edge 4, before any ring word or control-ring access can
reach it.

TCK reset
---------

``trst_n`` low, or Test-Logic-Reset reached through ``tms``, returns the TAP to
Test-Logic-Reset with BYPASS selected, empties the FIFO and clears the
word-dropped bit. A TAP bridge packet in flight on the ring is closed with a
bad trailer (error 9), and the TAP bridge's ownership is released in the next
cycle without the release time. The core side discards the words of the FIFO.
A PACKET word whose Update-DR meets the fall of ``trst_n`` may be written or
not, and when written it is discarded with the others.
The TAP bridge marks Test-Logic-Reset in a ``tck`` flop, which is set when
``trst_n`` falls and at the ``tck`` edge that enters Test-Logic-Reset, and
cleared at the ``tck`` edge that leaves it. The flag passes two synchronizer
flops in the core domain. Let edge e be the first ``clk`` edge that samples it
high. The ingress receives a one-cycle abort pulse in cycle e+1, so a TAP word
can still transfer to the ingress at edge e+1 and earlier, and never at edge
e+2. The ingress acts on the pulse only while the TAP bridge owns the ring. The
ownership then ends at edge e+2, and another port can be granted from cycle e+2
on. A flag that rises at a ``clk`` edge can be sampled first at that edge or at
the next. A TCK reset that comes while the flag is still high gives no new
pulse. The core domain is otherwise not affected.

Partition power
---------------

``node_power_on[k]`` passes two synchronizer flops in the node. Let edge e be
the first edge that samples a new value. The router uses it for the word that
it latches into its hop register at edge e+2 and later. On power-off the node
is bypassed for every word latched at edge e+2 and later, and ``results_lost``
is set from the same word on. The partition logic is held in reset while the
synchronized power is low, so it loses its configuration, scan results, MBIST
state and result store, and its outputs are zero. The always-on part keeps the
repair registers, fused bits, unrepairable flags, interrupt registers and
``results_lost``.

The partition's scan chains, clock gate and memories share its supply, so
``scan_si``, ``scan_en``, ``cg_en`` and the memory requests of node k leave the
node without a clamp. Every other partition output passes a clamp into the
always-on part, which holds it at zero from cycle e+1 of a power-off until the
partition is available again. The power controller must therefore keep the
partition supplied for at least four ``clk`` cycles after ``node_power_on[k]``
falls, and must have the supply stable before it raises ``node_power_on[k]``.
An output that floats before its clamp closes can set repair registers,
unrepairable flags or interrupt bits.

On power-on the partition reset releases later. The node is available for
headers latched at edge e+5 or later and unavailable for those latched at edge
e+1 or earlier, and for headers latched at edges e+2 to e+4 either outcome is
allowed. The partition starts with its reset configuration and waits for the
next header. A node takes part in a packet only if it was available when the
header was latched and stayed available for every word after it. For the rest
of any other packet it behaves as bypassed, so it writes the unavailable word
into the STATUS words it owns and delivers and commits nothing.

Registers in the partition follow the same edges. After a power-off, an access
that reaches the node in cycle e+1 or later answers with the error bit, and an
action requested in cycle e does not run, because the partition is in reset in
cycle e+1. After a power-on, an access that reaches the node in cycle e or
earlier answers with the error bit, one in cycle e+4 or later is answered by
the partition, and one in cycles e+1 to e+3 may get either answer. A write
that answers with the error bit has no effect, and one that answers without it
is taken, so the response tells software whether a write made right after
power-on was taken.

``results_lost`` stays set, across further power cycles, until a unicast STATUS
frame with ``clear_lost`` and a good trailer passes the available node, until
APB clears it in node register ``INFO``, or until a core reset. A tile that
power-cycles during a scan run loses results that its status could not
otherwise show as missing.

Node enable
-----------

``NODE_ENABLE`` reaches the node as a core-clock register. A write that
completes at APB edge w changes the node's input after edge w, and the node
applies it to the word that it latches at edge w+2 and later. A disabled node
is bypassed and keeps its partition state, and its MBIST session stops as given
in Test scheduler. The MBIST engine first sees the disable in cycle w+1, which
is cycle t of that section.

Mid-packet changes
------------------

A node that becomes available in the middle of a packet ignores the rest of
that packet and waits for the next header. A node that becomes unavailable in
the middle of a packet stops delivering at once, treats the packet as if its
trailer were bad, and writes the unavailable word into the STATUS words that it
owns from then on.

Build options
=============

The top has the same ports in every build.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Parameter at 0
     - Effect
   * - ``ENABLE_COMPARE``
     - A configuration with compare mode is refused. Nodes return unload data
       in return mode. Sticky fail bits and the scan fail log stay empty.
   * - ``ENABLE_BIRA``
     - Memory fails are only logged. Result stores, unrepairable flags and
       pages 7 and 12 to 15 stay zero. Repair commands 1, 2 and 4 finish at
       once with ``bira_absent``, and REPAIR action 1 is refused with command
       error 5. The fuse load works as in the full build.
   * - ``ENABLE_AXIS``
     - The AXI4-Stream port is never granted, ``axis_in_tready`` and
       ``axis_out_tvalid`` stay low and ``axis_out_tdata`` and
       ``axis_out_tlast`` are zero.

Example configuration
=====================

The example configuration is the reference use of the block at its full size
(``NODE_COUNT`` 64), and the payload-efficiency figure is measured on it. Its
operations are these.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Operation
     - Packets and settings
   * - ``cfg node=0..47 slice=0:8 chains=64 len=1536 div=8``
     - One CFG packet for each of nodes 0 to 47 (the tiles) in compare mode,
       width 8, stimulus field at bit 0, expected field at bit 8, mask field at
       bit 16, 64 chains of 1,536 shifts, ``div`` 8, member of group 0. A shift
       thus takes 8 words and carries 64 bits of each field. Bits 31:24 of the
       word are left to the other 16 partitions.
   * - ``stream group=tiles patterns=200 compare=on``
     - 200 patterns, each one STREAM packet to group 0 that loads pattern N and
       unloads pattern N-1, with a load-only first packet and an unload-only
       last packet.
   * - ``capture pulses=2``
     - One CAPTURE packet after every STREAM packet but the last, with
       ``se_settle`` 4, two pulses and a pulse spacing of 2, sent at the
       minimum capture gap (section Capture).
   * - ``mbist nodes=all alg=marchc- bg=solid,checker concurrent=4``
     - One broadcast MBIST packet selecting all 32 memories of every node,
       March C-, the solid and checkerboard backgrounds, and a lane count of 4.
   * - ``repair analyze``, ``repair burn``, ``repair load src=fuse``
     - CTRL packets with repair commands 1, 2 and 3 (section Command queue).
   * - ``status node=17``
     - A unicast STATUS frame to node 17.

The payload fraction counts every word that the test port sends from the first
STREAM header to the last STREAM trailer, headers, CRC words and capture gaps
included, and must be at least 95 % over the 200 patterns.

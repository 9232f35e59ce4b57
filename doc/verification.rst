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

The model decides the owner of the data ring from the words that the three
ports offer, by the fixed priority, the ownership lock and the release time. It
drops and counts every test-port word that the ring does not take, while
another port owns it and also while no port owns it and the lock refuses the
test port. A word dropped at edge t shows in the counters and the last error
from cycle t+1, so a controller frame word that transfers at edge t is filled
without it. A port whose packet the ingress discards after an error keeps the
ring until the discard ends, through any idle run. Only the stall limit ends
such a discard early, without an error, and the release time counts from the
cycle after the one that ends the discard or that the stall trailer takes. The
model predicts ``axis_in_tready`` under the credit rule. A credit is spent for
every returning AXI4-Stream word that enters the ring, including the trailer
that the ingress makes when the stall limit closes such a packet, and is
returned by every transfer on ``axis_out``. The credit of a pulse in cycle e is
held from cycle e+1. A stall trailer that finds no credit waits for the first
cycle that holds one, and ``axis_in_tready`` stays low until then. Every
transfer that the TAP bridge and the AXI4-Stream port make into the ingress is
checked against that decision, and the words on ``axis_out`` are predicted in
order. A ``CONTROL`` or ``RELEASE_TIME`` write that completes at edge w governs
the words transferred from edge w+1. The idle cycles already counted stay, so a
lower release time can end the ownership at once.

A TAP bridge word is placed by the Update-DR edge that pushed it. The first
``clk`` edge after that edge samples the new write pointer, and the word must
transfer at the third edge after that one, or at the edge after the transfer of
the word before it when that is later, whenever the ingress is ready for the
TAP bridge. Only an Update-DR edge at the same time as a ``clk`` edge may be
sampled by either of two edges, and the model then accepts both. The model also
accepts either ``axis_in_tready`` in the grant cycle, which the specification
leaves free.

A TCK reset is placed by the time at which the bridge's Test-Logic-Reset flag
rises, which is the fall of ``trst_n`` or the ``tck`` edge that enters
Test-Logic-Reset. The TAP driver finds that edge by following the state
machine through the ``tms`` values it drives, and a reset that finds the TAP
in Test-Logic-Reset already is not given to the model, because it gives no
pulse. Edge e is the first ``clk`` edge after the rise, and the abort acts on
the words sampled at edge e+2. There the model closes a TAP bridge packet with
the trailer of error 9, ends a discard of TAP bridge words and ends the
ownership of the TAP bridge, so another port can be granted from cycle e+2. A
word pushed before the reset follows the ordinary rule up to edge e, may
transfer at edge e+1 and fails the test at edge e+2 or later, and the model
then forgets it. A flag that rises at the time of a ``clk`` edge splits the
model into two candidates, with e at that edge and at the next, and the
transfers, the trailer and the grants of the design keep one of them. A TAP
packet that the testbench sees closed at node 0 in a cycle in which the model
makes no trailer for it fails the test. The specification does not order the
last error when a test-port word is dropped at the edge at which another error
is counted (the abort trailer, for example), so the model keeps both orders
until a controller frame shows one. A ``LAST_ERROR`` register read before
that frame is compared with the first order.

The model holds the word and the last bit of every TAP bridge word that the
host pushed with room, and takes the words that the ingress discards itself,
because node 0 never shows them. When no word reaches node 0 in a cycle in
which the first waiting word is due, and the model's own ingress would discard
that word, the model takes it in that cycle. That is a word of a discard after
a bad header or a stall closure, or a header that fails the check at a ring
that the TAP bridge holds or is granted in that cycle under the fixed priority
and the ownership lock. A discarded header therefore waits while another port
holds the ring or the lock refuses the TAP bridge, and is taken in the first
cycle of its grant. A word whose Update-DR fell on a ``clk`` edge is taken at
the later of its two possible offer edges. The testbench pairs the words that
node 0 shows for a cycle with the host's sent words just before the model
takes that cycle, when the model has already taken every discarded word ahead
of them off the sent list, and the model also takes off the words that a TCK
reset left in the FIFO. A trailer at node 0 that does not carry the host's
next word is one that the ingress made, and the model must make a trailer for
the TAP bridge packet in that cycle. A word that node 0 shows in a cycle in
which the model's ingress would discard it fails the test.

Every TAPSTATUS read in the top-level testbench is compared by the TAPSTATUS
model (``enf_tap_model.svh``), which every test attaches to the reference
model. A monitor of the TAP pins follows the IEEE 1149.1 state machine from
``tms``, ``trst_n`` and ``rst_n``, with the two edges held after ``trst_n``,
and hands the model every ``tck`` edge, every Update-DR of PACKET, every
Capture-DR of TAPSTATUS with the bits that the scan shifted out, and every
reset of either domain. The words leave the FIFO by their transfers, which
node 0 shows three edges late, and by the discards that the reference model
takes, so the model walks its lists in time order up to the cycle that the
reference model takes next. It counts a word from its Update-DR until it
transferred before ``tck`` edge c-2 of the Capture-DR, and a transfer at the
time of edge c-2 allows both levels.
An Update-DR is ignored in the core reset, drops its word when the level at its
own edge is 8 and pushes it otherwise. The core reset is taken as certain for
the first three ``tck`` edges from the rise of ``rst_n`` and as over from the
fourth edge after ``clk`` edge 2, and either value is accepted between them. It
is also taken as certain from the fall of ``rst_n``, so a read at one of the
two rising ``tck`` edges after the fall must show bit 0 set, and a read at the
edge of the fall can be held to it, though the specification allows 0 there.
The level, the full and empty bits against the level read, the word-dropped
bit, the core-in-reset bit and the reserved bits are compared, and a read fails
on any value outside the rule. The ownership bit is not compared, because the
specification lets it lag by a few ``tck`` periods. A word that the reference
model does not hold, which is a word whose Update-DR found the FIFO full or
came at the end of a core reset, is pushed only in some outcomes. The
TAPSTATUS model splits such a word into packets by the header check and the
length field, with the framing of the words before it, and takes it out of
the FIFO as discarded at its first offer, a header only in a cycle in which
the reference model's owner and lock let the TAP bridge be granted. It does
not know a stall closure, so such a word after one is framed as part of the
cut packet. After an Update-DR whose outcome the rule leaves open, the model
keeps one state per outcome, up to eight. A read must
fit one of them and removes the others, and past eight states the level and the
word-dropped bit are not compared until the next reset. The reads made while
outcomes are open are counted in the test result. ``model_selftest`` applies the rule to hand-worked
edges, where levels off by one, a wrong word-dropped bit and a wrong
core-in-reset bit must fail.

The memory model (``enf_mem_model.svh``)
keeps its own copy of every memory with its faults and spare rows and columns,
runs each accepted MBIST session over it as the engine and the collar would,
and applies the BIRA of Enif-PSN interface specification, section BIRA, record
by record. It holds the repair state of every memory: the repair register with
its fused bits, the unrepairable flag and the result store entry. Every source
writes that one copy in the order of section Repair registers: REPAIR action
2, the clear of the fused slots, the fuse merge and soft repair. The fuse model
(``enf_fuse_model.svh``) codes blocks and records, walks the array as the
loader must over block, cut, bad and end headers, and keeps the command queue
and the fuse status. A record that runs past its block stops the merges as a
bad parity does. The tests tell the fuse model which partitions they power
off, and its analyze skips those nodes and its soft repair counts them as
errors. Its load, burn and soft repair write the memory model's
repair state, and a burn merges each record before it removes the record's
slots from the result store.

Repair commands from CTRL packets and from ``COMMAND`` writes enter one queue
of four in the model, in the cycle in which they reach the block's queue. That
is the cycle after the edge that samples a CTRL trailer, and the cycle of the
edge that completes a write, with the packet first. The model keeps the start
and the end of every command as a window of cycles. A command that waits behind
no running command starts nine cycles after the last grant. That cycle is exact
when the model knows the grant cycle of every session ahead of the command, and
is bounded once the test has seen the sessions end otherwise. A command behind
a running one starts when that one has finished. A command runs for at least
one control-ring round trip (``NODE_COUNT`` + 2 cycles). An analyze reads the
four words of every memory of every powered node, at one access every other
cycle at most, and needs the answer of its last read, so it runs for at least
2 × (128 × P − 1) + ``NODE_COUNT`` + 2 cycles with P nodes powered. Nodes that
are off are not counted, because the specification leaves open whether the rest
of a node is read after its first error. A burn that ``header_error`` does not
refuse runs for that plus at least one pulse and one low cycle per bit that it
pulses, up to the word that fails its read-back, one read latency less one
cycle per read-back, because the strobe can fall in the low cycle after a
pulse, and one read latency per word that the walk after it reads. The upper
bound of an analyze or a burn is that of an analyze of every node, plus the
pulses and reads. A load runs for at least one read latency per word that it
must read. A block's reads end at the word that holds the last bit of a zero
slot mask, or of its last record when fewer than 16 bits are left. The last
merge of a load answers no earlier than a control-ring round trip after the read
that brings its last bit, with one merge every other cycle and, at run time,
behind the clear. A load ends at the latest after one read latency and one cycle
per word that it may read, plus 768 cycles, and within 4,096 cycles. The
specification gives no
command a length to the cycle. It leaves open the cycle of a command's first
control-ring access after its start, the cycle of the done pulse after the last
answer, when a load reads the next word after an answer, and the gaps around
the pulses and read-backs of a burn. The end of every command therefore stays a
window. An arriving command sees the level of its own cycle before any start,
so it is dropped when four commands wait whose starts lie in that cycle or
later. When a start window spans the arrival, the model leaves the overflow
count open and says so in the log. The queue level and the busy bit of
``FUSE_STATUS`` are compared outside these windows. The test closes every
window when it reads the queue empty and no command running, and it fails when
that read comes before the earliest end of an analyze, a burn or a load.

The effects of the commands on the repair state are applied in queue order once
the sessions that were open when the first of them found the queue empty and no
command running have ended in the model, as the test reports it. The node
pages that a command writes stay open until it may have finished. The model
assumes that every such session holds its grant, which is true while the
sessions stay within the chip-wide cap. A session that is still open when a
command changes the repair state was waiting for its grant, so the model tests
its memories again with the new state. After a core reset in mid-burn the model accepts the array only when it
holds a prefix of the burn's programming order (whole words, part of one word,
nothing behind it, and the done bit only on a complete block), and then walks
it as the load after reset must. The register model (``enf_reg_model.svh``)
holds the block and node register maps with the values that software must
read.

A monitor on the APB port hands every node-window write that its node answers
without the error bit to the model, with the cycle in which the write entered
the control ring, counted back from ``apb_pready``. The model applies writes of
``CFG_STAGE0`` to ``CFG_STAGE2``, ``CFG_COMMIT``, ``ACTION`` and
``STORE_REMOVE`` at node k in that cycle plus k + 1, where a data-ring word
sampled in the same cycle is delivered. A commit acts before that word, so a
header sampled in the entry cycle sees it, and a commit in the cycle of a CFG
trailer in the node's hop register is lost to the packet. An ``ACTION`` request
comes after a REPAIR or MBIST trailer delivered in the same cycle and is
refused as section REPAIR actions gives. The staged words are partition state,
cleared by a power-off. While a write is in flight the model processes no
cycle from its first access cycle on, so no write can arrive for a cycle that
it has already passed.

Each candidate world also holds the test scheduler and the interrupt sources.
An accepted MBIST session with memories raises its request two cycles after the
cycle in which its trailer is delivered, and the scheduler model grants one
request a cycle to the first requesting node at or after the round-robin
pointer, within the cap and the lanes in use of the cycle before the grant and
outside repair commands, so the lanes of a grant that is 0 from cycle c serve
another node from cycle c+1. The scheduler holds its grants from the cycle
after a repair command arrives until the command has finished, and a grant
that it gives in the arrival cycle still appears, so the command waits for
that session. An open session takes its lane count from its
grant. When the grant cycle is known, the model builds the session's lane plan
from the memory sizes and the March program and releases the grant in the cycle
after the request falls, two cycles after the last done pulse. The grant cycle
is known while the pointer is known, no earlier grant can have fallen unseen
and no repair command has held the grants. Otherwise the model learns that a
session ended only when the test has seen it end, and gives the grants that
follow a release at that point, in ring order from the pointer. A grant whose
choice could depend on that delay leaves the pointer open until a grant with a
single candidate sets it again.

A disable or a power-off stops a session in cycle t, the cycle in which the
node first samples the disable or the first synchronizer edge of the
power-off. The model takes t from the stimulus and applies it to the scheduler
in cycle order, before it decides cycle t+2: the node still requests in cycle
t, so it can be granted in cycle t+1, its request is 0 from cycle t+1 and a
grant that it holds is 0 from cycle t+2. A stop that reaches the scheduler
model after that point fails the test. The session's outcome follows from its
grant. A disable up to the last done pulse keeps the records and done pulses
of cycle t and earlier, records command error 7 and leaves on page 4 the lanes
of a grant that the node held by cycle t, and a later disable stops nothing. A
power-off keeps only the unrepairable flags of the results that the BIRAs
delivered by cycle t, five cycles after their done pulses, and the node
interrupt events that the session raised before it: ``mbist_fail`` at the done
pulse of a memory with records, and ``mbist_done`` when the session ended in
cycle d+7 at or before cycle t. The specification gives no cycle for the rise of
``mbist_fail`` after a done pulse, so a done pulse within three cycles of the
power-off leaves that event open until software clears the bit. A session
without memories that a disable stops in its counting cycle records error 7
and stays in progress for two more cycles.

The model applies a stop at the node in cycle t+1, whether or not a word passes
the node then. At node k the scheduler model has by then decided the grants up
to about cycle t+1-k only, because the requests of the nodes before it are not
yet all known. A session that has no grant by that cycle may still have been
granted early enough to have a record by cycle t when t+1-k lies more than ten
cycles before t, that is at a node past node 11. The model then holds the stop
until the scheduler model reaches cycle t, at most k cycles of input later, and
settles it from the grant without waiting for a word. Until then the page 4
words, the MBIST status bits, the unrepairable flags and the interrupt events
of the session are left open. A packet, ``ACTION`` or ``STORE_REMOVE`` write or
soft repair that reaches the node in that time leaves the stop open as well.
Where a repair command or an open pointer leaves the grant without a known
cycle, the outcome of the stop stays open.

``BIST_STATUS`` is compared in full, in the cycle in which the APB read or the
check stage of the controller frame takes it, while no request is
outstanding, and with requests outstanding as long as every grant has a known
cycle or none can have fallen yet (its request cycle plus 13 cycles plus the
operations of its longest memory), the pointer is known and the model knows
whether a repair command holds the grants in that cycle. The hold is known
from the cycle after a command arrives up to the earliest end of the last
command, and again after its latest end. Otherwise only the pointer is
compared.
The node interrupt bits are set from the rising edges of the model's flags,
from the command error count and from ``results_lost``. A bit whose flag the
model cannot know yet is left open until it rises. The BIST idle event is set when the last grant is released.

The exhaustive spare allocator (``enf_spare_alloc.svh``) tries every
assignment of each free row spare to a failing row, or to none, and of each
free column spare to a failing column, or to none, without regard to the order
in which the fails arrived. It also checks the invariant of a repairable
result, that the new slots cover every failing cell and use only free spares.
A top-level test fails when a memory that the allocator repairs with the free
spares of its test is left unrepairable by the model's BIRA, which the
scoreboard holds the design to. Tests that read a result store entry after the
session also fail when the node shows such a memory not repairable.

Three parts of the model are independent implementations. The spare allocator
judges the BIRA without following its algorithm. Every CRC is computed
by zlib's ``crc32`` through DPI-C. The captured responses of the small test
cores come from kyupy on netlists that Yosys synthesizes from the team's own
cores.

The core netlists and their pattern files are not kept in the repository. The
Makefile generates them at build time into the ``cores`` folder of the build
folder, with kyupy 0.0.5 installed in a Python virtual environment there.
Every top-level image compiles the netlists in, and a simulation reads the
pattern files from the folder given by ``+core_patterns`` (``build/cores`` by
default).

Stimulus
========

The generator draws operations from a grammar that follows the packet
operations of the example configuration (``cfg``, ``stream``, ``capture``,
``mbist``, ``repair``, ``status``, ``ctrl``) together with idle gaps, and in negative
streams also power cycles and enable changes. A positive stream is legal by
construction. A negative stream replaces one production of a positive stream
with a header error (one kind or several at once), a bad CRC, a stall that
truncates the packet, or idle words inside a packet up to the stall limit. The
generated streams enter through the test port. The directed tests of the
ports, the registers and the fuses also drive the TAP, the AXI4-Stream port,
APB and the eFuse model. Each run uses a fixed seed, and the seed is part of
the test name in the suite list.

Checking
========

Every word that leaves the test port is compared with the model in the cycle it
appears, and per-hop monitors on ``ring_out_word`` check that no word is lost,
added or moved in time. After each case of a generated stream, and at the end
of every directed test, the testbench reads page 0 of every node through
unicast STATUS frames, a broadcast summary frame and the controller frame. The
scan tests read the further pages they need and check the scan interface of
every node (``scan_si`` per shift, capture pulses and scan enable) against the
order of shifts and captures in the model. A test can also compare ``scan_en``
and ``cg_en`` of every node in every cycle with the level that the model
derives from the configuration in force, the capture sequences and the held
shifts. The model takes a configuration as in force from the cycle after its
trailer is in the hop register, and leaves ``cg_en`` to the shift check in
cycles where a shift may pulse. A capture sequence that a power-off
cuts must stop at the first cycle of the partition reset, and when a pulse is
cut the model takes the chain contents as unknown.

The memory tests read pages 0 and 4 to 15 of the nodes they use, and a summary
frame, after each case and compare every word with the model. The register
and fuse tests compare every block register, the registers of every node
through the node window, the repair registers, the fuse array and the frames
on the test port with the model after each case, and the port tests do the
same at their end.

A mismatch is reported with its test case, the packet that caused it and the
words that were sent. Mismatches are grouped by opcode, destination mode, error
code and node, and only the first of each group is printed in full, so one
fault that fails many packets shows up once.

``top_axis_throughput`` sends a burst of STATUS packets through the
AXI4-Stream port with no gap into a sink that is always ready. Every word must
transfer on the edge after the one before and leave ``axis_out`` exactly
``NODE_COUNT`` + 6 edges after it entered, so the port returns one word a
cycle. The test then holds the sink off for three times the stall limit plus
2,000 cycles. The ingress must take exactly 96 returning words, hold
``axis_in_tready`` low inside a packet for the rest of the stall, count no
ingress error and return every packet whole once the sink is ready.
``top_axis_throughput_64`` runs the same test on the 64-node build.

``top_ports_random`` drives the three ports at once in rounds. Each round draws
a release time, a lock to any port or none, a lock change in mid-traffic and
its removal, gaps on the test port and the AXI4-Stream port, and a sink with
random ready and long stalls. The TAP host sends two- and three-word packets at
50 MHz and keeps two words of room in the FIFO. Every round also writes
``RELEASE_TIME`` two to five times in mid-traffic. Every other round stops one
returning AXI4-Stream packet after its first words for the whole stall limit
and sends the rest from the cycle after the closure. In every fourth round the
rest has one idle run of 45 to 400 cycles, longer than any release time the
test writes and shorter than the stall limit, so the port must keep the ring
through it. In the other rounds it has no gap. Every fourth round first spends
all credits but one with the sink held off, so that the stall trailer of the
next packet has to wait for a credit, and then offers more returning words than
credits to a held sink. The TAP host cuts packets with a TCK reset, through
``trst_n`` at a random phase of ``clk`` (a quarter of them at a rising edge) or
through ``tms``, a few cycles after a push or after the pushed words have
reached the ring. The reset thus meets words in the FIFO, a TAP packet on the
ring or the release time, while the other ports wait. In every round but the
one that starves the credits, at least one reset comes once the header of a
TAP packet is on the ring, and when the
test port is idle it sends a packet sampled from edge e+3, the first edge at
which it can be granted. A mid-packet reset leaves at least two words of the
packet unsent, so no reset falls just before its trailer. At the
end of each round, with the ring free, a lock to
AXI4-Stream refuses a short test-port packet, and a second one, of three words,
is dropped under the first five words of a controller STATUS frame from
AXI4-Stream. A round ends with a controller STATUS frame from the test port,
which the scoreboard compares with the model, and the test ends with a
comparison of the whole block and node state. It fails when the TAP bridge and
the AXI4-Stream port never offer a header in the same cycle at a ring that
either could take. It also counts the cases that the timing and ownership rules
of the ports decide and fails when one of these counts is zero: a ``CONTROL``
or ``RELEASE_TIME`` write whose effect edge, or the edge before it, has a grant
or a release that the other setting would change, a TAP bridge word taken at
the exact edge of its push, a stall trailer of a returning AXI4-Stream packet
that spends a credit, one that waits for a credit, a test-port word that the
lock refuses at a ring with no owner, an idle cycle inside a discarded packet
at or past the release time, a controller frame word whose value a test-port
word dropped at its edge would change, and a returning word whose ready
decision falls in the cycle of a credit pulse with no credit held. It also
fails when no abort closes a TAP packet, or when no port is granted in cycle
e+2 of an abort.

``top_tap_abort`` places a TCK reset at six phases of ``clk``, from 1 ps after
a rising edge to exactly the next one, each by ``trst_n`` and by ``tms``. A
lock to no port holds six TAP words in the FIFO, and the lock is cleared so
that they transfer one an edge from a known grant edge, with edge e from two
edges before the grant to three after it. AXI4-Stream or the test port waits
for the ring. A waiting test port drops one word at edge e+2 and sends a
controller STATUS packet from edge e+3. Besides the model, the test checks by
its own arithmetic that the TAP words transfer at every edge from the grant to
edge e, perhaps at e+1 and never later, that the abort trailer takes edge e+2,
that the first AXI4-Stream transfer comes at edge e+3 or e+4 (or at the grant
edge or the next when the TAP bridge never owned the ring) and that the
test-port header sampled at edge e+3 reaches node 0 at edge e+6, while the
word of edge e+2 never does.

Targets
=======

Target 1 is measured by ``top_latency`` with the per-hop monitors and the
egress timestamps, from the cycle in which the ingress samples a header. It is
measured with every node powered, with eight nodes powered off, and after power
is restored.

Target 2 is the number of shift-data words divided by the number of test-port
cycles from the first STREAM header of a 200-pattern run to the last word of
its last STREAM packet, so headers, prefixes, trailers, CAPTURE packets and
capture gaps count against it. ``top_efficiency`` measures it on the default
build, in the example configuration (Enif-PSN interface specification, section
Example configuration) with compare on and
chain models as indexed buffers, and ``top_efficiency_small`` on the eight-node
build, where every node is a tile and the packets have the same word counts.
The 2.47 million cycles take about fifteen minutes at eight nodes and hours at
64, so both are part of ``make targets`` rather than ``make test``.

Target 3 is measured by ``bira_target3`` on the BIRA testbench (``unit_bira``).
It draws 10,000 seeded fault maps of one to six faulty cells that the
exhaustive spare allocator finds repairable, and 1,000 that it finds
unrepairable, with applied and pending slots drawn at random, and sends the
fail records of each map to one BIRA in March order. Every 397th map is first
started and aborted part way, and one core reset falls in the middle of a test.
A result counts as repaired only when it passes the allocator's invariant
check. The test fails when fewer than 99 % of the repairable maps are
repaired, when a result breaks the invariant, or when an unrepairable map is
reported repairable, and it prints the misses grouped by map attributes.
``bira_exact`` runs 4,000 maps on another seed and also requires every result
to equal that of the model's BIRA.

After these maps both tests draw a second set, one fifth as large, in which
every map has an applied slot whose spare fails. In about a third of them the
only free slot of that kind lies below the applied slot, so a new repair of
that line cannot take effect and the line must be covered by the other kind. Its figure
is printed beside the target figure and does not count toward target 3. The
testbench judges every map with a second exhaustive search of its own, which
branches on the first uncovered cell and reads each line through the repair
register that the new slots would give, and fails when the two searches
disagree.

Target 4 is measured by ``fuse_target4`` on the fuse testbench at 64 nodes and
by ``top_fuse_target4`` at the top. Both fill the array with one block of
four-slot records, the most merges that fit, and answer every read after 12
cycles. ``top_fuse_target4`` counts from the first edge that samples ``rst_n``
high to the last change of a repair register and fails when that count or
``FUSE_LOAD_CYCLES`` exceeds 4,096. On the fuse testbench the load of the 652
merges ends 3,568 cycles after reset, the last merge is applied to its repair
register 3,526 cycles after reset, and ``FUSE_LOAD_CYCLES`` reads 3,567.

Test builds
===========

Top-level tests run on an eight-node build with every feature
(``top_small``), and the reduced builds are tested at eight nodes as well.

Verilator writes separate code for every instance of a large module, so a
ring of 64 nodes came to about 1.2 GB of C++. Each top-level image therefore
links the node as a library. The Makefile verilates ``enf_node`` alone, with
its always-on part (``enf_node_aon``), its isolation (``enf_node_iso``), its
partition (``enf_node_part``) and everything below them, the build's
``ENABLE_COMPARE`` and ``ENABLE_BIRA`` and the bound checkers
(``--lib-create``). It compiles the library once and builds the testbench
with the wrapper module that Verilator writes for the library in place of
``rtl/enf_node.sv``. The wrapper has the node's ports, takes the two
parameters and stops the simulation if they differ from those of the library.
The RTL inside each node, with its assertions and its random initial state,
is unchanged. The hop monitor binds to the wrapper's ports. The node and
node-register testbenches link the library of the default build, and the
scan-host testbench links the libraries of the default and the no-compare
builds side by side, each under its own module name. The testbench SRAM and
chain models keep every memory and chain of the ring in one module each, so
that their code is not repeated for every instance.

The following tests run on the 64-node default build:

* ``top_latency``, target 1 for every node k of 64,
* ``top_fuse_target4``, target 4 with the full fuse array at 64 nodes,
* ``top_mbist_example``, the ``mbist nodes=all`` operation of the example
  configuration,
* ``top_scan_example``, the ``cfg node=0..47`` operation of the example
  configuration with a partition outside the tile group,
* ``top_random_seed1``, random traffic over the full ring,
* ``top_axis_throughput_64``, the AXI4-Stream return path at the full ring
  latency,
* ``top_ports_random_64``, three rounds of random traffic on all three ports.

The scan tests place the chain models according to the node count and check
the same cases on both rings. The tile cores take the first half of a
ring of fewer than 16 nodes and nodes 0 to 7 of a larger one. The two
partition cores follow the tiles, except on a ring of more than 50 nodes,
where they are placed on nodes 48 and 49 outside the tile group of the
example. The node after the partition cores has buffer chains for the tests
that need a wide slice. The tile core with the stuck-at fault is tile 5, or
the last tile of a ring with fewer than six.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Chain model
     - 8 nodes
     - 64 nodes
   * - Tile cores
     - 0 to 3
     - 0 to 7
   * - Tile core with the fault
     - 3
     - 5
   * - Partition cores
     - 4 and 5
     - 48 and 49
   * - Buffer chains of the wide slice
     - 6
     - 50

Every test is a make job that depends on its image and shares the job slots
with the builds. The 64-node image, the node libraries and the test cores are
built first. The tests of the 64-node image then run beside the builds of the
other images, and the other tests start once every image is built. The
runner orders the tests longest first, with the build time of each image
added to its longest test, and make builds the images in that order. The
times come from the last run in the same log folder or, for a test without
one, from ``dv/tests/durations.tsv``.

Unit testbenches
================

Units whose state is hard to reach from the ports have a testbench of their
own, with a reference written from the specification.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Testbench
     - Content
     - Runs
   * - ``unit_node``
     - Four nodes (0, 17, 42 and 63) on a short data ring and control ring,
       with chain models behind ``scan_si`` and ``scan_so``, and memories
       only with the options below.
       A reference of each node predicts every word on both rings: routing
       and bypass, summary and page fills of pages 0 to 15, return fields,
       configuration by packet and by ``CFG_COMMIT``, MBIST and REPAIR
       refusals, reads, writes, broadcasts and merges of node registers, the
       repair registers and the interrupt line. A ``CFG_COMMIT`` write acts
       before the word that the node latches at the edge that ends the cycle
       in which the write reached it, so a header at that edge runs under the
       staged configuration, and a write that reaches the node in the cycle of
       a CFG trailer in its hop register is lost to the packet. Random traffic
       drives commits beside headers and in the three cycles from a good CFG
       trailer on, never into a STREAM or CAPTURE packet after its header, and
       fails unless a commit meets a header and one is lost to a trailer. A
       commit that reaches the node in the cycle before a CFG trailer is in its
       hop register is discarded as well, so interrupt bit 4 rises only for a
       refused packet after a legal configuration. A STATUS word in the hop
       register in the cycle after a commit write reached the node shows the
       configuration before the commit, and a register read in that cycle the
       one after it. The last command error code and the command error count
       are compared in every register read and page 4 word, and an ``ACTION``
       write in the cycle of a REPAIR trailer, or of an MBIST trailer with a
       good CRC, is refused as section REPAIR actions gives, also when the
       packet is refused. With no memory present, every
       accepted MBIST packet has a one-cycle session, and a STREAM or CAPTURE
       header right behind its trailer is ignored and reported, while one a
       cycle later is taken, and a disable in the counting cycle of such a
       session stops it with command error 7. Power, enable and core resets
       fall in mid-traffic, also next to register writes, MBIST packets and
       capture windows. A register read must show the state of the cycle in
       which it passes the node. An access to a partition that is leaving
       reset may be answered either way, and the reference takes the node's
       response bit to decide whether a write was taken. Broadcast writes to
       partition registers also reach powered-off partitions, which answer
       with the error bit and take nothing. They are held back only while a
       partition may be in its power-on window, where an error from a node
       upstream would hide its answer. Headers are held back only from a node
       in its power-on window that they address, because whether the node
       took such a packet often shows only much later. With
       ``+power_on_window`` each node is powered up six times, with partition
       writes, reads and commits that reach it one a cycle from cycle e to
       e+4 after the edge e that samples the power-on, and the run fails
       unless every cycle from e+1 to e+3 was reached. Random traffic also
       sends STREAM packets into capture windows, so that shifts are held and
       packets overrun. Scan results are compared only once the settle time
       has passed. With ``+node_memories`` node 17 gets three memories from the
       testbench SRAM model and a scheduler that grants as the specification
       gives. An MBIST session on two lanes, and one that a disable stops
       while its third memory is in test, are checked against request,
       operation and result timing typed from sections Test sequence and
       Test scheduler. The full session also gets an ``ACTION`` write that
       reaches the node in its last busy cycle (d+6), which must be refused
       with code 2, and one of code 0 in the next cycle, which must be
       accepted.

       With ``+command_cycles`` node 42 gets a read of page 4 word 1 in each of
       the ten cycles around a refused MBIST packet (shown from the cycle after
       its trailer is delivered), a refused ``ACTION`` write and a refused
       REPAIR trailer (two cycles after the request), a REPAIR trailer and an
       ``ACTION`` write in one cycle (the packet first, the write refused with
       code 4 one cycle later when both are refused), an ``ACTION`` write in
       the cycle after an accepted action, an ``ACTION`` write beside a refused
       and an accepted MBIST trailer (code 2), and a session stopped in its
       counting cycle, alone and meeting such a refusal, whose code must be
       the last. Each read is compared with the reference and with the count
       and code typed from those cycles. ``CFG_COMMIT`` writes then reach the
       node in the cycle before a CFG trailer is in its hop register and in the
       trailer's own cycle, over legal and refused configurations before the
       write, staged and in the packet, and the run checks interrupt bit 4
       against the rule of section Node configuration. A commit aimed at the
       node's summary word and at word 2 of page 0 must leave the words
       latched in its cycle on the configuration before it. With
       ``+lane_order`` node 17 gets six memories with a stuck-at-0 cell at row
       0 and column 0, so each gives one record at the same operation under
       MATS+. Sessions on two lanes over four memories and on three lanes over
       five start lanes together and free them together, and the memory fail
       log must hold the memories in lane order (0, 1, 2, 3, then 0, 1, 2, 4,
       5), typed from section Test sequence and compared with the reference.
       A REPAIR trailer and an ``ACTION`` write in one cycle of that session
       must both be refused with code 2, one cycle apart.

       With ``+random_memories`` nodes 17 and 63 get small memories (2 to 8
       words) with stuck-at and transition faults in their cells and spares,
       and the random traffic runs their MBIST packets as whole sessions
       under the scheduler's grant. A session model in the reference follows
       section Session timing. It takes the grant cycle from the scheduler,
       plans the lanes from it, and compares the request and every memory
       operation (read or write, address and write data) in every cycle. It
       finds the last done pulse, the end of the session, a stop by a disable
       and one by a power-off. The March runs on the reference's copy of each
       memory, with the repair registers applied, and the BIRA of the shared
       reference model gives each result. The busy and done bits are compared
       in every status word and register read, except in the four cycles
       after an accepted packet. The tested, failed and repairable masks, the
       memory fail log, the result store, the unrepairable flags, the lane
       counts and the other status bits are compared from the first word
       after the session has ended, and from four cycles after an action or a
       ``STORE_REMOVE`` write. Interrupt bits 1 and 2 are left open through a
       session. REPAIR actions and ``ACTION`` writes in a session must be
       refused with code 2. Merges, ``REPAIR_CLEAR`` and ``STORE_REMOVE`` are
       held back from these nodes while a session is near, because they would
       change the repair that it runs under. A power-off or core reset clears
       the memories in both the SRAM model and the reference. The run prints
       the sessions that ran, completed, were stopped by a disable and were
       lost to a power-off, and fails unless each count, the failed memories
       and the compared session fields reach their minimum.
     - ``node_random`` and ``node_seed11`` (3,000 packets each),
       ``node_long`` (10,000 packets, with a broadcast write while a
       partition is off), ``node_cases``, ``node_memories``,
       ``node_power_window``, ``node_commit_in_capture`` and
       ``node_commit_in_stream``, ``node_command_cycles``,
       ``node_lane_order`` and ``node_random_memories`` (seeds 1, 2 and 3,
       3,000 packets each)
   * - ``unit_mbist``
     - One node's MBIST engine, collars and memory fail log with SRAM models,
       a scheduler stub and a BIRA stub, against a reference run of every
       selected memory. It checks the lane timing of section Test sequence
       record by record, the fail log, every refused field, ignored packets, a
       disable in a session and before the grant, and a partition reset in a
       session followed by a packet. A second copy is built without BIRA.
     - ``mbist_random`` (40 sessions) and ``mbist_long`` (400 sessions)
   * - ``unit_bira_smoke``
     - One lane's BIRA with the result store, the repair registers and the
       repair action unit. Directed cases follow each step of section BIRA,
       the final allocation orders, enabled slots 0 to 3 whose own lines
       fail, the result timing, aborts, merges, soft repair, the clears and
       ``STORE_REMOVE``. Random fault maps, some on lines that fuse merges
       have repaired, are judged by a bound checker and an exhaustive search
       of its own that reads each line through the slot that wins for it.
     - ``bira_smoke`` and ``bira_smoke_long`` (20,000 random tests)
   * - ``unit_bira``
     - The target 3 bench described in Targets.
     - ``bira_target3`` and ``bira_exact``
   * - ``unit_fuse``
     - The fuse controller, the distributor and the command queue with an
       eFuse model and node models behind the control ring, at 64 nodes and
       at 8 nodes without BIRA. It runs random images with done and undone
       blocks, bad parity, bad and cut headers and resets in mid-load, then
       the queue, soft repair, analyze and burn with nodes off, a stuck bit in
       the header, a record word or the done bit, a block that does not fit,
       a block ending with the last memory of the last node and a power-off
       during analyze. Last, core resets cut burns in the header pulses, the
       record words, around the done bit and in the merges, and each reset
       is followed by the load, a further burn and a reload, all checked
       against the model walk. A pulse cut by the reset blows its bit or not
       at random. Every cycle the bench samples busy, ``load_done``, the last
       eFuse answer and the last merge answer. It checks that busy is low for
       exactly one cycle between queued commands (analyze behind the load,
       analyze, analyze, burn and load queued behind a grant), and on every
       load that ``FUSE_LOAD_CYCLES`` counts from the start to the end given
       by the specification, that ``load_done`` and the register change
       together, and that the load never ends before its last merge answer
       and ends with it when the walk finished first. A command that waits
       behind a grant must start nine cycles after the last grant, which the
       bench reads from the rise of busy in the cycle after the start. The
       eFuse reads of every boot load and reload are compared with the words
       that the bench's own walk of the image must read, and with those it
       may also read behind a record that fails. The read shapes place done
       blocks whose records end at a random bit of a random word, fill their
       block up to a tail of at most 16 bits or run to word 255, between
       undone blocks and cut headers. They are loaded after a reset and by
       command 3 in turns, at every read latency from 1 to 12 cycles and at a
       random latency for each read.
     - ``fuse_random`` (40 images, 20 cut burns), ``fuse_long`` (400
       images, 200 cut burns), ``fuse_target4``, ``fuse_reads`` (52 shaped
       images) and ``fuse_reads_long`` (520 shaped images)
   * - ``unit_sched``
     - The test scheduler against a cycle model of its rules, with random
       requests, cap changes, repair command holds and resets in mid-traffic.
       It fails when a node waits longer than every other node holding one
       full session and a hold.
     - ``sched_random`` and ``sched_long``
   * - ``unit_regs``
     - The APB register block with a control ring of stop models and a
       distributor model. It checks reset values and access types, unlisted
       addresses, interrupts, the node window and a transfer in the first
       cycle after reset.
     - ``regs_random`` and ``regs_long``
   * - ``unit_tap``
     - The TAP bridge against an IEEE 1149.1 reference, with back-to-back
       packet words, a full FIFO, TCK and core resets with words in the FIFO,
       a random mix with resets in mid-traffic, and IR, TAPSTATUS, BYPASS and
       PACKET scans that pause inside the shift or after its last bit and
       return through Exit2.
     - ``tap_random`` (20 ns TCK) and ``tap_slow`` (73.13 ns TCK), and
       ``tap_reset_edge`` (200 cases, described below)
   * - ``unit_axis``
     - The AXI4-Stream ingress and egress with their credit loop, with a
       stalled sink, core resets in mid-traffic and a copy built without the
       port.
     - ``axis_random``

In ``tap_reset_edge`` the TAP bench places ``trst_n`` inside the setup window
of one ``tck`` edge of a PACKET word, chosen at random from the last shift
edge, the edge into Update-DR, the edge out of it and the edge after. A
simulator resolves such an edge one way for every flop, so the bench runs a
second bridge on the same inputs whose ``trst_n`` falls just after the edge,
while that of the bridge under test falls just before it. Each flop of the
FIFO write side (the push request, both write pointers, the ready flop and
the entries) then takes, bit by bit, the value of one bridge or the other:
all of the first, all of the second, or a random mix. Every case starts both
bridges from a core reset and a TCK reset, pushes up to 15 earlier words with
the ingress ready, partly ready or held off, and sends one to three new words
after the reset. The test fails when a word other than the new ones reaches
the ingress after the abort, when a word taken before the abort is out of
order, or when TAPSTATUS does not read a level of 0 after the reset and the
number of new words once they are written. The bound FIFO checker keeps its
own copy of each pushed word, and the bench tears that copy with the entry.

Formal proofs
=============

``make formal`` runs SymbiYosys on nine property sets. Each set is a harness
module in ``dv/formal`` around one unit, or the units of the credit loop, with
its own sby file. The harness holds a reference of the unit written from the
specification, starts every trace in reset, drives every input freely
afterwards and allows a further reset in any cycle. Every proof is unbounded
except the read rule of the fuse load, which ``smtbmc bitwuzla`` checks to a
depth of 13 cycles. The others use the ``abc pdr`` engine, except where the
table names k-induction, which ``smtbmc yices`` runs at the depth given there.
The scheduler is proved that way because ``abc pdr`` had not finished after
ten minutes on the sums of its lane counts, and so is the credit loop on rings
of more than one stage. The search of ``abc pdr`` differs from run to run of
the same model, and so does its time: on the fuse-load model without its
lemmas, 13 of 16 runs of ``make formal-enf_fuse_load.prove`` with both folds,
four at a time on an eight-core machine, passed in 5 to 13 s, and the other
three had not finished after 400 s. The fuse load is therefore proved by
k-induction on lemmas, and the other sets that take more than a few seconds
run ``abc pdr`` twice in parallel on two folds of the model (``abc pdr`` and
``abc pdr -d``), where the first answer decides. Eight runs of each of the
eight ``abc pdr`` tasks, four at a time, all passed, the longest in 53 s
(``enf_fifo_async.prove``). Either engine finding a counterexample fails the
task. The cover tasks of each
set must reach every cover statement of its harness within the depth given in
the table, with ``smtbmc yices``, which shows that the assumptions leave the properties something to check. A
task passes only when sby reports PASS, so a failed, undecided or timed-out
proof fails the target. Each proof was seen to fail on a copy of its unit with
a one-line fault, such as an off-by-one in a bound or a count. The 24 tasks
took 106 s as two jobs (``make -j2 formal``) on an eight-core machine with a
load of about seven. The longest were the proof of the TAP bridge FIFO (45 s),
the credit loop at 64 ring stages (37 s) and the cover task of the sink bound
(21 s). On a heavily loaded machine the TAP bridge FIFO proof has taken about
three minutes. The bounded check of the fuse-load read rule took 209 s and
218 s in two runs on its own on a loaded eight-core machine, and its cover task
a few seconds.

Yosys reads the RTL through ``read_slang`` and proves immediate assertions
only. Every harness property ``f_<name>`` is therefore an immediate assertion,
and the same property runs in every simulation as the concurrent assertion
``a_<name>`` of the bound checker given in the table. Only the cycle in which
a reset is checked can differ, because the proof sees the asynchronous reset
in its own cycle and a checker may sample it one edge later.

.. list-table::
   :header-rows: 1
   :widths: 22 22 36 20

   * - Unit and size
     - Assumptions
     - Properties
     - Checker
   * - ``enf_fifo_sync`` at ``DEPTH`` 3 and 4 and ``WIDTH`` 2, cover depth
       12 at ``DEPTH`` 3
     - None
     - Words leave in the order they entered, none lost or duplicated
       (``pop_order``, ``level_tracks``), the level stays in range and
       ``pop_valid`` follows it (``count_range``,
       ``pop_valid_when_filled``), no push while full (``no_push_when_full``,
       ``push_below_full``), every free entry takes a push from the first edge
       after reset (``ready_below_full``), and both sides are closed in reset
       (``closed_in_reset``).
     - ``enf_fifo_sync_checker``
   * - ``enf_cmd_queue`` as built, four entries, cover depth 24
     - None
     - Commands start in arrival order and one at a time (``start_in_order``,
       ``one_running``), the level counts exactly the waiting commands
       (``level_tracks``, ``level_range``, ``hold_when_queued``), every
       refused command is counted (``overflow_counted``), no command starts
       within eight cycles of a grant (``start_without_session``,
       ``start_after_settle``), and a command that waits behind no running
       command starts in the ninth cycle after the last grant
       (``start_within_settle``).
     - ``enf_cmd_queue_checker``
   * - ``enf_ingress_owner`` with ``enf_ingress_frame``, ``NODE_COUNT`` 8,
       96 credits, cover depth 8
     - ``rst_released`` equals the ingress reset, as the reset synchronizer
       gives it. The egress returns a credit only for a word in flight.
     - At most one port transfers (``one_owner``), the owner changes only
       through none (``owner_handover``), only the owner or a port being
       granted is ready (``tap_ready_owner``, ``axis_ready_owner``), a grant
       follows the priority and the lock (``grant_order``), the owner is
       released after ``RELEASE_TIME`` idle cycles outside a packet and not
       before (``release_after_idle``, ``owner_kept``) or at a TAP abort
       (``tap_abort_release``), nothing is ready in reset (``reset_ready``),
       a spend always finds a credit (``credit_spend``,
       ``credit_effective``), and the credits at the ingress plus the words
       in flight stay 96 (``credit_count``). The TAP bridge owner has its
       word taken in the cycle it is offered (``tap_owner_takes_word``).
     - ``enf_ingress_checker``, and ``enf_top_checker`` for
       ``credit_count`` and ``tap_owner_takes_word``
   * - ``enf_ring_router`` for any node number, cover depth 12
     - The node number is constant. The ring input carries whole packets
       (the checker's ``a_in_*`` assertions).
     - Every word leaves exactly one cycle after it entered with its valid,
       kind, source and trailer flags (``hop_sideband``), its data changes
       only in the status words of this node and under the return mask of a
       matched STREAM packet (``hop_data``), nothing leaves in reset
       (``quiet_in_reset``), and the partition receives only words of the
       ring, while the node is available and from a header it accepted
       (``delivery_same_word``, ``bypass_no_delivery``,
       ``delivery_from_header``).
     - ``enf_ring_router_checker``
   * - ``enf_ctrl_stop`` for any node number, cover depth 4
     - The node number is constant.
     - One word leaves for every word in, one cycle later, with its
       requester, operation, node and address (``word_kept``,
       ``fields_kept``), the registers see exactly the accesses to this node
       and the broadcasts (``access_at_hit``), the response and error are set
       only there and are never cleared (``response_at_hit``,
       ``hit_responds``, ``response_kept``, ``error_at_hit``,
       ``error_kept``, ``error_joined``), and the data changes only for a
       read, to the register value (``data_kept``, ``read_data``).
     - ``enf_ctrl_stop_checker``
   * - ``enf_sched`` at ``NODE_COUNT`` 4, proved by k-induction at depth 2,
       cover depth 12
     - None. Requests, cap and hold change freely in every cycle.
     - A new grant leaves the lanes in use within the cap of the cycle in
       which it was given, a cap of 0 counting as 1 (``within_cap``). A node
       that requests without a grant is waiting, and the lanes it needs are
       its own clipped request plus those of every waiting node from the
       pointer up to it in ring order, because the scheduler never skips the
       node it looks at. The bound follows from that order. In a cycle with
       the hold low and those lanes free, the first waiting node at or after
       the pointer is granted and the pointer moves past it, so each grant to
       another node brings the pointer at least one node closer, from at most
       three nodes away. A waiting node is therefore passed over at most
       three times (``passed_bound``) and is granted by the fourth cycle in
       which its lanes are free, the grant showing in the next cycle
       (``grant_within_bound``). The induction rests on the step lemmas
       ``passed_approach`` and ``wait_passed``, on the lane register being
       the sum of the grants (``lanes_register``, ``lanes_status``) and on
       the pointer staying below ``NODE_COUNT`` (``pointer_range``).
     - ``enf_sched_checker``, where the bound is ``NODE_COUNT``-1 passes and
       ``NODE_COUNT`` free cycles
   * - ``enf_fifo_async`` at ``DEPTH`` 4 and ``WIDTH`` 2 as the TAP bridge
       uses it, cover depth 40 global steps
     - The two clocks are free inputs, sampled on a global step (sby
       ``multiclock on``), so either may have any number of edges between
       two edges of the other, including none and the same step. The read
       side takes the core reset, the write side the same reset through its
       own synchronizer. The watched position is constant.
     - No word is written while the FIFO holds four (``write_not_full``,
       ``level_range``), the write count never shows fewer words than are
       held (``write_count_safe``), no word is offered while none is held
       (``read_not_empty``), the word offered at any watched position of the
       stream is the word written there, so none is lost, duplicated or
       reordered (``pop_order``), a written word is offered by the third read
       edge after the write (``shown_in_time``), and both sides are closed
       in reset (``closed_in_reset``).
     - ``enf_fifo_async_checker``, where ``pop_order`` is ``word_order`` and
       ``closed_in_reset`` is ``write_closed_in_reset`` and
       ``read_closed_in_reset``
   * - ``enf_ingress``, ``enf_egress``, ``enf_axis_in`` and ``enf_axis_out``
       connected as in ``enf_top``, 96 credits, the ring as ``RING_DELAY``
       register stages. One stage at ``NODE_COUNT`` 8 with ``abc pdr``, and
       by k-induction at depth 2 two, eight and 64 stages at the same
       ``NODE_COUNT``, eight stages also with the sink bound at
       ``SINK_WAIT`` 2. Cover depth 16 at one stage, 22 at eight stages with
       the sink bound
     - Every hop keeps each word with its valid, kind, source and header,
       and may replace the data of a payload word, as the hop properties of
       ``enf_ring_router`` allow. The ingress leaves reset four edges after
       the egress, as in ``enf_top``. For the return bound only, the sink
       holds a word offered on ``axis_out`` back for at most ``SINK_WAIT``
       consecutive cycles.
     - With D for ``RING_DELAY`` and W for ``SINK_WAIT``, a word reaches the
       egress FIFO exactly when a credit was spent for it D+4 cycles earlier,
       through the frame and check registers, the ring, the return filter and
       the egress register, and at no other time (``push_at_spend``). The
       FIFO takes every word offered (``never_full``). The credits at the
       ingress plus the spends on their way, the words in the FIFO and output
       register and the credit pulse stay 96 (``credit_loop``). One credit returns for each
       word the sink takes (``credit_per_word``), and the output register is
       refilled in every cycle in which the sink is ready and the FIFO holds
       a word (``port_refilled``). With the sink bound, any one credit spent
       in cycle s, while A words spent before it are not yet taken by the
       sink, returns its pulse by cycle s+D+6+(A+1)(W+1)
       (``credit_return``), and A is at most 95 (``return_bound``).

       The induction rests on these lemmas. Each word between the frame
       register and the FIFO carries a spend exactly when the return filter
       will pass it as an AXI4-Stream word, judged from the header ahead of
       it (``frame_spent``, ``check_spent``, ``ring_spent``,
       ``filter_spent``). A packet in the frame stage has the source of the
       owner and the return flag of the context ahead of it
       (``frame_owner``, ``frame_context``). The credit count stays in range
       and its spend register is the first stage of the line
       (``credit_range``, ``spend_registered``), the FIFO is ready exactly
       below 96 words (``fifo_ready``), and the ingress reset follows its
       synchronizer (``reset_release``, ``reset_order``). The watched credit
       keeps its place in the line, the count of words ahead of it and the
       cycles it may still take (``watch_line``, ``watch_held``,
       ``watch_budget``, ``watch_pulse``, ``watch_age``, ``sink_wait``).
     - ``enf_top_checker`` for ``push_at_spend`` and ``credit_loop`` at the
       ring latency of ``NODE_COUNT`` cycles, ``enf_axis_out_checker`` for
       ``never_full``, ``credit_per_word`` and ``port_refilled``.
       ``credit_return``, ``return_bound`` and the lemmas have no concurrent
       assertion. ``a_credits_return`` of ``enf_top_checker`` checks the
       bound at steady sink ready.
   * - ``enf_fuse`` with the BIRA at ``NODE_COUNT`` 64 (task ``prove``)
       and 8 (task ``prove_small``), proved by k-induction at depth 2, the
       analyze record buffer replaced by free read data, cover depth 16 at
       ``NODE_COUNT`` 64
     - None. Commands, control-ring answers, the scheduler, the pulse width
       and the answers of the eFuse macro are free.
     - The fuse controller takes every read of the fuse load in the cycle in
       which the load issues it (``read_never_waits``). Outside a burn only
       the load reads, with no read of its own in flight or in the cycle of
       the answer, and a burn leaves the controller idle before the walk
       after it starts. The induction rests on these lemmas: the walk runs
       only in the distributor's load and merge states (``walk_in_load``),
       the burn only in its program state (``burn_in_program``), whose end
       it signals while idle (``burn_done_in_program``,
       ``burn_done_idle``), the controller waits on a read exactly when the
       walk or the burn waits on one (``read_in_flight``), and it is in a
       pulse or its recovery exactly when the burn waits on a pulse
       (``pulse_in_flight``).
     - ``enf_repair_dist_load_checker``; ``walk_in_load`` and
       ``burn_done_in_program`` in ``enf_repair_dist_checker``, and
       ``burn_done_idle`` as ``done_idle`` in
       ``enf_repair_dist_burn_checker``. ``burn_in_program``,
       ``read_in_flight`` and ``pulse_in_flight`` relate the states of two
       units and have no concurrent assertion.
   * - ``enf_repair_dist_load`` with ``enf_fuse_ctrl``, checked to a depth of
       13 cycles (tasks ``reads`` and ``reads_cover``), cover depth 10
     - The distributor starts a walk only while the loader is idle. The
       parser's flow control and end flags and the answers of the eFuse macro
       are free, so the loader must need every word it reads whatever the
       parser reports.
     - Every read of a walk is the next header while the walk goes on, or the
       next record word of a block with its done bit whose words received so
       far leave the next slot mask unknown (``read_needed``). No word is
       therefore read behind a zero slot mask or the end of a block, after a
       zero or bad header, after the one block of the walk behind a burn, or
       past word 255. The reference (``enf_fuse_walk_monitor``) follows the
       masks at absolute stream positions in the last two words received.
       After a record with bad parity the specification lets the loader read
       up to two further words of its block. The rule holds those reads to
       the masks as well and does not bound their number. The solver time
       grows about threefold with every cycle past ten, so the check is
       bounded. 13 cycles hold a walk start, a header and ten record words at
       the shortest answer of the free macro.
     - ``enf_repair_dist_load_checker``

The fuse-load proof runs at the node counts of the default and the small
build. The build without the BIRA has no burn and is not proved.

The ring as a whole is not proved. Its latency of k+3 cycles to node k and the
absence of lost or duplicated packets follow from the hop properties and are
measured by the per-hop monitors and ``top_latency``. That a matched node that
stays available receives every word of its packet is not proved.

The credit loop is proved at one, two, eight and 64 ring stages, eight and 64
being the ring latencies of the small and the default build. At two and four
stages ``abc pdr`` took 87 s and 448 s without the lemmas, so the longer rings
are proved by k-induction on the lemmas of the table. The return bound is
proved at eight stages only, because at 64 the k-induction had not finished
after ten minutes.

The return bound is derived as follows, with N for the ring latency
(``NODE_COUNT`` in ``enf_top``, ``RING_DELAY`` in the harness) and W for the
longest run of cycles in which the sink holds an offered word back. A word
that transfers into the ingress at edge t spends its credit in the cycle
before that edge, and it is offered on ``axis_out`` in cycle t+N+5 when the
egress FIFO holds no earlier word (specification, section Latency). Its
credit pulse comes in the cycle after it transfers on ``axis_out``
(specification, section Egress). The ingress spends only a credit that it
holds, so at most 95 earlier words are on their way or held at the port. The
port offers the next held word in the cycle after each transfer
(``port_refilled``), and the sink takes every offered word within W+1 cycles.
A credit spent in cycle s with A earlier words outstanding therefore returns
by cycle s+N+6+(A+1)(W+1), and by s+N+6+96(W+1) in any case, which is 302
cycles at N 8 and W 2. With W 0 the pulse comes by s+N+102 and the counter
holds the credit one cycle later, the N+103 cycles that
``a_credits_return`` of ``enf_top_checker`` checks in simulation after the
last spend. ``make formal`` proves the bound at N 8 and W 2 only. It passed
by hand at W 0 and 5 as well. No trace that reaches the bound was searched
for, and the cover tasks do not fill the FIFO, because that takes more than 96
cycles. The return bound fails, while the five loop properties still hold, on
a copy of ``enf_axis_out`` whose output register loads only in a cycle with
``axis_out_tready`` high. A sink that waits for ``axis_out_tvalid`` before it
raises ``axis_out_tready`` then never receives the word.

The TAP bridge FIFO is proved at four words, not at its shipped eight. Its
synchronizers are taken to capture the settled value of a pointer, so a
capture in the middle of a change is not modelled and the one-bit Gray steps
are checked in simulation only (``write_gray_one_bit``,
``read_gray_one_bit``). The scan host, the MBIST engine, the BIRA, the fuse
distributor and the register block are not proved. The scheduler is proved at
four nodes only, and a waiting node whose lanes stay taken by other sessions
waits without bound, as the specification allows.

Gate-level checks
=================

``make gates`` checks the synthesized netlist of the top and runs outside CI.
The top is synthesized flattened, with its node, at ``NODE_COUNT`` = 1, the
smallest ring that the specification allows and all that ``top_unicast``
needs. The synthesis step of the OpenROAD flow for ASAP7 is run from
``syn/config.mk`` with ``SYN_NODE_COUNT`` set, which passes the ring size
through ``VERILOG_TOP_PARAMS`` and drops the black box of ``make synth``, so
the netlist is the one that the flow would lay out. The step fails when the
flow stops, when the netlist still holds an ``enf_node`` module or cell, or
when an array above 4,096 bits is built from flops.

``make gates-test`` runs ``top_unicast`` on the netlist with the top-level
testbench and the reference model of the RTL runs, from
``dv/tests/gates.txt``. Verilator does not take the user-defined primitives
of the PDK's cell models, so Yosys reads the Liberty files of the flow's
libraries, flattens the netlist into the cell functions that they give and
writes one module. The two register-file macros are simulated by the
project's macro model. A wrapper (``dv/gates/enf_top_wrapper.sv``) gives the
netlist the parameters of ``enf_top``, so that ``tb_top`` instantiates it
unchanged, and stops the run if they differ from those of the synthesis.
Flops start from random values, as in the RTL runs.

The bound checkers are left out of this image, because the modules that they
bind to no longer exist in the netlist. The hop monitors are placed by the
wrapper instead of being bound to the node. Their ring words and core reset
are rebuilt from the flops that synthesis names after the ingress output
register, the router hop register and the core reset synchronizer
(``dv/gates/enf_gates_ring.py``), and the build fails if any of those flops
is missing. The testbench's force of the node enable vector has nothing to
act on in the netlist, so a test that disables a node fails there at once.
``top_unicast`` disables none. On a scratch copy of the netlist with an
inverter after the flop of bit 5 of the router hop register, the test failed
with 108 failed testbench checks and 102 mismatching words in all 7 returned
packets.

``make gates-reset`` starts the same netlist from unknown values in Icarus
Verilog with the platform's cell models (``*RVT*.v`` and ``empty.v`` of
``verilog/stdcell``, specify blocks off). The testbench
(``dv/gates/tb_gates_reset.sv``) holds every input idle, powers the
partition, reports no memory present, holds ``rst_n`` and ``trst_n`` low for
four ``tck`` periods (about 31 ``clk`` cycles) and releases both at a falling
``clk`` edge. No cycle after the release is allowed for settling: at every
falling ``clk`` edge of the following 200 cycles, every control output bit
must be 0 or 1, and the run fails with a list of each bit that is not and
the first cycle in which it was seen. The data outputs (``tdo``, the data
buses, ``scan_si``, the memory addresses and write data, the spare addresses,
``fuse_addr`` and ``fuse_bit``) are counted but do not fail the check. On a
scratch copy of the netlist in which the flop of ``tp_out_valid`` had no
reset and held its own value, the check failed and listed that bit alone.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Control output
     - Bits at one node
   * - ``tdo_en``, ``tp_out_valid``, ``axis_in_tready``, ``axis_out_tvalid``,
       ``axis_out_tlast``, ``apb_pready``, ``apb_pslverr``, ``irq``,
       ``fuse_read_en``, ``fuse_program_en``
     - 10
   * - ``scan_en``, ``cg_en``
     - 2
   * - ``rd_en`` and ``wr_en`` of every ``mem_req``
     - 64
   * - The four spare enables of every ``mem_repair``
     - 128

The last runs were made on two cores of a shared machine, on RTL from before
the head and tail units moved into ``enf_head`` and before the node was split
into its always-on part, isolation and partition. They have not been repeated
since, so the flop paths that ``dv/gates/enf_gates_ring.py`` takes from the
present hierarchy, with the router under ``enf_node_aon``, have not yet been
tried on a netlist. Those runs gave:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Ring size
     - ``NODE_COUNT`` = 1
   * - Cells
     - 174,951, of which 20,512 are flops, and two register-file macros
   * - Area
     - 23,278.6 um2
   * - Synthesis
     - 22.6 minutes, 1.2 GB
   * - ``top_unicast`` on the netlist
     - Passed in 248 cycles, with 225 testbench checks, 218 hop words
       checked, 7 returned packets and 104 output words matched by the
       scoreboard (2 seconds)
   * - Verilator image
     - 18 to 22 minutes in Verilator (7 GB, one thread) and 12 minutes of
       C++ at ``-O0`` on one job
   * - Reset from unknown values
     - 204 control output bits known in each of 200 cycles, and no data
       output bit unknown (4 minutes)

Coverage
========

``make coverage`` measures line and branch coverage of the shipped RTL and
checks the cover properties of the bound checkers. The counters come from
``make test COVERAGE=1``, which builds every image of the suite with
``--coverage-line --coverage-user``, the node libraries included, in
``build/coverage`` and runs every test of ``dv/tests/suite.txt`` there with
its own plusargs. Each test writes its counters to a file of its own
(``+verilator+coverage+file+``), and the images of a plain ``make test`` in
``build/sim`` are not touched. Once every test has ended, the closing line of
the run is written to a stamp beside the files.

``make coverage`` reports on these files when the stamp is newer than every
source of the images and the suite. Otherwise it runs ``make test
COVERAGE=1`` first, or fails when ``COVERAGE_RUN=0`` is given, as in CI. It
also fails when the closing line shows a failed test.

``dv/coverage/report.py`` checks that every test wrote a file of the expected
form, merges the files with ``verilator_coverage --write`` and reads the
merged file. It counts the files ``rtl/*.sv``, which leaves out the checkers
and the memory macro model, over every instance in every image. The default
build at 64 nodes, the three reduced builds and ``top_small`` therefore add
up, and a unit testbench counts for the RTL inside it. A line is covered when
a point that spans it was reached. Every point of Verilator's line coverage
other than a block is a branch: both outcomes of an ``if``, with or without an
``else``, every ``case`` item, and both arms of a conditional operator in
procedural code. A branch is covered when it was taken in any instance.

The target fails when lines or branches fall below 90 %, when a cover
property is never hit, or when a coverage file is missing or cannot be read.
A test listed as a known failure stops before it writes its file, so its
counters are left out and the report says so. The report prints every line
and branch that is neither covered nor excluded, and writes these lists and
the hit count of every cover property to ``build/coverage/report``.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds every exclusion as a file, a line or a
range of lines, and its reason. A line is excluded only when no shipped build
can reach it or when it serves a test build only. The report fails when an
excluded line or branch is covered and when an exclusion matches no coverage
point, so the list has to follow the RTL.

The same file can list cover properties that no test hits yet, each with its
reason and as a known issue in the README. None is listed in this release.
The report prints a listed property as not hit and does not fail on it, and
fails when a listed property is hit or is no cover property of the checkers,
so the list has to follow the tests.

Node library
------------

The glue that Verilator 5.052 writes for ``--lib-create`` deletes the node
model in its final call, before the testbench writes the counters that the
model holds. Coverage builds remove that delete from the generated glue and
leave the model to the end of the process. The build fails when the glue does
not hold exactly one such delete, or still holds it afterwards.

Figures
-------

The report ends with one line of figures: the share of lines and of branches
covered, the cover properties hit and those listed as not hit, and the count
of excluded lines. ``.ci/run`` repeats that line as its last. The figures of
the last recorded run are given in the README with ``make coverage``.

Cover properties
----------------

Every cover property is a labelled ``cover property`` in a bound checker and
counts as hit when any instance in any image hits it. The plan items are
those of section Cover points and tests and of the design review, where R1 to
R10 are the findings of the first review and cases 1 to 6 those of the second.
R10 concerns the CI time and has no cover property. The report fails on a
cover property that this table does not name, and on a row whose property no
checker declares.

.. list-table::
   :header-rows: 1
   :widths: 24 22 32 22

   * - Checker
     - Cover property
     - Condition
     - Plan item
   * - ``enf_ring_router_checker``
     - ``c_header_at_last_node``
     - A header reaches node 63.
     - Target 1
   * - ``enf_ring_router_checker``
     - ``c_owned_status_word``
     - A node writes a STATUS word that it owns.
     - Invariant: no packet lost or duplicated, hop latency fixed
   * - ``enf_scan_host_checker``
     - ``c_shift_of_several_words``
     - A shift completes on its second or later shift-data word.
     - Invariant: a node consumes exactly its slice
   * - ``enf_scan_host_checker``
     - ``c_width8_div8``
     - A shift completes with an 8-bit slice at ``div`` 8.
     - Invariant: a node consumes exactly its slice, R9
   * - ``enf_bira_checker``
     - ``c_repairable``
     - A BIRA reports a memory with fails as repairable.
     - Invariant: a repairable BIRA result, target 3
   * - ``enf_bira_checker``
     - ``c_unrepairable``
     - A BIRA reports a memory as unrepairable.
     - Corner case: unrepairable memory
   * - ``enf_node_cfg_checker``
     - ``c_stream_after_cfg``
     - A STREAM header reaches the node in the cycle after a good CFG trailer.
     - Corner case: slice reconfigured between back-to-back packets
   * - ``enf_ring_router_checker``
     - ``c_power_off_in_packet``
     - The synchronized power falls while a packet passes the node.
     - Corner case: tile powers off while a packet passes, review case 6
   * - ``enf_bira_checker``
     - ``c_fail_on_repaired_row``
     - A fail arrives on a row that an applied slot repairs.
     - Corner case: later insertion fails on a repaired row
   * - ``enf_repair_regs_checker``
     - ``c_unrepairable_set``
     - An unrepairable flag is set.
     - Corner case: unrepairable memory, review case 5
   * - ``enf_ingress_checker``
     - ``c_tap_axis_same_cycle``
     - The TAP bridge and the AXI4-Stream port both offer a word while no port owns the ring.
     - Corner case: TAP and AXI4-Stream request in one cycle
   * - ``enf_repair_dist_load_checker``
     - ``c_load_finish``
     - A fuse load ends.
     - Target 4
   * - ``enf_repair_dist_load_checker``
     - ``c_back_to_back``
     - A fuse read is issued as the previous one returns.
     - Target 4
   * - ``enf_ingress_errors_checker``
     - ``c_header_error``
     - The header error counter counts.
     - Ingress error codes
   * - ``enf_ingress_errors_checker``
     - ``c_crc_error``
     - The CRC error counter counts.
     - Ingress error codes
   * - ``enf_ingress_errors_checker``
     - ``c_truncation``
     - The truncation counter counts.
     - Ingress error codes
   * - ``enf_ingress_errors_checker``
     - ``c_ownership_error``
     - The ownership error counter counts.
     - Ingress error codes
   * - ``enf_ingress_errors_checker``
     - ``c_framing_error``
     - The framing error counter counts.
     - Ingress error codes
   * - ``enf_egress_checker``
     - ``c_tp_good_trailer``
     - A packet leaves the test port with a good trailer.
     - Ingress error codes
   * - ``enf_egress_checker``
     - ``c_tp_bad_trailer``
     - A packet leaves the test port with a bad trailer.
     - Ingress error codes
   * - ``enf_ring_router_checker``
     - ``c_header_powered_off``
     - A header passes a powered-off node.
     - Bypass by power and by enable
   * - ``enf_ring_router_checker``
     - ``c_header_disabled``
     - A header passes a powered but disabled node.
     - Bypass by power and by enable
   * - ``enf_ring_router_checker``
     - ``c_header_at_power_on``
     - A header reaches a node within five edges of its synchronized power-on.
     - Bypass by power and by enable, access after power-on
   * - ``enf_node_iso_checker``
     - ``c_clamp_reopened_active``
     - The isolation opens again after a power-off and then passes a partition output that is not zero.
     - Partition access in each cycle after power-on
   * - ``enf_top_checker``
     - ``c_tp_word_first_cycle``
     - The test port offers a word at the first edge at which the ingress samples after a core reset (edge 7).
     - Core reset, access in the first cycle
   * - ``enf_top_checker``
     - ``c_axis_transfer_first_cycle``
     - An AXI4-Stream word transfers at edge 7 after a core reset.
     - Core reset, access in the first cycle
   * - ``enf_top_checker``
     - ``c_apb_first_cycle``
     - An APB transfer completes at edge 3 after a core reset.
     - Core reset, access in the first cycle
   * - ``enf_tap_bridge_checker``
     - ``c_word_after_core_reset``
     - The first PACKET word after a core reset, with ``trst_n`` high throughout, enters the FIFO.
     - Core reset, TAP access after it
   * - ``enf_tap_ctrl_checker``
     - ``c_scan_after_trst``
     - Update-IR is reached within 16 TCK edges of a TCK reset.
     - TCK reset, TAP access right after it
   * - ``enf_tap_bridge_checker``
     - ``c_abort``
     - A TCK reset aborts a TAP packet at the ingress.
     - TCK reset under traffic
   * - ``enf_top_checker``
     - ``c_return_of_old_owner``
     - A returned word of one port reaches the ring tail while another port owns the ring.
     - Ownership change with return packets of the old owner, R3
   * - ``enf_egress_checker``
     - ``c_dropped_word``
     - A ring word without the return flag reaches the egress.
     - Ownership change, R3
   * - ``enf_top_checker``
     - ``c_dropped_at_tail``
     - A word without the return flag reaches the ring tail.
     - Ownership change, R3
   * - ``enf_top_checker``
     - ``c_returned_header``
     - A returned header leaves the test port.
     - Random mixed traffic
   * - ``enf_ring_router_checker``
     - ``c_unicast_delivered``
     - A unicast header is delivered to the partition.
     - Configuration and status by unicast, group and broadcast
   * - ``enf_ring_router_checker``
     - ``c_group_delivered``
     - A group header is delivered to the partition.
     - Configuration and status by unicast, group and broadcast
   * - ``enf_ring_router_checker``
     - ``c_broadcast_delivered``
     - A broadcast header is delivered to the partition.
     - Configuration and status by unicast, group and broadcast
   * - ``enf_node_cfg_checker``
     - ``c_commit``
     - ``CFG_COMMIT`` takes the staged words without a CFG trailer in the same cycle.
     - Staged node registers and ``CFG_COMMIT``
   * - ``enf_node_regs_checker``
     - ``c_staged_commit``
     - A ``CFG_COMMIT`` write reaches the node.
     - Staged node registers and ``CFG_COMMIT``
   * - ``enf_response_compare_checker``
     - ``c_sticky_set``
     - A sticky fail bit is set.
     - Compare, sticky bits and fail log
   * - ``enf_fail_log_checker``
     - ``c_log_full``
     - The scan fail log holds 16 entries.
     - Compare, sticky bits and fail log
   * - ``enf_capture_ctrl_checker``
     - ``c_several_pulses``
     - A capture sequence of more than one pulse starts.
     - Compare, sticky bits and fail log (``capture pulses=2``)
   * - ``enf_capture_ctrl_checker``
     - ``c_overrun``
     - A STREAM arrives inside the capture window.
     - Stream inside the capture window
   * - ``enf_ring_router_checker``
     - ``c_return_field``
     - A STREAM word passes a node in return mode with a return field.
     - Return mode, R1
   * - ``enf_node_cfg_checker``
     - ``c_config_refused``
     - A configuration is refused.
     - R1
   * - ``enf_mbist_decode_checker``
     - ``c_accept``
     - An MBIST packet is accepted.
     - MBIST options
   * - ``enf_mbist_decode_checker``
     - ``c_busy_refusal``
     - A good MBIST packet is refused because the node is busy.
     - MBIST refusals
   * - ``enf_mbist_checker``
     - ``c_four_lanes``
     - A node is granted four lanes.
     - MBIST options (``concurrent=4``)
   * - ``enf_mbist_checker``
     - ``c_two_port_access``
     - A two-port memory is read or written.
     - MBIST options
   * - ``enf_mbist_checker``
     - ``c_stop_in_session``
     - A disable or power-off meets a running session.
     - MBIST power, R8
   * - ``enf_bira_checker``
     - ``c_abort``
     - A BIRA is aborted in the middle of a memory.
     - MBIST power
   * - ``enf_mem_fail_log_checker``
     - ``c_overflow_limit``
     - The memory fail log overflow count reaches its limit.
     - MBIST, BIRA and soft repair
   * - ``enf_repair_regs_checker``
     - ``c_soft_repair``
     - Soft repair writes the repair registers.
     - MBIST, BIRA and soft repair, R5
   * - ``enf_repair_regs_checker``
     - ``c_fused_merge``
     - A fuse merge sets a fused bit.
     - R5, review case 4
   * - ``enf_repair_regs_checker``
     - ``c_fused_clear``
     - The fused slots are cleared before a load.
     - Fuse load, commands, analyze and burn
   * - ``enf_result_store_checker``
     - ``c_store_remove``
     - ``STORE_REMOVE`` or a burn removes slots from the result store.
     - Corner case: later insertion, review case 4
   * - ``enf_result_store_checker``
     - ``c_store_clear``
     - REPAIR action 2 clears the result store.
     - Review case 5
   * - ``enf_repair_dist_load_checker``
     - ``c_block_without_done``
     - The loader walks over a block without its done bit.
     - R7
   * - ``enf_repair_dist_load_checker``
     - ``c_cut_header``
     - The loader walks over a header that a reset cut short.
     - R7, core reset in mid-burn
   * - ``enf_repair_dist_load_checker``
     - ``c_bad_header``
     - The loader meets a header with a reserved bit or a bad complement.
     - Fuse load, commands, analyze and burn
   * - ``enf_repair_dist_load_checker``
     - ``c_records_end_early``
     - A zero slot mask or a short tail ends a block's records before its
       last word, so the rest of the block is not read.
     - Fuse array, read rule
   * - ``enf_repair_dist_load_checker``
     - ``c_record_read_at_answer``
     - A record word is read in the cycle in which the previous record word
       arrives.
     - Target 4, pipelined reads
   * - ``enf_repair_dist_burn_checker``
     - ``c_done_bit_pulse``
     - A burn blows the done bit of its block.
     - R7
   * - ``enf_repair_dist_burn_checker``
     - ``c_mismatch``
     - A burn reads back a word that differs from the one programmed.
     - R7
   * - ``enf_cmd_queue_checker``
     - ``c_start_at_done``
     - A queued command starts as the one before it finishes.
     - Repair commands against MBIST sessions, review case 2
   * - ``enf_cmd_queue_checker``
     - ``c_overflow_at_start``
     - A command arrives at a full queue in the cycle in which one starts.
     - Repair commands against MBIST sessions (``top_fuse_overflow``)
   * - ``enf_sched_checker``
     - ``c_grant_clipped``
     - A grant fills the cap.
     - R8
   * - ``enf_sched_checker``
     - ``c_wait_for_cap``
     - A request waits three cycles without a repair hold.
     - R8
   * - ``enf_scan_host_checker``
     - ``c_bad_trailer``
     - A STREAM segment ends with a bad trailer.
     - R2
   * - ``enf_response_compare_checker``
     - ``c_fail_discarded``
     - An invalid pattern ends with pending fails.
     - R2
   * - ``enf_scan_host_checker``
     - ``c_unobserved``
     - The unobserved list gains its first pattern.
     - R6
   * - ``enf_scan_host_list_checker``
     - ``c_count_limit``
     - A pattern list reaches its count limit.
     - R6
   * - ``enf_scan_host_checker``
     - ``c_segment_out_of_sequence``
     - A segment arrives out of sequence.
     - Review case 1
   * - ``enf_scan_host_checker``
     - ``c_results_pending``
     - The node shows ``results_pending``.
     - Review case 3
   * - ``enf_regs_checker``
     - ``c_window_read``
     - A node-window read completes.
     - Registers
   * - ``enf_regs_checker``
     - ``c_window_closed``
     - A node-window access waits for the window.
     - Registers
   * - ``enf_regs_checker``
     - ``c_window_error``
     - A node-window access ends with ``apb_pslverr``.
     - Registers
   * - ``enf_regs_irq_checker``
     - ``c_irq``
     - The ``irq`` pin is asserted.
     - Registers
   * - ``enf_ctrl_master_checker``
     - ``c_meet``
     - The fuse side and the register block request the control ring in one cycle.
     - Registers
   * - ``enf_ctrl_master_checker``
     - ``c_back_to_back``
     - Control-ring words leave in consecutive cycles.
     - Registers
   * - ``enf_node_regs_checker``
     - ``c_partition_register_off``
     - A partition register of a powered-off node is accessed.
     - Registers
   * - ``enf_node_regs_checker``
     - ``c_always_on_write_off``
     - An always-on register of a powered-off node is written.
     - Registers
   * - ``enf_axis_in_checker``
     - ``c_transfer``
     - An AXI4-Stream input word transfers.
     - TAP bridge and AXI4-Stream port
   * - ``enf_axis_in_checker``
     - ``c_wait``
     - An AXI4-Stream input word waits for ``axis_in_tready``.
     - TAP bridge and AXI4-Stream port, R4
   * - ``enf_axis_out_checker``
     - ``c_full_store``
     - The egress FIFO holds 96 words.
     - R4
   * - ``enf_axis_out_checker``
     - ``c_backpressure``
     - The sink holds off an output word.
     - R4
   * - ``enf_top_checker``
     - ``c_credit_empty``
     - The ingress has no AXI4-Stream credit left.
     - R4
   * - ``enf_egress_checker``
     - ``c_axis_last``
     - A packet ends on ``axis_out``.
     - TAP bridge and AXI4-Stream port
   * - ``enf_ingress_checker``
     - ``c_lock_to_port``
     - The ownership lock holds its port as owner.
     - TAP bridge and AXI4-Stream port
   * - ``enf_tap_bridge_checker``
     - ``c_word_waits``
     - A TAP word waits for the ingress.
     - TAP bridge and AXI4-Stream port
   * - ``enf_tap_ctrl_checker``
     - ``c_update_ir``
     - The TAP controller reaches Update-IR.
     - TAP bridge and AXI4-Stream port

Runs of this release
====================

Continuous integration
----------------------

``.ci/run`` runs the checks of every landing and of the release. It starts
one make with a job slot for each core and runs the six stages below as its
sub-makes, so that their builds, tests, proofs and mutant rows share those
slots. Verilator takes half the cores, but at least one thread and at most
four, for one slot. Before the stages, ``.ci/run`` checks that Verilator,
``verilator_coverage``, slang, Yosys, SymbiYosys, eqy, Python 3, make and g++
are on the path and fails without running anything when one is missing. It
installs the zlib headers and ``python3-venv`` when they are absent. A stage
that fails or never ends fails the run.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Stage
     - Command
     - Content
   * - lint
     - ``make lint``
     - Verilator ``-Wall`` and slang ``-Werror`` on the four shipped builds.
       Verilator reads the default build through elaboration at 64 nodes and
       makes every check on it at eight nodes. ``lint-header`` compares
       ``include/enf_regs.h`` with the register tables of Enif-PSN interface
       specification, and ``lint-review`` checks the names in the design
       review tables against the test lists and the formal sets.
   * - elab
     - ``make elab``
     - Yosys reads each shipped build, the default one at eight nodes, and
       fails on a latch, a combinational loop, or an undriven or multiply
       driven net.
   * - test
     - ``make test COVERAGE=1``
     - Every test of ``dv/tests/suite.txt`` once, on the images built with
       coverage, with a limit of 3,600 s for each test.
   * - formal
     - ``make formal``
     - Every task of the nine property sets in ``dv/formal``, with a limit
       of 1,200 s for each task.
   * - mutants
     - ``make mutants``
     - Every row of ``dv/mutants/mutants.tsv`` against the test that the row
       names.
   * - coverage
     - ``make coverage COVERAGE_RUN=0``
     - The report on the coverage files of the test stage, once that stage
       has ended.

The suite runs once in CI, on the coverage images, and no image without
coverage is built for the whole suite. Its time limit is twice that of a
plain run, because the longest 64-node test came close to the plain limit
with coverage on a loaded machine. A test marked ``known`` in the suite is
run and reported, but counts neither as passed nor as failed, and this
release has none. The coverage stage never runs the suite itself, so it fails
when the files of the test stage are missing or older than a source of the
images, or when a test of that run failed.

The mutant stage builds the images of the tests that its rows name in
``build/sim``, without coverage, and runs each of those tests on the
unchanged RTL first. The stage fails when one of them does not pass there.
Each row is then applied to a copy of the RTL, the test's image is rebuilt
from the unchanged one, and the test must fail. A row whose fault survives
fails the stage unless it is waived with its reason, or marked equivalent and
proved so again by eqy.

At its end ``.ci/run`` prints the time and the CPU time of every stage, every
failed test, mutant row, proof and check, the closing line of the suite and
the line of coverage figures.

Outside CI
----------

The following make targets are part of the release but are run by hand,
because their run time does not fit beside the CI stages.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Command
     - Content
     - Reason
   * - ``make targets``
     - Target 2 from ``dv/tests/targets.txt``, with ``top_efficiency`` on the
       default build at 64 nodes and ``top_efficiency_small`` on
       ``top_small``, two at a time and with a limit of four hours for each.
     - The 200 patterns of target 2 run for hours at 64 nodes (see
       Targets).
   * - ``make synth``
     - The full-size default build through the synthesis step of the
       OpenROAD flow for ASAP7, once for ``enf_node`` and once for the top
       with the node as a black box. OpenSTA times the node alone and then
       the top with a port model of the node in every ring position, at the
       slow corner.
     - The run time of synthesis and timing at 64 nodes.
   * - ``make pnr``
     - The layout pieces of ``syn/pnr.sh``, each a module of the design,
       through the flow to its final report at the WC and BC corners. The
       pieces are the head (``enf_head``) and, of the node, the always-on
       part (``enf_node_aon``), the scan group (``enf_node_scan``), the MBIST
       engine (``enf_mbist``), one BIRA lane of four (``enf_bira``) and the
       store group (``enf_node_store``). ``PIECES`` selects some of them by
       name (head, aon, scan, mbist, bira and store).
     - A piece can take hours on four cores.
   * - ``make gates``
     - ``gates-synth`` synthesizes the top flattened at one node,
       ``gates-test`` runs ``top_unicast`` on that netlist in Verilator, and
       ``gates-reset`` starts the netlist from unknown values in Icarus
       Verilog and requires every control output to be known after reset.
     - The run time of the flattened synthesis and of the netlist image.

Each layout piece is first read alone by slang with every warning as an
error. ``syn/pnr_report.sh`` then fails on a missing report or corner, an
unrouted net, a design rule violation, or a failing setup or hold endpoint at
either corner. The isolation of ``enf_node_iso`` and the wiring of
``enf_node`` and ``enf_node_part`` belong to no piece, and the pieces are not
assembled into a node or a ring.

No test other than ``top_unicast`` runs at gate level. The bound checkers
bind to modules that the flattened netlist no longer has, so the netlist
image leaves them out, and the hop monitors stand on flops found by name. A
test that forces the node enable vector fails on the netlist, because the
force has nothing to act on there. The other top-level tests run on eight
nodes or more, which a netlist of one node does not have.

The 64-node ``top_efficiency`` was not run again on the RTL of this release,
and ``top_efficiency_small`` was. ``make synth`` and ``make gates`` were run on
the RTL of this release. Of ``make pnr``, the MBIST and store pieces have not
reached a routed layout, and the README gives the state of each piece.

Printed figures
---------------

Measured figures are kept in the README beside the make target that prints
them.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Figure
     - Printed by
   * - Target 1, ingress to node k and status packet to egress
     - ``make test`` (``top_latency``)
   * - Target 2, payload fraction
     - ``make targets`` (``top_efficiency``, ``top_efficiency_small``)
   * - Target 3, repaired maps
     - ``make test`` (``bira_target3``)
   * - Target 4, load cycles
     - ``make test`` (``fuse_target4``, ``top_fuse_target4``)
   * - AXI4-Stream return rate, words in flight and held words
     - ``make test``, in the logs of ``top_axis_throughput`` and
       ``top_axis_throughput_64``
   * - Tests passed and failed, and the known issues
     - ``make test``
   * - Lines, branches and cover properties
     - ``make coverage``
   * - Mutant verdicts
     - ``make mutants``
   * - Proof results
     - ``make formal``
   * - Cells, area and slack of the full-size build
     - ``make synth``
   * - Cells, area, slack at WC and BC, routed nets and design rule
       violations of each piece
     - ``make pnr``
   * - Cells and area of the one-node netlist, its test and its reset check
     - ``make gates-synth``, ``make gates-test`` and ``make gates-reset``
   * - Time and CPU time of each CI stage
     - ``.ci/run``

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
     - The allocator's invariant check on every result of ``bira_target3``
       and ``bira_exact``, the bound checker of ``bira_smoke`` and
       ``bira_smoke_long``, the model's result stores and repair
       registers in every ``top_mbist_*`` test, and the exhaustive
       allocator's verdict on every memory in every top-level test.
     - in make test
   * - Corner case: slice reconfigured between back-to-back packets
     - ``top_scan_reconfig``, with the CFG trailer in cycle t and the next
       STREAM header in cycle t+1.
     - in make test
   * - Corner case: tile powers off while a packet passes its node
     - ``top_power_cycle_lost``, with power-off inside STREAM packets and
       summary frames, and ``results_lost`` reported and cleared.
     - in make test
   * - Corner case: later insertion fails on a row already repaired
     - ``top_mbist_repair`` soft-repairs a row, makes its spare row fail,
       and checks that the next test takes row slot 1 for the same row and
       that a test after a second soft repair passes. ``top_mbist_bad_spare``
       makes applied spare rows and columns fail with a free slot above, with
       none, and with the only free slot below (set up with
       ``STORE_REMOVE``), covers the line with the other kind or flags the
       memory unrepairable, and retests after a second soft repair.
       ``top_fuse_retest`` does the same through a burn, with the fused slot
       taken by the next test, a second burn and a run-time load.
       ``top_fuse_flow`` burns a second insertion on every node and checks
       that it reuses no fused slot.
     - in make test
   * - Corner case: unrepairable memory, nothing partial burned
     - ``top_mbist_repair`` keeps no pending slot for a memory beyond its
       spares and leaves it out of soft repair. ``fuse_random`` burns node
       states with flagged memories and checks the array against its model.
       ``top_fuse_power`` burns with a flagged memory whose partition was
       power-cycled and with another partition off.
     - in make test
   * - Corner case: TAP and AXI4-Stream request in one cycle
     - ``top_ports_ownership``. Both wait for the release of the ring by the
       test port, the TAP packet reaches node 0 first, and the AXI4-Stream
       header follows after the release time. In ``top_ports_lock`` both wait
       behind a lock to no port, so both request in the cycle in which the
       lock is cleared, and the TAP header must reach node 0 first.
       ``top_ports_random`` meets the case under random traffic and counts it.
     - in make test
   * - Target 1: ingress to node k in k+3 cycles, status within 70 cycles
     - ``top_latency``. Node k is reached in exactly k+3 cycles for every k,
       and the status header leaves the egress after 68 cycles.
     - in make test
   * - Target 2: 95 % payload efficiency
     - ``top_efficiency`` on 64 nodes and ``top_efficiency_small`` on eight
       nodes, which send the same words. Each prints the payload fraction
       and fails below 95 %.
     - in make targets
   * - Target 3: 99 % of repairable maps repaired
     - ``bira_target3`` against the exhaustive allocator.
     - in make test
   * - Target 4: repair load within 4,096 cycles
     - ``fuse_target4`` and ``top_fuse_target4``, full array, 12-cycle
       reads. The load ends 3,568 cycles after reset at 64 nodes.
     - in make test
   * - Ingress error codes
     - ``top_negative_seed1`` and ``top_negative_seed2``, with header errors,
       bad CRC and stall truncation. ``top_axis_route`` adds ownership errors
       and the AXI4-Stream framing errors, and ``top_tap_trst`` the TAP abort.
     - in make test
   * - Bypass by power and by enable, unavailable words in STATUS frames
     - ``top_bypass``. ``top_ports_power`` powers a partition off inside an
       AXI4-Stream packet and on inside a TAP packet, and sends a header that
       reaches a node at edge e+1 and one at edge e+5 of its power-on, which
       must find it unavailable and available. ``top_reset_first_access``
       adds a header at edge e+4, which may find either and is compared with
       the model.
     - in make test
   * - Core reset under traffic, and an access in the first cycle after it
     - ``top_reset_traffic``, ``top_ports_reset`` with traffic on every port
       and an access on each in its first cycle, ``top_fuse_reset`` in the
       middle of the fuse load with an APB read in the first cycle, and
       ``top_fuse_first`` in the middle of burns and of a run-time load with a
       command in the first APB cycle and at the first test-port edge.
       ``top_ports_core_reset_tap`` holds the core in reset while the TAP host
       reads ``TAPSTATUS`` and shifts a PACKET word, which must find no room,
       be ignored and leave the word-dropped bit clear, checks that
       ``axis_in_tready``, ``tp_out`` and ``irq`` stay zero in reset, and
       sends a TAP packet after it. ``top_regs_reset`` starts a node-window
       read and write of node 0 and of the last node in each of the cycles 0
       to 7 after a core reset, one reset each, and checks the cycle of
       ``apb_pready``, ``apb_pslverr`` and the data, and a block-register read
       in cycles 0 and 1. ``top_regs_reset_absent`` does the same for a read
       of an absent node. The APB driver checks the completion cycle of every
       block-register transfer near a reset. ``top_reset_first_access`` drives
       a test-port header at edge 6 after a core reset, which must be ignored,
       and a packet at edge 7, which must return, with a block-register write
       set up at edge 1 that must complete at edge 3 and be taken. After a
       second reset it holds ``axis_in_tvalid`` high from edge 1, which must
       see ``axis_in_tready`` low to edge 6 and transfer at edge 7, and writes
       ``CFG_STAGE0`` of the last node from edge 1, which must complete at
       edge ``NODE_COUNT`` + 10 and be taken. It then shifts a PACKET word
       in a core reset and waits in Pause-DR, and the Update-DR at the third
       ``tck`` edge after the core leaves reset must be ignored and the one at
       the fourth taken.
     - in make test
   * - TCK reset under traffic, and a TAP access right after it
     - ``top_reset_traffic`` asserts ``trst_n`` under test-port traffic, and
       ``top_tap_trst`` in the middle of a TAP packet, followed at once by a
       TAP packet. ``top_ports_trst`` asserts ``trst_n`` while AXI4-Stream
       owns the ring, whose packet must return whole, and while five TAP
       words wait behind the test port, which must never reach the ring. It
       then drives ``tms`` from the first ``tck`` edge after ``trst_n`` in two
       sequences, so that an IR scan right behind them works only if exactly
       the first two edges are held in Test-Logic-Reset, and sends a TAP
       packet at once. ``tap_random`` does the same at the unit.
       ``top_reset_first_access`` starts an IR scan at the second ``tck``
       edge after ``trst_n``, which must be ignored with ``tdo_en`` low in
       every period, and a TAP packet at the third. ``top_tap_abort`` places
       the reset at six phases of ``clk`` with TAP words due at edge e+2 and
       AXI4-Stream or the test port waiting, and ``top_ports_random`` cuts a
       TAP packet with a reset in every round.
     - in make test
   * - Ownership change with return packets of the old owner on the ring
     - ``top_source_routing`` (packets with and without the return flag
       from all three ports), ``top_ports_ownership``, where the test port
       takes over from the TAP bridge and from the AXI4-Stream port, and
       ``top_ports_handover``. There the release time is 1 and then 0, the
       test port takes the ring while an AXI4-Stream reply is still on it and
       AXI4-Stream takes it while a test-port reply is, ten test-port replies
       pass the egress while the AXI4-Stream sink holds 95 words, and
       AXI4-Stream runs at full credit after the stall. Last, the stall limit
       closes an AXI4-Stream packet, whose rest must be discarded through the
       word with ``axis_in_tlast``.
     - in make test
   * - Random mixed traffic
     - ``top_random_seed1`` on the default build, ``top_random_seed2`` and
       ``top_random_seed3`` on ``top_small``, and ``nocompare_random``,
       ``nobira_random`` and ``noaxis_random`` on the reduced builds, all
       through the test port.
     - in make test
   * - Configuration and status by unicast, group and broadcast
     - ``top_unicast``, ``top_group_broadcast``, ``top_cfg_off_reserved``,
       ``nocompare_unicast``, ``nobira_unicast`` and ``noaxis_unicast``.
     - in make test
   * - Configuration through the staged node registers and ``CFG_COMMIT``
     - ``top_cfg_window`` configures the tile cores through the node window
       and streams compare patterns to their group. It commits a refused
       configuration on one tile, which must ignore the patterns without a
       report while the others go on, commits the legal one again, whose
       first unload is then unobserved, and writes ``CFG_COMMIT`` with bit 0
       clear. It then sets up a ``CFG_COMMIT`` write at offsets of -3 to 3
       cycles from a CFG trailer at the last node, where the packet's
       configuration must stay in force up to offset 0 (both commits in one
       cycle) and the staged one from offset 1, and commits after a power
       cycle, which finds the staged words cleared. Pages 0 to 3, the summary
       and controller frames and the staged registers of every node are
       compared with the model after each case. A CAPTURE header sampled one
       edge after the setup edge of a ``CFG_COMMIT`` write, or later, must run
       under the committed configuration, and one sampled earlier must meet
       the old one.
     - in make test
   * - ``CFG_COMMIT`` beside a header and beside a CFG trailer
     - ``node_random``, ``node_long``, ``node_cases`` and ``node_seed11`` print
       how many commits met a header of their edge, were lost to a CFG
       trailer of their cycle or were discarded for one at the next edge.
     - in make test
   * - ``CFG_COMMIT`` that reaches a node in the cycle before a CFG trailer is
       in its hop register, and a STATUS word in the cycle after a commit
     - ``node_command_cycles``, with interrupt bit 4 and the configuration
       read back in each case, and the summary word and page 0 words latched
       in the commit's cycle.
     - in make test
   * - Command error code and count in the cycle of a refusal or a stop, and a
       REPAIR trailer and an ``ACTION`` write in one cycle
     - ``node_command_cycles`` at a node without memories and
       ``node_lane_order`` in a session.
     - in make test
   * - Lanes that start or become free in one cycle
     - ``node_lane_order``, with the order of the memory fail log.
     - in make test
   * - ``CFG_COMMIT`` that reaches a node while a CAPTURE trailer is
       delivered, with the legal configuration in force for the header
     - ``node_commit_in_capture``, which expects one capture pulse under the
       header's configuration.
     - in make test
   * - ``CFG_COMMIT`` that reaches a node one cycle before the first prefix
       word of a STREAM packet, with the legal configuration in force for the
       header
     - ``node_commit_in_stream``, which expects the four shifts of the
       pattern under the header's configuration.
     - in make test
   * - Partition access in each cycle after power-on
     - ``node_power_window``, with the either-answer cycles e+1 to e+3 and the
       fixed answers of cycles e and e+4.
     - in make test
   * - Compare, sticky bits and fail log
     - ``top_scan_compare`` and ``top_scan_example``.
     - in make test
   * - Stream inside the capture window
     - ``top_scan_overrun``.
     - in make test
   * - Configuration committed around a capture sequence
     - ``top_scan_en_commit`` loads buffer chains at one node (width 4, four
       chains, ``div`` 1), sends a CAPTURE and then a CFG with mode 0, a
       refused configuration (one of six refusals) or a legal one, and
       compares ``scan_en`` and ``cg_en`` of every node in every cycle. The
       fixed cases commit at T+7 for S of 40, two pulses and a spacing of 5
       at nodes 0, 4 and 7, behind a held shift, before a second capture
       sequence and after X. Forty random cases on each seed place the
       commit before the sequence (behind a second CAPTURE), inside it,
       between L+S and X, or after X.
     - in make test
   * - Return mode in a build without compare
     - ``nocompare_scan_return``.
     - in make test
   * - Return field of shift 1 in a short capture gap
     - ``top_scan_return_gap`` returns from a tile core with 8 words a shift
       and S of 0 and then 1. It starts the STREAM after each CAPTURE with
       gaps that leave shift 0 held or not, with idle cycles before shift 1
       and with an overrun, and checks that the model returned zeros in
       exactly as many words of shift 1 as the capture timing gives, beside
       the comparison of every returned word.
     - in make test
   * - MBIST options, refusals, power and the example operation
     - ``top_mbist_options`` (backgrounds, address orders, a programmed
       algorithm, MATS+, single- and two-port memories),
       ``top_mbist_refusals`` (every refusal, bad trailers, STREAM and
       CAPTURE ignored in a session), ``top_mbist_power`` (power cycles and a
       disable in a session), ``top_mbist_example`` (the ``mbist`` operation
       of the example configuration on every node, soft repair and a second run),
       ``top_mbist_cap`` (three nodes of four lanes under a cap of eight) and
       ``top_mbist_ignored`` (STREAM and CAPTURE packets ignored in a session
       with good and bad trailers, a first segment ignored and its later
       segment after the session, and an ignored CAPTURE cut by a disable,
       with ``STATUS`` read inside each packet) and
       ``top_mbist_ignored_cut`` (ignored STREAM packets cut by a disable
       and by a power-off before and after the first prefix word, and an
       ignored CAPTURE cut by a power-off). ``top_mbist_power`` also
       disables a node after its last done pulse and compares the node's
       MBIST state with the model in full. ``top_mbist_stop_status`` reads
       ``BIST_STATUS`` every few cycles while a waiting node and two testing
       nodes under a cap of three are stopped by disables and a power-off,
       in the cycles after a stop that frees the lanes of a waiting node
       which is stopped one cycle later (a disable and a power-off in both
       orders), and in the cycles after a grant falls at the end of a session
       and a waiting node takes its lanes. Every read must match the model in
       full.
       ``top_mbist_stop_empty`` disables a node in the counting cycle of a
       session without memories, which records error 7, and one cycle later,
       which records nothing.
       ``top_mbist_stop_quiet`` runs on the 64-node build and stops sessions
       at nodes 40 to 60 before the model has decided their grants, by
       disables after a completed memory and in the cycle before the grant
       and by power-offs in a session and after its end. For 1,200 cycles
       after each stop no ring word is sent, and ``BIST_STATUS`` and the
       node's ``STATUS``, ``IRQ_STATUS``, ``UNREPAIRABLE`` and page 4 and 7
       words are read one after another. Every node register read later than
       the model's settling window of 24 cycles after the stop must match the
       model in full.
     - in make test
   * - MBIST, BIRA and soft repair
     - ``top_mbist_repair`` on the default build and ``nobira_mbist_repair``
       on the build without BIRA.
     - in make test
   * - Fuse load, commands, analyze and burn
     - ``top_fuse_boot``, ``top_fuse_parity``, ``top_fuse_header``,
       ``top_fuse_runtime``, ``top_fuse_queue``, ``top_fuse_reset`` and
       ``top_fuse_burn``. ``top_fuse_stuck`` burns with a bit that will not
       blow, in a record word and in the done bit, and loads past the failed
       blocks at run time and after a core reset. ``top_fuse_header_stuck``
       does the same with a bit of the header word, which leaves a cut header
       of one word, and burns and boots behind it. ``top_fuse_soft`` checks
       ``repair load src=bira`` on every memory, with an unrepairable memory
       left out. ``top_fuse_images`` boots over a preloaded cut header, a
       block without its done bit and a record that runs past its block, then
       loads at run time an empty block, a block that ends at word 255, a
       header that runs past the array, a header with a reserved bit and the
       good header again. ``top_fuse_end`` boots and loads at run time blocks
       whose records end at a zero slot mask (at the start of a word, across
       two words or inside one, with random words behind it) or with fewer
       than 16 bits left, at read latencies of 1, 2, 5 and 12 cycles. It reads
       ``FUSE_STATUS`` every other cycle around the end of each load. The rise
       of ``load_done`` and ``FUSE_LOAD_CYCLES`` must put the end inside the
       model's window and no earlier than the last merge answer, which the
       changes of ``mem_repair`` give, and at that answer when the last eFuse
       answer came four or more cycles before it. ``top_fuse_end_reads`` runs
       the same loads and compares the address of every read with the words
       that the model's walk must and may read, so it fails when a word
       behind the end of a block's records is read, when a due word is not
       read, or when the reads leave address order. ``top_fuse_end_random``
       and the two ``top_fuse_end_random_reads`` rows run 32 random images
       each, at every read latency from 1 to 12, with the first block's
       records ending at every bit of a word, a zero slot mask followed by
       up to 60 words or fewer than 16 bits left, cut headers, blocks without
       the done bit, records of absent nodes, and arrays that end at a zero
       header, at word 255 behind a zero mask, or with records that fill word
       255 to its last bit. ``top_fuse_end_full`` boots at a read latency of
       12 over records that fill the array from words 1, 65 and 161 and checks
       every read address.
     - in make test
   * - Memory test, burn and boot
     - ``top_fuse_flow`` runs two insertions on every node. Each runs March
       C-, an analyze and a burn, a core reset and the boot load, and March
       C- again, which must find no fail. Every slot of the second block must
       be one that was not fused before it, and a memory that gains a second
       row takes row slot 1 beside the fused slot 0. After each boot the
       testbench decodes the array itself and compares every burned slot with
       ``mem_repair``. ``top_fuse_power`` runs an analyze, ``repair load
       src=bira`` and a burn with one partition off, which must skip that
       node and set ``node_error``, and a run-time load, which must not. A
       memory flagged unrepairable has its partition power-cycled first and
       is never burned. The node is then powered again, tested and burned,
       and after a core reset only the flagged memory fails.
     - in make test
   * - Repair commands against MBIST sessions
     - ``top_fuse_session`` queues four commands behind a session that holds
       its grant, overflows the queue with a fifth, and requests a second
       session that must wait until every command has run. The waiting
       session refuses the soft repair and tests its memory with the burned
       slots. ``top_fuse_ctrl_queue`` sends the same four commands, a fifth
       and two undefined words in CTRL packets, and the model's queue runs
       them when the granted session ends. ``top_fuse_overflow`` queues four
       commands behind a session whose grant cycle the model knows, writes
       ``COMMAND`` so that a fifth arrives in the cycle in which the model
       starts the oldest and a sixth two cycles later, and leaves the outcome
       of each to the model. It then sends four CTRL commands and a fifth
       behind a run-time load of a full array while a session waits.
       ``BIST_STATUS`` must be compared in full while the commands hold the
       grants.
     - in make test
   * - Core reset in mid-burn
     - ``top_fuse_cut`` resets the core during five burns, in the analyze
       step, the header pulses, the record words, the done bit and at a
       point drawn from the whole burn, each after a pulse count and a delay
       drawn from the seed. After each it checks the array, the fuse status
       and the repair registers, then runs a memory test, a run-time load, an
       analyze and a burn behind the cut block. ``top_fuse_cut_blow`` runs it
       on another seed with an eFuse model in which a pulse cut by the reset
       blows its bit or not at random. ``top_fuse_first`` cuts three burns and
       a run-time load, and writes an analyze to ``COMMAND`` in the first APB
       cycle after each reset and sends a CTRL command that the test port
       samples at edge 7. Both must wait for the load after reset, so the
       analyze reports the free words behind the block that the reset cut.
     - in make test
   * - Registers
     - ``top_regs`` (block registers, unlisted addresses, interrupts, the
       registers of every node, absent and powered-off nodes, reset values).
       ``top_regs_irq`` raises every block and node interrupt source on an
       enabled and a masked node, reads ``IRQ_STATUS``, ``NODE_IRQ0``,
       ``NODE_IRQ1``, every node's ``IRQ_STATUS`` and the ``irq`` pin, clears
       each source and checks the pin again. Command error bit 7 is raised
       once by refused MBIST packets and once by sessions that a disable stops
       before their memory completes. ``BIST_STATUS`` is read in each of the
       cycles 2 to 5 after an MBIST trailer, which show no request, the
       request and then the grant, while a long session runs and while capped
       nodes wait, and it must then match the model in full. Its MBIST
       sessions move the scheduler pointer by unicast sessions and by a
       broadcast under a cap of four lanes. A CAPTURE inside an MBIST session
       must leave ``stream_error`` clear under a refused configuration and set
       it under a compare configuration in force. ``top_regs_irq_empty`` adds
       a CAPTURE in the cycle after an MBIST packet that tests no memory,
       under a compare configuration. ``top_regs_window`` checks that a read,
       a write and an unmapped read of every node each take ``NODE_COUNT`` + 3
       wait states, reads pages 1 to 15 of every node through ``NODE_PAGE``
       after a fuse load (pages 8 to 11 against the fuse model), reads the
       write-only node registers as zero, writes the read-only ones, and
       writes the always-on and partition registers of a powered-off node.
       ``noaxis_regs`` runs ``top_regs`` on the build without AXI4-Stream.
     - in make test
   * - TAP bridge and AXI4-Stream port
     - ``top_tap_route`` (TAP at 50 MHz to every destination, and at TCK
       periods of 73.31 ns and 31.77 ns, unrelated to the core clock, to
       every destination mode between them), ``top_tap_drop`` (FIFO full
       while the test port owns the ring), ``top_axis_route``,
       ``top_axis_backpressure`` (a sink that stalls longer than the egress
       FIFO covers), ``top_tap_pause`` (TAPSTATUS, BYPASS and IR scans and
       three TAP packets whose every word passes Pause-DR and Exit2-DR, inside
       the shift or after it, with ``tdo_en`` checked in every period),
       ``top_tap_status`` (TAPSTATUS after every word of a fill to full and
       a dropped ninth word, and in drains of 2 to 8 words that a cleared
       ownership lock starts so that a chosen number of words transfer before
       edge c-2 of the read, at TCK periods of 20 ns, 31.77 ns and 73.31 ns
       at random phases and at 20.832 ns with its rising edges on rising and
       on falling ``clk`` edges, where every level from 0 to 8, five reads
       inside a drain and a transfer on edge c-2 must be seen),
       ``top_tap_bad`` (TAP packets of one to three words with a bad header
       among good packets, with TAPSTATUS read inside a discard or up to 40
       ``tck`` periods after it at TCK periods of 20 ns, 31.77 ns and
       73.31 ns, then held by the ownership lock with a read after every word
       and drained around a read with the bad packet first, between two good
       packets or last, and two Update-DR edges of open outcome, one at the
       fourth ``tck`` edge from the rise of ``rst_n`` with the first edge
       before ``clk`` edge 2 and one of a ninth word whose edge u-2 meets the
       first transfer of a drain, each of which the next read must decide),
       ``top_tap_stall`` (TAP packets cut at the stall limit after one to
       eleven of their twelve words, whose rest is discarded through the word
       with last set, with TAPSTATUS read inside the discarded rest, and a
       rest that comes after a second stall limit and is taken from a new
       header), ``top_tap_wait`` (TAP packets of one and three words with a
       bad header that wait in the FIFO behind a test-port packet, an
       AXI4-Stream packet and a lock to AXI4-Stream, with a good packet
       behind them, and TAPSTATUS read while they wait and after them),
       ``top_axis_throughput``, ``top_ports_lock`` (the ownership lock to
       each port and to none, and a lock moved away from an owner in
       mid-packet) and ``noaxis_ports`` (the build without the
       port, whose AXI4-Stream outputs must stay zero while TAP packets go to
       every destination).
     - in make test
   * - Timing of the ownership settings, the TAP bridge words and the
       credits, words refused by the lock, gaps in discarded packets and
       frame words that meet a dropped word
     - ``top_ports_random`` on four seeds at eight nodes and one at 64, with
       the counts of the cases each rule decided.
     - in make test
   * - Register header
     - ``dv/enf_regs_check.py`` reads the register tables of Enif-PSN
       interface specification and compares the addresses, field positions
       and widths, reset values and codes of ``include/enf_regs.h`` with them
       (263 values).
     - in make lint
   * - Unit testbenches
     - ``enf_sync``, ``enf_reset_sync``, ``enf_ram_1r1w``, ``enf_fifo_sync``,
       ingress, node, egress and scan host, each with a random and a long run.
       The scan-host testbench also commits mode 0 or a refused configuration
       at points inside and after a capture window, with and without a held
       shift and behind two queued windows, and checks ``scan_en`` and
       ``cg_en`` in every cycle against its reference and against levels typed
       from the table of section Capture (``scan_host_capture_reconfigure``).
     - in make test
   * - Reference model
     - ``model_selftest``.
     - in make test
   * - Order, ownership, progress and the router hop, proved
     - Nine property sets on the synchronous FIFO, the repair command
       queue, the ingress ownership and credits, the ring router, the
       control-ring stop, the test scheduler, the TAP bridge FIFO, the
       egress credit loop and the reads of the fuse load (see Formal
       proofs).
     - in make formal

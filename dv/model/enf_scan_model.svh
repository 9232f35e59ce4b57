typedef class enf_model_world;

// chain models behind scan_si and scan_so, numbered as the testbench numbers them
typedef enum int {
  CHAIN_BUFFER    = 0,
  CHAIN_TILE_CORE = 1,
  CHAIN_PART_CORE = 2
} enf_chain_kind_e;

typedef enum int {
  SCAN_EVENT_SHIFT,
  SCAN_EVENT_CAPTURE,
  SCAN_EVENT_ANY_SHIFTS
} enf_scan_event_e;

// what the node must show at scan_si, scan_en and cg_en, in order
typedef struct {
  enf_scan_event_e kind;
  longint          number;
  logic [63:0]     vector;
  longint          earliest;
  longint          latest;
  longint          start;
  longint          trailer;
  int              settle;
  int              pulses;
  int              spacing;
} enf_scan_event_t;

// a capture sequence at the chain interface, and the first cycle of a partition reset cutting it
typedef struct {
  longint start;
  longint quiet_end;
  longint cut;
  int     settle;
  int     pulses;
  int     spacing;
} enf_scan_span_t;

localparam int DefaultChainLength = 16;
localparam int ResultSettleCycles = 33;

function automatic logic [63:0] chain_mask_of(input int chain_count);
  return (chain_count >= 64) ? '1 : ((64'd1 << chain_count) - 64'd1);
endfunction

// capture of an indexed-buffer chain model, position 0 at the scan output
function automatic logic [63:0] buffer_capture_salt(input int position);
  return {32'(position) * 32'h9E37_79B9, 32'(position) ^ 32'h5A5A_0F0F};
endfunction

// expected responses of a gate-level test core, from the kyupy pattern file
class enf_core_patterns;
  string name;
  int chains;
  int length;
  int count;
  int pulses;
  string fault_net;
  int fault_value;
  logic [63:0] loads[][];
  logic [63:0] good[][][];
  logic [63:0] faulty[][][];

  function bit read(input string path);
    int fd;
    int status;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    status = $fgets(line, fd);
    status = $fscanf(
        fd,
        "core %s chains %d length %d patterns %d pulses %d\n",
        name,
        chains,
        length,
        count,
        pulses
    );
    if (status != 5) return 1'b0;
    status = $fscanf(fd, "fault %s %d\n", fault_net, fault_value);
    if (status != 2) return 1'b0;
    loads  = new[count];
    good   = new[count];
    faulty = new[count];
    for (int pattern = 0; pattern < count; pattern++) begin
      int index;
      status = $fscanf(fd, "%d", index);
      if (status != 1 || index != pattern) return 1'b0;
      loads[pattern]  = new[length];
      good[pattern]   = new[pulses];
      faulty[pattern] = new[pulses];
      foreach (loads[pattern][q]) status = $fscanf(fd, "%h", loads[pattern][q]);
      for (int pulse = 0; pulse < pulses; pulse++) begin
        good[pattern][pulse] = new[length];
        foreach (good[pattern][pulse][q]) status = $fscanf(fd, "%h", good[pattern][pulse][q]);
      end
      for (int pulse = 0; pulse < pulses; pulse++) begin
        faulty[pattern][pulse] = new[length];
        foreach (faulty[pattern][pulse][q]) status = $fscanf(fd, "%h", faulty[pattern][pulse][q]);
      end
      if (status != 1) return 1'b0;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function logic [63:0] mask();
    return chain_mask_of(chains);
  endfunction

  function int find(input logic [63:0] slots[$]);
    for (int pattern = 0; pattern < count; pattern++) begin
      bit same = 1'b1;
      for (int q = 0; q < length && same; q++) same = loads[pattern][q] == slots[q];
      if (same) return pattern;
    end
    return -1;
  endfunction
endclass

// test-chosen chain models of every node, shared by every candidate world
class enf_scan_context;
  int unsigned node_count;
  enf_chain_kind_e kind[];
  int length[];
  bit faulty[];
  int generation[];
  enf_core_patterns cores[int];
  string folder;
  int unsigned model_errors;
  int trace_node;

  function new(input int unsigned node_count);
    this.node_count = node_count;
    kind = new[node_count];
    length = new[node_count];
    faulty = new[node_count];
    generation = new[node_count];
    foreach (kind[k]) begin
      kind[k] = CHAIN_BUFFER;
      length[k] = DefaultChainLength;
      faulty[k] = 1'b0;
      generation[k] = 0;
    end
    if (!$value$plusargs("core_patterns=%s", folder)) folder = "build/cores";
    if (!$value$plusargs("scan_trace_node=%d", trace_node)) trace_node = -1;
    model_errors = 0;
  endfunction

  function void error(input string text);
    model_errors++;
    if (model_errors <= 20) $display("MODEL ERROR scan: %s", text);
  endfunction

  function string core_name(input enf_chain_kind_e chain_kind);
    return (chain_kind == CHAIN_TILE_CORE) ? "enf_tile_core" : "enf_part_core";
  endfunction

  function enf_core_patterns patterns(input enf_chain_kind_e chain_kind);
    enf_core_patterns table_;
    string path;
    if (cores.exists(chain_kind)) return cores[chain_kind];
    table_ = new();
    path   = {folder, "/", core_name(chain_kind), ".pat"};
    if (!table_.read(path)) begin
      error($sformatf("cannot read pattern file %s", path));
      table_ = null;
    end
    cores[chain_kind] = table_;
    return table_;
  endfunction

  // a chain model changes only between test cases, so every world restarts it
  function void set_chain(input int node, input enf_chain_kind_e chain_kind, input int chain_length,
                          input bit fault);
    enf_core_patterns table_;
    kind[node]   = chain_kind;
    faulty[node] = fault;
    length[node] = chain_length;
    if (chain_kind != CHAIN_BUFFER) begin
      table_ = patterns(chain_kind);
      if (table_ != null) length[node] = table_.length;
    end
    generation[node]++;
  endfunction
endclass

// contents of one node's chains, one 64-bit slot per position across the chains
class enf_scan_chain;
  enf_chain_kind_e kind;
  int length;
  bit faulty;
  int generation;
  int head;
  logic [63:0] value[];
  logic [63:0] known[];
  logic [63:0] fixed_mask;

  function void restart(input enf_scan_context ctx, input int node);
    enf_core_patterns table_;
    kind = ctx.kind[node];
    length = ctx.length[node];
    faulty = ctx.faulty[node];
    generation = ctx.generation[node];
    head = 0;
    value = new[length];
    known = new[length];
    fixed_mask = '1;
    if (kind != CHAIN_BUFFER) begin
      table_ = ctx.patterns(kind);
      if (table_ != null) fixed_mask = table_.mask();
    end
    foreach (value[q]) begin
      value[q] = '0;
      // a core starts from unknown flop contents, and its unused outputs are low
      known[q] = (kind == CHAIN_BUFFER) ? '1 : ~fixed_mask;
    end
  endfunction

  function enf_scan_chain copy();
    enf_scan_chain other = new();
    other.kind = kind;
    other.length = length;
    other.faulty = faulty;
    other.generation = generation;
    other.head = head;
    other.value = value;
    other.known = known;
    other.fixed_mask = fixed_mask;
    return other;
  endfunction

  function bit same_as(input enf_scan_chain other);
    if (kind != other.kind || length != other.length || faulty != other.faulty ||
        generation != other.generation || head != other.head) begin
      return 1'b0;
    end
    foreach (value[q]) if (value[q] != other.value[q] || known[q] != other.known[q]) return 1'b0;
    return 1'b1;
  endfunction

  function void unload(output logic [63:0] bits, output logic [63:0] bits_known);
    bits = value[head] & fixed_mask;
    bits_known = known[head];
  endfunction

  function void shift(input logic [63:0] bits);
    value[head] = bits & fixed_mask;
    known[head] = '1;
    head = (head + 1 == length) ? 0 : head + 1;
  endfunction

  function void forget();
    foreach (known[q]) known[q] = ~fixed_mask;
  endfunction

  function void capture(input enf_scan_context ctx, input int pulses);
    logic [63:0] next_value[];
    logic [63:0] next_known[];
    logic [63:0] slots[$];
    enf_core_patterns table_;
    int pattern;
    bit complete;
    if (kind == CHAIN_BUFFER) begin
      next_value = new[length];
      next_known = new[length];
      repeat (pulses) begin
        for (int q = 0; q < length; q++) begin
          int here = (head + q) % length;
          int after = (head + q + 1) % length;
          next_value[here] = {value[here][62:0], value[here][63]} ^ value[after] ^
              buffer_capture_salt(q);
          next_known[here] = {known[here][62:0], known[here][63]} & known[after];
        end
        value = next_value;
        known = next_known;
      end
      return;
    end

    table_   = ctx.patterns(kind);
    complete = table_ != null && pulses >= 1 && pulses <= table_.pulses;
    for (int q = 0; q < length && complete; q++) begin
      int here = (head + q) % length;
      complete = (known[here] & fixed_mask) == fixed_mask;
      slots.push_back(value[here] & fixed_mask);
    end
    pattern = complete ? table_.find(slots) : -1;
    if (pattern < 0) begin
      forget();
      return;
    end
    for (int q = 0; q < length; q++) begin
      int here = (head + q) % length;
      value[here] = faulty ? table_.faulty[pattern][pulses-1][q] : table_.good[pattern][pulses-1][q];
      known[here] = '1;
    end
  endfunction
endclass

// scan host state of one node: partition logic, its configuration snapshot and its chains
class enf_scan_node;
  int node;
  enf_scan_chain chain;

  // configuration in force for the current packet
  int mode;
  int width;
  int stim_offset;
  int expect_offset;
  int mask_offset;
  int return_offset;
  int chain_count;
  int chain_length;
  int div;
  int settle;
  int pulses;
  int spacing;
  logic [63:0] chain_mask;

  // held pattern
  logic [PatternIdWidth-1:0] held_index;
  bit held_valid;
  bit loaded;

  // results
  logic [63:0] sticky;
  enf_scan_log_entry_t log_entries[ScanLogDepth];
  int log_tag[ScanLogDepth];
  bit log_shown[ScanLogDepth];
  int log_used;
  int overflow;
  logic [PatternIdWidth-1:0] invalid_list[$];
  int invalid_count;
  logic [PatternIdWidth-1:0] unobserved_list[$];
  int unobserved_count;
  bit capture_overrun;
  bit overrun_unsure;
  bit stream_error;

  // pattern in progress
  bit active;
  int tag;
  int next_tag;
  logic [PatternIdWidth-1:0] load_index;
  logic [PatternIdWidth-1:0] unload_index;
  bit load_valid;
  bit unload_valid;
  int shifts;
  bit observed;
  logic [63:0] pending_sticky;
  logic [63:0] return_value[int];
  logic [63:0] return_known[int];

  // the pattern that failed last, whose later segments add nothing to the lists
  bit failed_known;
  logic [PatternIdWidth-1:0] failed_load;
  logic [PatternIdWidth-1:0] failed_unload;
  bit failed_load_valid;
  bit failed_unload_valid;

  // packet at the node
  bit packet_open;
  logic [3:0] packet_opcode;
  logic [WordWidth-1:0] prefix;
  bit in_sequence;
  bit segment_repeat;
  bit segment_seen;
  bit segment_first;
  bit segment_last;
  logic [PatternIdWidth-1:0] segment_load;
  logic [PatternIdWidth-1:0] segment_unload;
  bit segment_load_valid;
  bit segment_unload_valid;
  int segment_start;
  bit packet_bad;
  logic [63:0] stim_vector;
  logic [63:0] expect_vector;
  logic [63:0] mask_vector;

  // capture timing
  longint window_start;
  longint window_end;
  bit window_shift_held;
  longint last_stream_trailer;
  longint capture_end;
  longint capture_last_pulse;
  int late_capture_words;

  enf_scan_event_t events[$];
  longint event_count;
  bit trace;

  // levels of scan_en and cg_en by cycle
  longint config_from[$];
  bit config_on[$];
  enf_scan_span_t spans[$];
  longint held_pulses[$];

  function new(input int node);
    this.node = node;
    chain = new();
    event_count = 0;
    next_tag = 1;
    late_capture_words = 0;
    reset_partition();
  endfunction

  function void reset_partition();
    int dropped = 0;
    // shifts of the last cycles before a partition reset may never get their pulse
    while (events.size() != 0 && events[events.size()-1].kind == SCAN_EVENT_SHIFT && dropped < 3) begin
      void'(events.pop_back());
      event_count--;
      dropped++;
    end
    if (dropped != 0) lose_sync();
    mode = SCAN_OFF;
    held_index = '0;
    held_valid = 1'b0;
    loaded = 1'b0;
    sticky = '0;
    foreach (log_entries[i]) begin
      log_entries[i] = '0;
      log_tag[i] = 0;
      log_shown[i] = 1'b0;
    end
    log_used = 0;
    overflow = 0;
    invalid_list.delete();
    invalid_count = 0;
    unobserved_list.delete();
    unobserved_count = 0;
    capture_overrun = 1'b0;
    overrun_unsure = 1'b0;
    stream_error = 1'b0;
    active = 1'b0;
    tag = 0;
    pending_sticky = '0;
    return_value.delete();
    return_known.delete();
    packet_open = 1'b0;
    packet_bad = 1'b0;
    in_sequence = 1'b0;
    segment_repeat = 1'b0;
    segment_seen = 1'b0;
    failed_known = 1'b0;
    window_start = -1;
    window_end = -1;
    window_shift_held = 1'b0;
    last_stream_trailer = -1000;
    capture_end = -1000;
    capture_last_pulse = -1000;
  endfunction

  function enf_scan_node copy();
    enf_scan_node other = new(node);
    other.chain = chain.copy();
    other.mode = mode;
    other.width = width;
    other.stim_offset = stim_offset;
    other.expect_offset = expect_offset;
    other.mask_offset = mask_offset;
    other.return_offset = return_offset;
    other.chain_count = chain_count;
    other.chain_length = chain_length;
    other.div = div;
    other.settle = settle;
    other.pulses = pulses;
    other.spacing = spacing;
    other.chain_mask = chain_mask;
    other.held_index = held_index;
    other.held_valid = held_valid;
    other.loaded = loaded;
    other.sticky = sticky;
    other.log_entries = log_entries;
    other.log_tag = log_tag;
    other.log_shown = log_shown;
    other.log_used = log_used;
    other.overflow = overflow;
    other.invalid_list = invalid_list;
    other.invalid_count = invalid_count;
    other.unobserved_list = unobserved_list;
    other.unobserved_count = unobserved_count;
    other.capture_overrun = capture_overrun;
    other.overrun_unsure = overrun_unsure;
    other.stream_error = stream_error;
    other.active = active;
    other.tag = tag;
    other.next_tag = next_tag;
    other.load_index = load_index;
    other.unload_index = unload_index;
    other.load_valid = load_valid;
    other.unload_valid = unload_valid;
    other.shifts = shifts;
    other.observed = observed;
    other.pending_sticky = pending_sticky;
    other.return_value = return_value;
    other.return_known = return_known;
    other.packet_open = packet_open;
    other.packet_opcode = packet_opcode;
    other.prefix = prefix;
    other.in_sequence = in_sequence;
    other.segment_repeat = segment_repeat;
    other.failed_known = failed_known;
    other.failed_load = failed_load;
    other.failed_unload = failed_unload;
    other.failed_load_valid = failed_load_valid;
    other.failed_unload_valid = failed_unload_valid;
    other.segment_seen = segment_seen;
    other.segment_first = segment_first;
    other.segment_last = segment_last;
    other.segment_load = segment_load;
    other.segment_unload = segment_unload;
    other.segment_load_valid = segment_load_valid;
    other.segment_unload_valid = segment_unload_valid;
    other.segment_start = segment_start;
    other.packet_bad = packet_bad;
    other.stim_vector = stim_vector;
    other.expect_vector = expect_vector;
    other.mask_vector = mask_vector;
    other.window_start = window_start;
    other.window_end = window_end;
    other.window_shift_held = window_shift_held;
    other.last_stream_trailer = last_stream_trailer;
    other.capture_end = capture_end;
    other.capture_last_pulse = capture_last_pulse;
    other.late_capture_words = late_capture_words;
    other.config_from = config_from;
    other.config_on = config_on;
    other.spans = spans;
    other.held_pulses = held_pulses;
    other.events = events;
    other.event_count = event_count;
    return other;
  endfunction

  // observable state and everything that can change it later
  function bit same_as(input enf_scan_node other);
    if (held_index != other.held_index || held_valid != other.held_valid ||
        loaded != other.loaded || sticky != other.sticky || log_used != other.log_used ||
        overflow != other.overflow || invalid_list != other.invalid_list ||
        invalid_count != other.invalid_count || unobserved_list != other.unobserved_list ||
        unobserved_count != other.unobserved_count || capture_overrun != other.capture_overrun ||
        overrun_unsure != other.overrun_unsure ||
        stream_error != other.stream_error || active != other.active ||
        packet_open != other.packet_open || window_end != other.window_end ||
        last_stream_trailer != other.last_stream_trailer || capture_end != other.capture_end ||
        capture_last_pulse != other.capture_last_pulse || event_count != other.event_count) begin
      return 1'b0;
    end
    foreach (log_entries[i]) begin
      if (log_entries[i] != other.log_entries[i] || log_shown[i] != other.log_shown[i]) return 1'b0;
    end
    return chain.same_as(other.chain);
  endfunction

  // capture pulses from the first cycle of a partition reset on never come. The chains then hold
  // an unknown part of the capture.
  function void power_cut(input longint reset_cycle);
    if (capture_last_pulse >= reset_cycle) chain.forget();
    while (config_from.size() != 0 && config_from[config_from.size()-1] >= reset_cycle) begin
      void'(config_from.pop_back());
      void'(config_on.pop_back());
    end
    config_from.push_back(reset_cycle);
    config_on.push_back(1'b0);
    foreach (spans[i]) begin
      if (spans[i].quiet_end >= reset_cycle && spans[i].cut > reset_cycle) begin
        spans[i].cut = reset_cycle;
      end
    end
    while (held_pulses.size() != 0 && held_pulses[held_pulses.size()-1] >= reset_cycle) begin
      void'(held_pulses.pop_back());
    end
  endfunction

  // chains are testbench models, so a reset of the node leaves their contents
  function void take_chain(input enf_scan_node other);
    chain = other.chain.copy();
    event_count = other.event_count;
  endfunction

  // A configuration that commits with its trailer in the hop register in cycle t is in force from
  // cycle t+1, and so is the scan_en level that it gives.
  function void config_commit(input longint cycle, input bit on);
    config_from.push_back(cycle + 1);
    config_on.push_back(on);
  endfunction

  function bit config_on_at(input longint cycle);
    for (int i = config_from.size() - 1; i >= 0; i--) begin
      if (config_from[i] <= cycle) return config_on[i];
    end
    return 1'b0;
  endfunction

  // Capture sequences and held shifts that were accepted before a commit run to their end under
  // their own settings. cg_en is left to the shift checks where shifts may pulse.
  function void levels_at(input longint cycle, output bit scan_enable, output bit clock_enable,
                          output bit clock_known);
    bit on = config_on_at(cycle);
    clock_known  = 1'b1;
    clock_enable = 1'b0;

    for (int i = spans.size() - 1; i >= 0; i--) begin
      longint offset;
      if (spans[i].start > cycle) continue;
      if (cycle > spans[i].quiet_end || cycle >= spans[i].cut) break;
      offset = cycle - spans[i].start - spans[i].settle;
      scan_enable = 1'b0;
      clock_enable = offset >= 0 && (spans[i].pulses == 1 ? offset == 0 :
          offset % spans[i].spacing == 0 && offset / spans[i].spacing < spans[i].pulses);
      return;
    end

    foreach (held_pulses[i]) begin
      if (held_pulses[i] == cycle) begin
        scan_enable  = 1'b1;
        clock_enable = 1'b1;
        clock_known  = !on;
        return;
      end
    end

    scan_enable = on;
    clock_known = !on;
  endfunction

  function void add_event(input enf_scan_event_t scan_event);
    scan_event.number = event_count;
    event_count++;
    events.push_back(scan_event);
  endfunction

  function void chain_check(input enf_scan_context ctx);
    if (chain.generation != ctx.generation[node] || chain.value.size() == 0)
      chain.restart(ctx, node);
  endfunction

  // lists keep the first entries, their counts saturate
  function void append_invalid(input logic [PatternIdWidth-1:0] index);
    if (trace) $display("scan model node %0d: invalid %0d", node, index);
    if (invalid_list.size() < PatternListDepth) invalid_list.push_back(index);
    if (invalid_count < 15) invalid_count++;
  endfunction

  function void append_unobserved(input logic [PatternIdWidth-1:0] index);
    if (trace) $display("scan model node %0d: unobserved %0d", node, index);
    if (unobserved_list.size() < PatternListDepth) unobserved_list.push_back(index);
    if (unobserved_count < 15) unobserved_count++;
  endfunction

  function void clear_held();
    held_valid = 1'b0;
    loaded = 1'b0;
  endfunction

  function void verdict(input int result_tag, input bit good);
    foreach (log_entries[i]) begin
      if (i < log_used && !log_shown[i] && log_tag[i] == result_tag) begin
        log_shown[i] = 1'b1;
        log_entries[i].valid = 1'b1;
        log_entries[i].invalid = !good;
      end
    end
  endfunction

  function void fail_indices(input bit with_load, input logic [PatternIdWidth-1:0] load,
                             input bit with_unload, input logic [PatternIdWidth-1:0] unload);
    if (with_load) append_invalid(load);
    if (with_unload) append_invalid(unload);
    clear_held();
  endfunction

  function void remember_failed(input logic [PatternIdWidth-1:0] load, input bit with_load,
                                input logic [PatternIdWidth-1:0] unload, input bit with_unload);
    failed_known = 1'b1;
    failed_load = load;
    failed_load_valid = with_load;
    failed_unload = unload;
    failed_unload_valid = with_unload;
  endfunction

  function void fail_pattern();
    if (!active) return;
    remember_failed(load_index, load_valid, unload_index, unload_valid);
    verdict(tag, 1'b0);
    pending_sticky = '0;
    fail_indices(load_valid, load_index, unload_valid, unload_index);
    active = 1'b0;
    return_value.delete();
    return_known.delete();
  endfunction

  function void commit_pattern();
    verdict(tag, 1'b1);
    sticky |= pending_sticky;
    pending_sticky = '0;
    if (load_valid) begin
      held_index = load_index;
      loaded = 1'b1;
    end
    active = 1'b0;
  endfunction

  function void take_config(input logic [WordWidth-1:0] slice_word,
                            input logic [WordWidth-1:0] chain_word,
                            input logic [WordWidth-1:0] capture_word);
    mode = slice_word[25:24];
    stim_offset = slice_word[4:0];
    width = slice_word[8:5];
    expect_offset = slice_word[13:9];
    mask_offset = slice_word[18:14];
    return_offset = slice_word[23:19];
    chain_length = chain_word[15:0];
    chain_count = chain_word[22:16];
    div = chain_word[29:23];
    settle = capture_word[7:0];
    pulses = capture_word[10:8];
    spacing = capture_word[15:11];
    chain_mask = chain_mask_of(chain_count);
  endfunction

  function int return_lag();
    return (8 + div - 1) / div;
  endfunction

  function logic [63:0] field_bits(input logic [WordWidth-1:0] data, input int offset,
                                   input int position);
    logic [63:0] bits;
    if (position * width >= 64) return '0;
    bits = 64'((data >> offset) & ((32'd1 << width) - 1));
    return bits << (position * width);
  endfunction

  // header of a packet that the node takes, with the configuration in force
  function void header(input enf_scan_context ctx, input logic [WordWidth-1:0] header_word,
                       input bit config_valid, input logic [WordWidth-1:0] slice_word,
                       input logic [WordWidth-1:0] chain_word,
                       input logic [WordWidth-1:0] capture_word);
    packet_open = 1'b0;
    trace = ctx.trace_node == node;
    if (header_word[31:28] != OP_STREAM && header_word[31:28] != OP_CAPTURE) return;
    if (trace)
      $display(
          "scan model node %0d: header %08h, configuration valid %0b",
          node,
          header_word,
          config_valid
      );
    if (!config_valid) return;
    take_config(slice_word, chain_word, capture_word);
    chain_check(ctx);
    packet_open = 1'b1;
    packet_opcode = header_word[31:28];
    packet_bad = 1'b0;
    in_sequence = 1'b0;
    segment_seen = 1'b0;
    stim_vector = '0;
    expect_vector = '0;
    mask_vector = '0;
  endfunction

  function void segment_begin(input logic [WordWidth-1:0] segment_word);
    segment_seen = 1'b1;
    segment_repeat = 1'b0;
    segment_first = prefix[24];
    segment_last = prefix[25];
    segment_load_valid = prefix[26];
    segment_unload_valid = prefix[27];
    segment_load = prefix[11:0];
    segment_unload = prefix[23:12];
    segment_start = segment_word[15:0];
    if (trace) begin
      $display(
          "scan model node %0d: prefix %08h start %0d, active %0b (%0d %0d) shifts %0d, held %0d valid %0b",
          node, prefix, segment_start, active, load_index, unload_index, shifts, held_index,
          held_valid);
    end

    if (segment_first) begin
      if (active) begin
        fail_pattern();
        stream_error = 1'b1;
      end
      in_sequence = segment_start == 0;
      if (!in_sequence) begin
        stream_error = 1'b1;
        clear_held();
        lose_sync();
        return;
      end
      active = 1'b1;
      failed_known = 1'b0;
      tag = next_tag;
      next_tag++;
      load_index = segment_load;
      unload_index = segment_unload;
      load_valid = segment_load_valid;
      unload_valid = segment_unload_valid;
      shifts = 0;
      pending_sticky = '0;
      return_value.delete();
      return_known.delete();
      observed = 1'b0;
      if (unload_valid) begin
        observed = held_valid && held_index == unload_index;
        if (!observed) append_unobserved(unload_index);
      end
      held_valid = 1'b0;
      return;
    end

    in_sequence = active && load_index == segment_load && unload_index == segment_unload &&
        load_valid == segment_load_valid && unload_valid == segment_unload_valid &&
        shifts == segment_start;
    if (!in_sequence) begin
      fail_pattern();
      segment_repeat = failed_known && failed_load == segment_load &&
          failed_unload == segment_unload && failed_load_valid == segment_load_valid &&
          failed_unload_valid == segment_unload_valid;
      stream_error = 1'b1;
      clear_held();
      lose_sync();
    end
  endfunction

  function void log_fails(input enf_scan_context ctx, input logic [63:0] fails, input int shift);
    for (int chain_index = 0; chain_index < 64; chain_index++) begin
      if (!fails[chain_index]) continue;
      if (log_used < ScanLogDepth) begin
        log_entries[log_used] = '0;
        log_entries[log_used].pattern = unload_index;
        log_entries[log_used].chain = ChainIdWidth'(chain_index);
        log_entries[log_used].shift = ShiftWidth'(shift);
        log_tag[log_used] = tag;
        log_shown[log_used] = 1'b0;
        log_used++;
      end else if (overflow < 255) begin
        overflow++;
      end
    end
  endfunction

  function void issue_shift(input enf_scan_context ctx, input int shift, input longint latch);
    enf_scan_event_t scan_event;
    logic [63:0] unload_bits;
    logic [63:0] unload_known;
    logic [63:0] fails;
    logic [63:0] stimulus;
    stimulus = stim_vector & chain_mask;
    chain.unload(unload_bits, unload_known);
    chain.shift(stimulus);

    scan_event.kind   = SCAN_EVENT_SHIFT;
    scan_event.vector = stimulus;
    if (window_end >= 0 && latch < window_end) begin
      scan_event.earliest = window_end;
      scan_event.latest   = window_end + 2;
      if (latch >= window_start && latch + 2 < window_end) held_pulses.push_back(window_end);
    end else begin
      scan_event.earliest = latch;
      scan_event.latest   = latch + 2;
    end
    add_event(scan_event);

    if (mode == SCAN_RETURN) begin
      return_value[shift] = unload_bits & chain_mask;
      return_known[shift] = unload_known | ~chain_mask;
    end
    if (mode == SCAN_COMPARE && observed) begin
      if (((~unload_known) & mask_vector & chain_mask) != '0) begin
        ctx.error($sformatf(
                  "node %0d compares chain contents that the model cannot know (shift %0d, chains %h)",
                  node,
                  shift,
                  (~unload_known) & mask_vector & chain_mask
                  ));
      end
      fails = (unload_bits ^ expect_vector) & mask_vector & chain_mask & unload_known;
      if (fails != '0) begin
        pending_sticky |= fails;
        log_fails(ctx, fails, shift);
      end
    end
  endfunction

  function void lose_sync();
    enf_scan_event_t scan_event;
    chain.forget();
    scan_event.kind = SCAN_EVENT_ANY_SHIFTS;
    add_event(scan_event);
  endfunction

  // one payload word of a STREAM packet that the node takes; returns the word it forwards
  function logic [WordWidth-1:0] stream_word(input enf_scan_context ctx, input int index,
                                             input logic [WordWidth-1:0] data, input longint latch,
                                             ref logic [WordWidth-1:0] care);
    int data_index;
    int position;
    int shift;
    logic [WordWidth-1:0] forwarded;
    forwarded = data;
    if (index == 0) begin
      prefix = data;
      return forwarded;
    end
    if (index == 1) begin
      segment_begin(data);
      return forwarded;
    end

    data_index = index - 2;
    position = data_index % div;
    shift = segment_start + data_index / div;

    // returned data of the shift R earlier in this pattern. With R of 1, a word of shift 1 in the
    // hop register up to three cycles after the last capture pulse returns zeros instead.
    if (mode == SCAN_RETURN && in_sequence && !packet_bad && return_value.exists(
            shift - return_lag()
        )) begin
      bit captured_late = return_lag() == 1 && shift == 1 && latch <= capture_last_pulse + 3;
      if (captured_late) late_capture_words++;
      for (int b = 0; b < width; b++) begin
        int j = position * width + b;
        bit bit_value = (j < 64) ? return_value[shift-return_lag()][j] : 1'b0;
        bit bit_known = (j < 64) ? return_known[shift-return_lag()][j] : 1'b1;
        if (captured_late) begin
          bit_value = 1'b0;
          bit_known = 1'b1;
        end
        forwarded[return_offset+b] = bit_value;
        if (!bit_known) care[return_offset+b] = 1'b0;
      end
    end else if (mode == SCAN_RETURN && (!in_sequence || packet_bad) && shift >= return_lag()) begin
      for (int b = 0; b < width; b++) care[return_offset+b] = 1'b0;
    end

    if (packet_bad) return forwarded;

    // whether a segment out of sequence takes its shift data is not specified, so an overrun
    // that its words would cause may be reported or not
    if (!in_sequence) begin
      if (window_end >= 0 && latch >= window_start && latch < window_end) begin
        if (window_shift_held) overrun_unsure = 1'b1;
        else if (position == div - 1 && latch + 2 < window_end) window_shift_held = 1'b1;
      end
      return forwarded;
    end

    // one complete shift may wait out a capture window, any further word overruns
    if (window_end >= 0 && latch >= window_start && latch < window_end) begin
      if (window_shift_held) begin
        capture_overrun = 1'b1;
        packet_bad = 1'b1;
        clear_held();
        lose_sync();
        return forwarded;
      end
    end

    stim_vector |= field_bits(data, stim_offset, position);
    if (mode == SCAN_COMPARE) begin
      expect_vector |= field_bits(data, expect_offset, position);
      mask_vector |= field_bits(data, mask_offset, position);
    end
    if (position != div - 1) return forwarded;

    // a shift whose pulse would come in cycle X or later is not held
    if (window_end >= 0 && latch >= window_start && latch + 2 < window_end)
      window_shift_held = 1'b1;
    if (in_sequence) begin
      if (shift < chain_length) issue_shift(ctx, shift, latch);
      shifts++;
    end
    stim_vector   = '0;
    expect_vector = '0;
    mask_vector   = '0;
    return forwarded;
  endfunction

  function void stream_trailer(input bit good, input longint latch);
    last_stream_trailer = latch;
    if (!segment_seen) return;
    if (!in_sequence) begin
      if (!segment_repeat) begin
        fail_indices(segment_load_valid, segment_load, segment_unload_valid, segment_unload);
        remember_failed(segment_load, segment_load_valid, segment_unload, segment_unload_valid);
      end
      return;
    end
    if (!good || packet_bad) begin
      fail_pattern();
      return;
    end
    if (!segment_last) return;
    if (shifts < chain_length) begin
      fail_pattern();
      stream_error = 1'b1;
      return;
    end
    commit_pattern();
  endfunction

  function void capture_trailer(input enf_scan_context ctx, input longint latch);
    enf_scan_event_t scan_event;
    enf_scan_span_t span;
    longint start;
    longint last_pulse;
    if (active) begin
      fail_pattern();
      stream_error = 1'b1;
    end
    start = latch + 2;
    if (capture_end > start) start = capture_end;
    last_pulse = start + settle + (pulses - 1) * spacing;
    scan_event.kind = SCAN_EVENT_CAPTURE;
    scan_event.start = start;
    scan_event.trailer = latch;
    scan_event.settle = settle;
    scan_event.pulses = pulses;
    scan_event.spacing = spacing;
    add_event(scan_event);
    window_start = latch + 1;
    window_end = last_pulse + 2 * settle + 1;
    span.start = start;
    span.quiet_end = last_pulse + settle;
    span.cut = 64'h7fff_ffff_ffff_ffff;
    span.settle = settle;
    span.pulses = pulses;
    span.spacing = spacing;
    spans.push_back(span);
    window_shift_held = 1'b0;
    capture_end = window_end;
    capture_last_pulse = last_pulse;
    chain.capture(ctx, pulses);
    held_valid = loaded;
    loaded = 1'b0;
  endfunction

  function void trailer(input enf_scan_context ctx, input bit good, input longint latch);
    if (!packet_open) return;
    if (trace) begin
      $display("scan model node %0d: trailer good %0b at %0d, in sequence %0b, shifts %0d of %0d",
               node, good, latch, in_sequence, shifts, chain_length);
    end
    packet_open = 1'b0;
    if (packet_opcode == OP_STREAM) stream_trailer(good, latch);
    else if (good) capture_trailer(ctx, latch);
  endfunction

  // status and pages
  function bit settling(input longint latch);
    return latch < last_stream_trailer + ResultSettleCycles;
  endfunction

  function logic [WordWidth-1:0] status_bits();
    enf_node_status_t status;
    status = '0;
    status.scan_fail = sticky != '0;
    status.invalid_pattern = invalid_count != 0;
    status.unobserved_pattern = unobserved_count != 0;
    status.capture_overrun = capture_overrun;
    status.fail_log_overflow = overflow != 0;
    status.stream_error = stream_error;
    return status;
  endfunction

  // bits that a status word may show either way while results settle
  function logic [WordWidth-1:0] status_care(input longint latch);
    enf_node_status_t free;
    free = '0;
    free.capture_overrun = overrun_unsure;
    if (settling(latch) || active) begin
      free.results_pending = 1'b1;
      free.scan_fail = 1'b1;
      free.invalid_pattern = 1'b1;
      free.unobserved_pattern = 1'b1;
      free.capture_overrun = 1'b1;
      free.fail_log_overflow = 1'b1;
      free.stream_error = 1'b1;
    end
    return ~free;
  endfunction

  function logic [WordWidth-1:0] held_word();
    logic [WordWidth-1:0] word;
    word = '0;
    word[11:0] = held_index;
    word[12] = held_valid;
    return word;
  endfunction

  function logic [WordWidth-1:0] held_care(input longint latch);
    if (settling(latch) || latch < capture_end + 2) return '0;
    return '1;
  endfunction

  function int shown_count();
    int count = 0;
    foreach (log_shown[i]) if (log_shown[i]) count++;
    return count;
  endfunction

  function logic [WordWidth-1:0] list_word(input logic [PatternIdWidth-1:0] list[$],
                                           input int pair);
    logic [WordWidth-1:0] word;
    word = '0;
    if (2 * pair < list.size()) word[11:0] = list[2*pair];
    if (2 * pair + 1 < list.size()) word[27:16] = list[2*pair+1];
    return word;
  endfunction

  function logic [WordWidth-1:0] page_word(input int page, input int index);
    logic [WordWidth-1:0] word;
    word = '0;
    case (page)
      1: begin
        case (index)
          1: word = sticky[31:0];
          2: word = sticky[63:32];
          3: begin
            word[4:0]  = 5'(shown_count());
            word[15:8] = 8'(overflow);
          end
          4: begin
            word[3:0] = 4'(invalid_count);
            word[7:4] = 4'(unobserved_count);
          end
          5, 6, 7, 8: word = list_word(invalid_list, index - 5);
          9, 10, 11, 12: word = list_word(unobserved_list, index - 9);
          default: word = '0;
        endcase
      end
      2, 3: begin
        int entry = (page - 2) * 8 + (index - 1) / 2;
        if (log_shown[entry]) begin
          if (index % 2 == 1) begin
            word[15:0] = log_entries[entry].shift;
            word[21:16] = log_entries[entry].chain;
            word[22] = log_entries[entry].invalid;
            word[23] = log_entries[entry].valid;
          end else begin
            word[11:0] = log_entries[entry].pattern;
          end
        end
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function logic [WordWidth-1:0] page_care(input int page, input longint latch);
    if ((page >= 1 && page <= 3) && (settling(latch) || active)) return '0;
    return '1;
  endfunction
endclass

// calls from the world's node loop
class enf_scan_hooks;
  static function void node_word(input enf_model_world world, input int k, input longint latch,
                                 input bit delivered);
    enf_scan_node scan = world.scan[k];
    if (world.ring_kind == KIND_HEADER) begin
      scan.packet_open = 1'b0;
      if (delivered) begin
        scan.header(world.ctx.scan, world.ring_data, world.config_valid[k], world.cfg_slice[k],
                    world.cfg_chain[k], world.cfg_capture[k]);
      end
      return;
    end
    if (!scan.packet_open) return;
    if (world.ring_kind == KIND_PAYLOAD && delivered && scan.packet_opcode == OP_STREAM) begin
      world.ring_data = scan.stream_word(world.ctx.scan, world.ring_index, world.ring_data, latch,
                                         world.ring_care);
    end else if (world.ring_kind == KIND_TRAILER) begin
      scan.trailer(world.ctx.scan, delivered && world.ring_ok, latch);
    end
  endfunction
endclass
